dv/common/rk_ref_decoder_pkg.sv
