# CLOCK
# 500 MHz, the die's always-on control clock. ASAP7 times are in ps.
set clock_period 2000
create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty -setup 20 [get_clocks clk]
set_clock_uncertainty -hold 10 [get_clocks clk]

# DATA INPUTS
# pll_lock_i is asynchronous and only feeds the first flop of its
# synchronizer, so the data input delays cover it as well.
set data_inputs [lsearch -inline -all -not -exact [all_inputs -no_clocks] [get_ports rst_ni]]

# INPUT DELAYS
# The reset input gets no delay here. It fans out to every flop and is
# unbuffered until placement, so timing it earlier would only report the
# missing buffer tree. The layout flow adds its delay before clock tree
# synthesis.
set_input_delay -clock clk -max 520 $data_inputs
set_input_delay -clock clk -min 50 $data_inputs

# OUTPUT DELAYS
# The minimum output delay is negative to leave the receiving flop 50 ps of hold.
set_output_delay -clock clk -max 520 [all_outputs]
set_output_delay -clock clk -min -50 [all_outputs]

# ENGINE HANDSHAKE
# The engine closes a path from grant_o back to ready_i within the cycle. Both
# ports get 1500 ps so that 1020 ps of the cycle is left to the engine: grant_o
# must reach its pin by 480 ps and ready_i is captured from 1500 ps.
set_output_delay -clock clk -max 1500 [get_ports grant_o*]
set_input_delay -clock clk -max 1500 [get_ports ready_i*]

# PORT ENVIRONMENT
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# DESIGN RULES
# Edges are held to 120 ps. Synthesis sizes gates against its own estimate of
# the layout and leaves weak cells driving wide fanouts with slow edges, so the
# ideal-clock timing of the grant counts missed the clock by 62 ps without this
# limit. It tightens a design rule, eases no constraint, and costs about 3% of
# area.
set_max_transition 120 [current_design]
