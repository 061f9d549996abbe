# ASAP7 libraries are in picoseconds and femtofarads.

# CLOCK
set clock_ports [get_ports i_clk]
create_clock -name core_clock -period 2604 $clock_ports

# PORT GROUPS
set input_ports [delete_from_list [all_inputs] $clock_ports]
set output_ports [all_outputs]

# NEIGHBOUR CLOCK LATENCY
# A unit is laid out alone, so its inputs are timed from the ideal clock edge while its own flops see
# the propagated tree. The neighbouring unit hangs on the same tree, and its earliest flop is clocked
# no sooner than the smallest insertion delay of any unit's tree. We credit the neighbour on min
# paths only with the least, over the routed units, of a tree's earliest flop less its skew (make
# pnr, clock latency report). The weight table and configuration unit gives it: 144.2 ps earliest
# and 104.1 ps skew at the fast corner, 40.1 ps (the defect compressor gives 59.8 less 7.3 ps). The
# slow corner's figures are larger, and an SDC has no input delay per corner, so the fast corner's
# figure, rounded down, serves both. sta.tcl fails a routed unit whose earliest flop less its skew
# falls below the credit. Max paths keep the ideal edge, which is pessimistic for setup.
set neighbour_min_latency 40

# INPUT DELAYS
# Every input is launched by a flop of a neighbouring block in the same clock domain. The max delay
# leaves that block 1,000 ps (about 40% of the cycle) for its clock-to-output and the route to our
# pin. The min delay is the clock-to-output of its fastest flop over a short route, 50 ps, after the
# neighbour's latency above.
set_input_delay -max 1000 -clock core_clock $input_ports
set_input_delay -min [expr {50 + $neighbour_min_latency}] -clock core_clock $input_ports

# OUTPUT DELAYS
# The receiving block needs 1,000 ps for the route, its own logic and setup. The negative min delay
# keeps our outputs stable for 30 ps after the edge to cover the hold time of a receiving flop on a
# short route.
set_output_delay -max 1000 -clock core_clock $output_ports
set_output_delay -min -30 -clock core_clock $output_ports

# DRIVE AND LOAD
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $input_ports
set_load 4 $output_ports
