[tasks]
four_slots prove
full_array prove
cover

[options]
prove: mode bmc
four_slots: depth 13
full_array: depth 13
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
~full_array: read_slang -DFORMAL -DSYNTHESIS --top predecoder_harness rk_pkg.sv rk_lattice_pkg.sv rk_predecoder_array.sv predecoder_harness.sv
full_array: read_slang -DFORMAL -DSYNTHESIS -G SLOTS=32 -G ROUNDS=3 --top predecoder_harness rk_pkg.sv rk_lattice_pkg.sv rk_predecoder_array.sv predecoder_harness.sv
prep -top predecoder_harness
memory_map
opt -fast

[files]
rtl/pkg/rk_pkg.sv
rtl/pkg/rk_lattice_pkg.sv
rtl/predecoder/rk_predecoder_array.sv
formal/predecoder/predecoder_harness.sv
