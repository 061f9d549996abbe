dv/common/rk_ref_decoder_pkg.sv
dv/common/rk_ref_model_pkg.sv
dv/unit/lane/lane_tb_pkg.sv
dv/unit/lane/lane_agent.sv
