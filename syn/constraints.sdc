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

# LANE MEMORY PORTS
# The engine's root lookup runs in one cycle from the node and edge RAM outputs, which sit in the peel
# unit, through the engine to the next read address back in the peel unit. The generic budgets above
# leave that path 604 ps in the engine, so these ports share the cycle by what lies on each side
# instead: 1,350 ps for the read side, 1,154 ps for the engine, and 100 ps for the write side. The
# read share is counted from the ideal edge, so it holds the macro's clock insertion delay as well as
# its clock-to-output, the row multiplexer and the write bypass (1,320 ps after clock-tree synthesis
# in the peel unit's third layout). The write share is small because the macro's own insertion delay
# arrives after the ideal edge and adds to the time for the port multiplexer, the row decode and the
# macro setup. The peel unit sees the engine's share as external delay on the same nets. Min delays
# stay as above.
set ram_period 2604
set ram_read_share 1350
set ram_write_share 100
set engine_ram_inputs [get_ports -quiet {i_node_rd_data* i_edge_rd_data*}]
set engine_ram_outputs [get_ports -quiet {o_node_rd_en o_node_rd_addr* o_node_wr_* o_edge_rd_en* o_edge_rd_addr* o_edge_wr_*}]
set peel_ram_inputs [get_ports -quiet {i_engine_node_* i_engine_edge_*}]
set peel_ram_outputs [get_ports -quiet {o_node_rd_data* o_edge_rd_data*}]
if {[llength $engine_ram_inputs] > 0} {
  set_input_delay -max $ram_read_share -clock core_clock $engine_ram_inputs
}
if {[llength $engine_ram_outputs] > 0} {
  set_output_delay -max $ram_write_share -clock core_clock $engine_ram_outputs
}
if {[llength $peel_ram_inputs] > 0} {
  set_input_delay -max [expr {$ram_period - $ram_write_share}] -clock core_clock $peel_ram_inputs
}
if {[llength $peel_ram_outputs] > 0} {
  set_output_delay -max [expr {$ram_period - $ram_read_share}] -clock core_clock $peel_ram_outputs
}

# The touched list sits in the engine unit, and the peeler's scan drives its read enable and address
# from the peel unit about 1,620 ps after the edge (its fourth layout). On the engine's side they
# pass only the port multiplexer to the macros, so the cycle is split 1,800 ps to the peel unit and
# 804 ps to the engine. The write side's 100 ps would leave the engine's macros a setup and hold
# window of under 200 ps on these pins.
set touched_scan_share 1800
set peel_touched_outputs [get_ports -quiet {o_touched_rd_en o_touched_rd_addr*}]
set engine_touched_inputs [get_ports -quiet {i_peel_touched_rd_en i_peel_touched_rd_addr*}]
if {[llength $peel_touched_outputs] > 0} {
  set_output_delay -max [expr {$ram_period - $touched_scan_share}] -clock core_clock $peel_touched_outputs
}
if {[llength $engine_touched_inputs] > 0} {
  set_input_delay -max $touched_scan_share -clock core_clock $engine_touched_inputs
}
