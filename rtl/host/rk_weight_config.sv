// Node-indexed weight tables per lane, pending buffers per patch and shadowed patch configuration.
module rk_weight_config
  import rk_pkg::*;
(
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    // Host commands, answered by o_wcmd_done with o_wcmd_error
    input  logic                                         i_wcmd_valid,
    output logic                                         o_wcmd_ready,
    input  wcmd_t                                        i_wcmd,
    output logic                                         o_wcmd_done,
    output logic                                         o_wcmd_error,
    // Window close from the window manager
    input  logic                                         i_seal_valid,
    output logic                                         o_seal_ready,
    input  patch_t                                       i_seal_patch,
    input  seq_t                                         i_seal_seq,
    // Patches with no open stream anywhere in the block
    input  logic            [           NUM_PATCHES-1:0] i_patch_idle,
    output patch_cfg_t      [           NUM_PATCHES-1:0] o_active_cfg,
    output patch_cfg_t      [           NUM_PATCHES-1:0] o_pending_cfg,
    output logic            [           NUM_PATCHES-1:0] o_cfg_structural,
    // Lane weight reads, index TYPE_X and TYPE_Z
    input  logic            [             NUM_TYPES-1:0] i_wt_rd_en,
    input  logic [NUM_TYPES-1:0][        WT_ADDR_W-1:0]  i_wt_rd_addr,
    output logic [NUM_TYPES-1:0][       RAM_DATA_W-1:0]  o_wt_rd_data,
    input  logic            [             NUM_TYPES-1:0] i_pwt_rd_en,
    input  logic [NUM_TYPES-1:0][        WT_ADDR_W-1:0]  i_pwt_rd_addr,
    output logic [NUM_TYPES-1:0][       RAM_DATA_W-1:0]  o_pwt_rd_data,
    // Sealed updates applied before each window enters its lane
    input  logic            [             NUM_TYPES-1:0] i_apply_req,
    input  patch_t          [             NUM_TYPES-1:0] i_apply_patch,
    input  seq_t            [             NUM_TYPES-1:0] i_apply_seq,
    output logic            [             NUM_TYPES-1:0] o_apply_done,
    output logic                                         o_busy
);

endmodule
