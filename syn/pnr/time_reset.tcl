# Time the reset

# Take back the reset's false path, now that placement has buffered its net
unset_path_exceptions -from [get_ports rst_n]
