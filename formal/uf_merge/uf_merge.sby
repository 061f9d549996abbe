[tasks]
three_rounds prove
one_round prove
cover

[options]
prove: mode bmc
three_rounds: depth 11
one_round: depth 14
cover: mode cover
cover: depth 12
three_rounds: timeout 1500
one_round: timeout 1500
cover: timeout 300

[engines]
prove: abc bmc3
cover: smtbmc yices

[script]
~one_round: read_slang -DFORMAL -DSYNTHESIS --top uf_merge_harness rk_pkg.sv rk_lattice_pkg.sv rk_uf_tracker.sv uf_merge_harness.sv
one_round: read_slang -DFORMAL -DSYNTHESIS -G ROUNDS=1 --top uf_merge_harness rk_pkg.sv rk_lattice_pkg.sv rk_uf_tracker.sv uf_merge_harness.sv
prep -top uf_merge_harness

[files]
rtl/pkg/rk_pkg.sv
rtl/pkg/rk_lattice_pkg.sv
rtl/lane/rk_uf_tracker.sv
formal/uf_merge/uf_merge_harness.sv
