`verilator_config

// Nets of the netlist only
// The testbench stays traced, because tracing_off on the file that instantiates the netlist would
// leave the whole netlist out of the trace.
tracing_off -file "*asap7sc7p5t_*"
tracing_off -file "*dv/gls/asap7_seq_cells.sv"
tracing_off -file "*dv/macros/*"
