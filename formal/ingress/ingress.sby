[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 23
cover: mode cover
cover: depth 23
prove: timeout 1200
cover: timeout 1200

[engines]
prove: abc bmc3
cover: smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS --top ingress_harness rk_pkg.sv rk_lattice_pkg.sv rk_fifo.sv rk_sram_1r1w.sv rk_ingress.sv ingress_harness.sv
prep -top ingress_harness

[files]
rtl/pkg/rk_pkg.sv
rtl/pkg/rk_lattice_pkg.sv
rtl/common/rk_fifo.sv
rtl/lib/rk_sram_1r1w.sv
rtl/ingress/rk_ingress.sv
formal/ingress/ingress_harness.sv
