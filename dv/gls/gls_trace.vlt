`verilator_config

// Nets of the netlist only
tracing_off -file "*asap7sc7p5t_*"
tracing_off -file "*dv/*"
