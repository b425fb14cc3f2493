# Reset paths are left out until placement because rst_n reaches every flop through one
# unbuffered net, and its delay before the buffer tree exists is meaningless.
set_false_path -from [get_ports rst_n]
