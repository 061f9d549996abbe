# ASAP7 libraries are in picoseconds and femtofarads.

# CLOCK
create_clock -name core_clock -period 2604 [get_ports i_clk]

# PORT GROUPS
set clock_port [get_ports i_clk]
set input_ports [delete_from_list [all_inputs] $clock_port]
set output_ports [all_outputs]

# INPUT DELAYS
# Every input is launched by a flop of a neighbouring block in the same clock domain. The max delay
# leaves that block 1,000 ps (about 40% of the cycle) for its clock-to-output and the route to our
# pin. The min delay is the clock-to-output of its fastest flop over a short route.
set_input_delay -max 1000 -clock core_clock $input_ports
set_input_delay -min 50 -clock core_clock $input_ports

# OUTPUT DELAYS
# The receiving block needs 1,000 ps for the route, its own logic and setup. The negative min delay
# keeps our outputs stable for 30 ps after the edge to cover the hold time of a receiving flop on a
# short route.
set_output_delay -max 1000 -clock core_clock $output_ports
set_output_delay -min -30 -clock core_clock $output_ports

# DRIVE AND LOAD
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $input_ports
set_load 4 $output_ports
