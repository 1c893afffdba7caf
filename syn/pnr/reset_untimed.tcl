# Paths from the reset port are cut until the reset net is buffered, because before placement
# the whole unbuffered net shows as one slow wire and would steer sizing and placement.
set_false_path -from [get_ports i_rst_n]
