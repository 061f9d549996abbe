# ASAP7 libraries are in picoseconds and femtofarads.

# CLOCK
set clock_period 2604
set clock_ports [get_ports i_clk]
create_clock -name core_clock -period $clock_period $clock_ports

# BUDGET TERMS
# The top's clock tree (not laid out here) and the integrator's tree balance the clock ports so that
# the reference flop of every unit, and the integrator's flops at the block's ports, are clocked
# within half of skew_allowance of one common edge at every corner. route_allowance is the top's
# wire between two unit pins, buffers included. Shares are counted from the common edge: the
# sender's share ends at its pin, the receiver's share starts at its pin, and with the route they
# add up to one cycle. Each unit charges its half of the skew on its own side of the port.
set skew_allowance 50
set route_allowance 150
set half_skew [expr {$skew_allowance / 2}]
set even_share [expr {($clock_period - $route_allowance) / 2}]

# PORT CLOCK
# Ports are timed against the propagated clock at one flop of the unit itself, so a neighbour is
# clocked at this unit's own insertion delay at each corner. The reference is the first flop in name
# order unless RK_CLOCK_REFERENCE names another instance. Before clock-tree synthesis every clock is
# ideal and the reference adds nothing.
if {[info exists ::env(RK_CLOCK_REFERENCE)] && $::env(RK_CLOCK_REFERENCE) != ""} {
  set reference_cell [get_cells $::env(RK_CLOCK_REFERENCE)]
} else {
  set flop_names {}
  foreach flop [get_cells -quiet -filter "ref_name =~ DFF*" *] {
    lappend flop_names [get_full_name $flop]
  }
  if {$flop_names == {}} {
    error "constraints.sdc: no flop in [current_design] to take the port clock from"
  }
  set reference_cell [get_cells [lindex [lsort $flop_names] 0]]
}
set reference_pin [get_pins -of_objects $reference_cell -filter "direction == input && is_clock"]
if {[llength $reference_pin] != 1} {
  error "constraints.sdc: [get_full_name $reference_cell] has no single clock pin"
}

# PORT SHARES
# Connections whose split is not even, one row each: sending unit and port, receiving unit and port,
# the sender's share, the receiver's share and the reason. Both units read the same row, and a row
# whose shares do not fit in one cycle stops the read. A port named by several rows takes the largest
# share of the far side, so that it meets every row.
set uneven_connections {
  {rk_power_ctrl o_unit_en rk_lane_backend i_engine_en 500 1954
    "flop-driven in the power controller, feeds the job and load readies in the backend"}
  {rk_power_ctrl o_unit_en rk_lane_backend i_peel_en 500 1954
    "flop-driven in the power controller, feeds the commit start in the backend"}
  {rk_lane_backend o_pre_job_ready rk_predecoder i_eng_job_ready 1100 1354
    "passes the engine enable through one gate, and the predecoder registers it"}
  {rk_lane_backend o_pre_load_ready rk_predecoder i_eng_load_ready 1100 1354
    "passes the engine enable through one gate, and the predecoder registers it"}
  {rk_predecoder o_corr_valid rk_lane_backend i_corr_valid 700 1754
    "flop-driven in the predecoder, passes through the commit merge to its ready"}
  {rk_predecoder o_corr rk_lane_backend i_corr 700 1754
    "flop-driven in the predecoder, passes through the commit merge to its ready"}
  {rk_lane_backend o_corr_ready rk_predecoder i_corr_ready 1400 1054
    "the commit merge decodes the correction to form it, and the predecoder only gates a pop"}
  {rk_predecoder o_eng_load_valid rk_lane_backend i_pre_load_valid 700 1754
    "flop-driven in the predecoder, passes through the backend to its wake"}
  {rk_predecoder o_eng_job_valid rk_lane_backend i_pre_job_valid 700 1754
    "flop-driven in the predecoder, passes through the backend to its wake"}
  {rk_lane_backend o_engine_wake rk_power_ctrl i_wake 2000 454
    "an OR of two valids passed through the backend, registered at once in the power controller"}
  {rk_lane_backend o_commit_start rk_power_ctrl i_commit_start 1600 854
    "decoded from the correction in the commit merge, and the power controller's list removal is a prefix of log depth"}
  {rk_weight_config o_active_cfg rk_ingress i_active_cfg 450 2004
    "flop-driven in the weight unit, passes to the ingress busy and its round hold"}
  {rk_weight_config o_active_cfg rk_window_manager i_active_cfg 450 2004
    "flop-driven in the weight unit, passes through the window intake to the round take and the seal"}
  {rk_weight_config o_cfg_hold rk_ingress i_cfg_change 400 2054
    "flop-driven in the weight unit, feeds the round pick and hold of the ingress"}
  {rk_window_manager o_round_taken rk_ingress i_round_taken 1700 754
    "decoded in the window intake, and the ingress only counts it into its pass counters"}
  {rk_weight_config o_seal_ready rk_window_manager i_seal_ready 500 1954
    "flop-driven in the weight unit, passes through the window intake to the round take"}
  {rk_window_manager o_seal_valid rk_weight_config i_seal_valid 1500 954
    "decoded in the window intake, and the weight unit registers the seal after a patch decode"}
  {rk_ingress o_patch_idle rk_weight_config i_patch_idle 1954 500
    "passes a packet's first beat through the ingress, and the weight unit promotes on it after a short decode"}
  {rk_window_manager o_stamp_time rk_power_ctrl i_close_time 450 2004
    "flop-driven in the window manager, feeds the sorted insert of the stamp list"}
  {rk_lane_backend o_touched rk_power_ctrl i_touched 450 2004
    "flop-driven in the engine, feeds the charge arithmetic"}
  {rk_lane_backend o_commit_id rk_power_ctrl i_commit_id 450 2004
    "flop-driven in the commit merge, feeds the removal from the stamp list"}
  {rk_host_regs o_budget rk_power_ctrl i_budget 450 2004
    "flop-driven in the host block, feeds the budget multiples"}
  {rk_host_regs o_frame_wake rk_power_ctrl i_wake 2000 454
    "decoded from the read address in the host block, registered at once in the power controller"}
}

# BLOCK PORTS
# The block is delivered as RTL, so the integrator's flops that drive and take its ports hang on the
# same balanced tree. The interface specification gives the integrator 1,000 ps outside the block,
# route included, on every block port. Between the block's pin and the unit's pin the top adds wire
# and gates (the reset AND on the readies and valids, the ingress enable on o_syn_tready), budgeted
# as block_route. i_rst_n is one pin that the top buffers out to the reset trees of every unit, so it
# takes reset_route instead. The unit behind the port takes the rest of the cycle. When the top is
# timed whole its own gates and wires are inside the design and no route term is added.
set block_port_names {i_rst_n i_syn_* o_syn_tready o_frm_* i_frm_tready i_axil_* o_axil_* o_irq}
set block_outside 1000
set block_route 150
set reset_route 300
set unit_least_share 1000
foreach route [list $block_route $reset_route] {
  if {$block_outside + $route + $skew_allowance + $unit_least_share > $clock_period} {
    error "constraints.sdc: a block port with a route of $route ps leaves its unit less than $unit_least_share ps"
  }
}

proc block_port_route {port} {
  global block_route reset_route
  if {[current_design] == "rk_scd_top"} {
    return 0
  }
  if {$port == "i_rst_n"} {
    return $reset_route
  }
  return $block_route
}

set input_ports [delete_from_list [all_inputs] $clock_ports]
set output_ports [all_outputs]
set design [current_design]
set input_share [dict create]
set output_share [dict create]
foreach row $uneven_connections {
  lassign $row sender sender_port receiver receiver_port sender_share receiver_share reason
  if {$sender_share + $route_allowance + $receiver_share > $clock_period} {
    error "constraints.sdc: $sender $sender_port to $receiver $receiver_port does not fit in a cycle"
  }
  if {$reason == ""} {
    error "constraints.sdc: $sender $sender_port to $receiver $receiver_port gives no reason"
  }
  if {$design == $sender} {
    if {[get_ports -quiet $sender_port] == {}} {
      error "constraints.sdc: $design has no port $sender_port"
    }
    if {![dict exists $output_share $sender_port] ||
        [dict get $output_share $sender_port] < $receiver_share} {
      dict set output_share $sender_port $receiver_share
    }
  }
  if {$design == $receiver} {
    if {[get_ports -quiet $receiver_port] == {}} {
      error "constraints.sdc: $design has no port $receiver_port"
    }
    if {![dict exists $input_share $receiver_port] ||
        [dict get $input_share $receiver_port] < $sender_share} {
      dict set input_share $receiver_port $sender_share
    }
  }
}

# INPUT DELAYS
# The sender drives our pin by its share and the route after the common edge, and our reference edge
# may come half the skew before it. On hold the earliest change is at the common edge.
foreach port_object $input_ports {
  set port [get_full_name $port_object]
  set share $even_share
  set route $route_allowance
  regsub {\[[0-9]+\]$} $port {} base
  if {[dict exists $input_share $base]} {
    set share [dict get $input_share $base]
  }
  foreach pattern $block_port_names {
    if {[string match $pattern $base]} {
      set share $block_outside
      set route [block_port_route $base]
    }
  }
  set_input_delay -max [expr {$share + $route + $half_skew}] -clock core_clock \
    -reference_pin $reference_pin [get_ports $port]
  set_input_delay -min [expr {-$half_skew}] -clock core_clock -reference_pin $reference_pin \
    [get_ports $port]
}

# OUTPUT DELAYS
# The receiver takes the route and its own share before the next common edge, which may come half
# the skew before our reference edge. On hold we keep the pin until the common edge, which may come
# half the skew after ours.
foreach port_object $output_ports {
  set port [get_full_name $port_object]
  set share $even_share
  set route $route_allowance
  regsub {\[[0-9]+\]$} $port {} base
  if {[dict exists $output_share $base]} {
    set share [dict get $output_share $base]
  }
  foreach pattern $block_port_names {
    if {[string match $pattern $base]} {
      set share $block_outside
      set route [block_port_route $base]
    }
  }
  set_output_delay -max [expr {$share + $route + $half_skew}] -clock core_clock \
    -reference_pin $reference_pin [get_ports $port]
  set_output_delay -min [expr {-$half_skew}] -clock core_clock -reference_pin $reference_pin \
    [get_ports $port]
}

# A path from an input straight to an output of this unit gets the cycle less both neighbours'
# shares, both routes and the skew, which is charged once because each side took half. Under an even
# split nothing is left for it, so such a connection needs a row above or a skid buffer.

# DRIVE AND LOAD
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $input_ports
set_load 4 $output_ports
