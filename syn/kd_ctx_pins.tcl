place_pin -pin_name clk -layer M4 -location {169.5 85.0} -pin_size {0.084 0.024} -force_to_die_boundary
