# RESET INPUT
# Placement has buffered the reset tree, so from clock tree synthesis on the
# reset input is timed with the same delays as the data inputs.
set_input_delay -clock clk -max 520 [get_ports rst_ni]
set_input_delay -clock clk -min 50 [get_ports rst_ni]
