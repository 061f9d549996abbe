`define LANE_TARGETS
`define LANE_TB_NAME tb_lane_targets
`include "tb_decode_lane.sv"
