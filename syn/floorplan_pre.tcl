# Reset paths off before floorplan repair
set_false_path -from [get_ports rst_n]
