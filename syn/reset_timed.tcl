# Restore reset timing before the floorplan constraints are written out.
unset_path_exceptions -from [get_ports rst_n]
