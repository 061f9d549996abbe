// Unit enables from busy and wake, the cycle stamp, and per-window lane budgets with overrun.
module rk_power_ctrl
  import rk_pkg::*;
(
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    // Unit enables
    input  logic            [        NUM_UNITS-1:0] i_busy,
    input  logic            [        NUM_UNITS-1:0] i_wake,
    output logic            [        NUM_UNITS-1:0] o_unit_en,
    // Lane budgets, index TYPE_X and TYPE_Z
    input  logic            [        NUM_TYPES-1:0] i_job_start,
    input  stamp_t          [        NUM_TYPES-1:0] i_job_close_time,
    input  logic            [        NUM_TYPES-1:0] i_budget_run,
    input  logic [NUM_TYPES-1:0][        PATCH_W:0] i_queued,
    input  logic [NUM_TYPES-1:0][       TIME_W-1:0] i_budget,
    input  logic            [           TIME_W-1:0] i_deadline,
    output logic            [        NUM_TYPES-1:0] o_overrun,
    // Time
    output stamp_t                                  o_now
);

endmodule
