rtl/pkg/rk_pkg.sv
rtl/pkg/rk_lattice_pkg.sv
rtl/pkg/rk_regs_pkg.sv
rtl/lib/rk_sram_1r1w.sv
rtl/lib/rk_sram_1rw.sv
rtl/lib/rk_clock_gate.sv
rtl/common/rk_fifo.sv
rtl/ingress/rk_ingress.sv
rtl/ingress/rk_defect_compressor.sv
rtl/window/rk_window_pkg.sv
rtl/window/rk_window_jobs.sv
rtl/window/rk_window_loader.sv
rtl/window/rk_window_commit.sv
rtl/window/rk_window_intake.sv
rtl/window/rk_window_manager.sv
rtl/lane/rk_uf_tracker.sv
rtl/lane/rk_engine_grow.sv
rtl/lane/rk_engine_fusion.sv
rtl/lane/rk_engine_load.sv
rtl/lane/rk_engine_front.sv
rtl/lane/rk_engine_ports.sv
rtl/lane/rk_cluster_engine.sv
rtl/lane/rk_peel_pkg.sv
rtl/lane/rk_peel_arrival.sv
rtl/lane/rk_peel_output.sv
rtl/lane/rk_peeler.sv
rtl/predecoder/rk_predecoder_array.sv
rtl/predecoder/rk_predecoder.sv
rtl/lane/rk_lane_merge.sv
rtl/lane/rk_lane_engine.sv
rtl/lane/rk_lane_peel.sv
rtl/lane/rk_lane_commit.sv
rtl/lane/rk_lane_backend.sv
rtl/lane/rk_decode_lane.sv
rtl/frame/rk_frame_lane.sv
rtl/frame/rk_pauli_frame.sv
rtl/host/rk_weight_table.sv
rtl/host/rk_weight_config.sv
rtl/host/rk_host_stats.sv
rtl/host/rk_host_regs.sv
rtl/power/rk_power_ctrl.sv
rtl/top/rk_scd_top.sv
