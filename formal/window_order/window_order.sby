[tasks]
one_patch prove
two_patches prove
cover

[options]
prove: mode bmc
one_patch: depth 17
two_patches: depth 14
cover: mode cover
cover: depth 13
one_patch: timeout 1500
two_patches: timeout 1500
cover: timeout 1500

[engines]
prove: abc bmc3
cover: smtbmc yices

[script]
~two_patches: read_slang -DFORMAL -DSYNTHESIS -G USED_PATCHES=1 --top window_order_harness rk_pkg.sv rk_fifo.sv rk_sram_1r1w.sv fakeregfile_128x64.sv rk_window_pkg.sv rk_window_jobs.sv rk_window_loader.sv rk_window_commit.sv rk_window_intake.sv rk_window_manager.sv window_order_harness.sv
two_patches: read_slang -DFORMAL -DSYNTHESIS --top window_order_harness rk_pkg.sv rk_fifo.sv rk_sram_1r1w.sv fakeregfile_128x64.sv rk_window_pkg.sv rk_window_jobs.sv rk_window_loader.sv rk_window_commit.sv rk_window_intake.sv rk_window_manager.sv window_order_harness.sv
prep -top window_order_harness

[files]
rtl/pkg/rk_pkg.sv
rtl/common/rk_fifo.sv
rtl/lib/rk_sram_1r1w.sv
formal/common/fakeregfile_128x64.sv
rtl/window/rk_window_pkg.sv
rtl/window/rk_window_jobs.sv
rtl/window/rk_window_loader.sv
rtl/window/rk_window_commit.sv
rtl/window/rk_window_intake.sv
rtl/window/rk_window_manager.sv
formal/window_order/window_order_harness.sv
