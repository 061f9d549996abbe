dv/common/rk_ref_decoder_pkg.sv
dv/common/rk_ref_model_pkg.sv
dv/common/rk_tb_env_pkg.sv
