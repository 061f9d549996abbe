// AXI4-Lite register file, statistics counters, latency histogram and the interrupt.
module rk_host_regs
  import rk_pkg::*;
(
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    // AXI4-Lite
    input  logic                                      i_axil_awvalid,
    output logic                                      o_axil_awready,
    input  logic            [        AXIL_ADDR_W-1:0] i_axil_awaddr,
    input  logic            [                    2:0] i_axil_awprot,
    input  logic                                      i_axil_wvalid,
    output logic                                      o_axil_wready,
    input  logic            [        AXIL_DATA_W-1:0] i_axil_wdata,
    input  logic            [                    3:0] i_axil_wstrb,
    output logic                                      o_axil_bvalid,
    input  logic                                      i_axil_bready,
    output logic            [                    1:0] o_axil_bresp,
    input  logic                                      i_axil_arvalid,
    output logic                                      o_axil_arready,
    input  logic            [        AXIL_ADDR_W-1:0] i_axil_araddr,
    input  logic            [                    2:0] i_axil_arprot,
    output logic                                      o_axil_rvalid,
    input  logic                                      i_axil_rready,
    output logic            [        AXIL_DATA_W-1:0] o_axil_rdata,
    output logic            [                    1:0] o_axil_rresp,
    output logic                                      o_irq,
    // Weight table and patch configuration
    output logic                                      o_wcmd_valid,
    input  logic                                      i_wcmd_ready,
    output wcmd_t                                     o_wcmd,
    input  logic                                      i_wcmd_done,
    input  logic                                      i_wcmd_error,
    input  patch_cfg_t      [        NUM_PATCHES-1:0] i_active_cfg,
    input  patch_cfg_t      [        NUM_PATCHES-1:0] i_pending_cfg,
    // Budgets
    output logic [NUM_TYPES-1:0][         TIME_W-1:0] o_budget,
    output logic            [             TIME_W-1:0] o_deadline,
    // Frame clear and logical readout
    output logic                                      o_clear_valid,
    input  logic                                      i_clear_ready,
    output logic            [        NUM_PATCHES-1:0] o_clear_patches,
    output logic                                      o_lreq_valid,
    input  logic                                      i_lreq_ready,
    output logical_req_t                              o_lreq,
    input  logic                                      i_lresp_valid,
    input  logical_resp_t                             i_lresp,
    // Status and statistics
    input  logic                                      i_ready,
    input  stat_events_t                              i_events
);

endmodule
