// Host register offsets and fields.
package rk_regs_pkg;
  import rk_pkg::*;

  localparam logic [31:0] ID_VALUE = 32'h524b_5343;  // "RKSC"
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;

  // GLOBAL
  localparam logic [AXIL_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [AXIL_ADDR_W-1:0] REG_VERSION = 12'h004;
  localparam logic [AXIL_ADDR_W-1:0] REG_STATUS = 12'h008;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_STATUS = 12'h010;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h014;
  localparam logic [AXIL_ADDR_W-1:0] REG_BUDGET_X = 12'h018;
  localparam logic [AXIL_ADDR_W-1:0] REG_BUDGET_Z = 12'h01C;
  localparam logic [AXIL_ADDR_W-1:0] REG_DEADLINE = 12'h020;
  localparam logic [AXIL_ADDR_W-1:0] REG_FRAME_CLEAR = 12'h024;
  localparam logic [AXIL_ADDR_W-1:0] REG_STATS_CLEAR = 12'h028;

  // WEIGHTS AND PATCHES
  localparam logic [AXIL_ADDR_W-1:0] REG_WEIGHT_CMD = 12'h030;
  localparam logic [AXIL_ADDR_W-1:0] REG_PATCH_CFG = 12'h040;  // + 4 x patch, pending value
  localparam logic [AXIL_ADDR_W-1:0] REG_PATCH_ACTIVE = 12'h050;  // + 4 x patch, read only

  // LOGICAL READOUT
  localparam logic [AXIL_ADDR_W-1:0] REG_LOGICAL_REQ = 12'h060;
  localparam logic [AXIL_ADDR_W-1:0] REG_LOGICAL_RESP = 12'h064;

  // FRAME READ
  localparam logic [AXIL_ADDR_W-1:0] REG_FRAME_ADDR = 12'h070;
  localparam logic [AXIL_ADDR_W-1:0] REG_FRAME_DATA = 12'h074;

  // COUNTERS
  localparam logic [AXIL_ADDR_W-1:0] REG_CNT_DEFECTS_X = 12'h100;
  localparam logic [AXIL_ADDR_W-1:0] REG_CNT_DEFECTS_Z = 12'h104;
  localparam logic [AXIL_ADDR_W-1:0] REG_CNT_ESCALATIONS_X = 12'h108;
  localparam logic [AXIL_ADDR_W-1:0] REG_CNT_ESCALATIONS_Z = 12'h10C;
  localparam logic [AXIL_ADDR_W-1:0] REG_CNT_OVERRUNS = 12'h110;
  localparam logic [AXIL_ADDR_W-1:0] REG_CNT_FAILED_WINDOWS = 12'h114;
  localparam logic [AXIL_ADDR_W-1:0] REG_CNT_LOST_ROUNDS = 12'h118;
  localparam logic [AXIL_ADDR_W-1:0] REG_CNT_DROPPED_PACKETS = 12'h11C;
  localparam logic [AXIL_ADDR_W-1:0] REG_CNT_RING_OVERFLOWS = 12'h120;
  localparam logic [AXIL_ADDR_W-1:0] REG_CNT_LATE_WINDOWS = 12'h124;
  localparam logic [AXIL_ADDR_W-1:0] REG_CNT_COMMITTED_WINDOWS = 12'h128;
  localparam logic [AXIL_ADDR_W-1:0] REG_CNT_ENGINE_CYCLES_X = 12'h12C;
  localparam logic [AXIL_ADDR_W-1:0] REG_CNT_ENGINE_CYCLES_Z = 12'h130;
  localparam logic [AXIL_ADDR_W-1:0] REG_CNT_TOTAL_CYCLES = 12'h134;
  localparam logic [AXIL_ADDR_W-1:0] REG_CNT_OUTSIDE_BITS = 12'h138;
  localparam int NUM_COUNTERS = 15;

  // LATENCY HISTOGRAM: 16 bins of 128 cycles, the last bin open-ended
  localparam logic [AXIL_ADDR_W-1:0] REG_HIST_BASE = 12'h180;
  localparam int HIST_BINS = 16;
  localparam int HIST_BIN_SHIFT = 7;

  // STATUS FIELDS
  localparam int STATUS_READY_BIT = 0;
  localparam int STATUS_WEIGHT_ERR_BIT = 8;  // sticky, cleared by writing 1

  // INTERRUPT BITS
  localparam int IRQ_DROPPED_PACKET = 0;
  localparam int IRQ_LOST_ROUNDS = 1;
  localparam int IRQ_RING_OVERFLOW = 2;
  localparam int IRQ_OVERRUN = 3;
  localparam int IRQ_FAILED_WINDOW = 4;
  localparam int IRQ_LATE_WINDOW = 5;
  localparam int IRQ_WEIGHT_ERROR = 6;
  localparam int IRQ_LOGICAL_DONE = 7;
  localparam int NUM_IRQ = 8;

  // WEIGHT_CMD FIELDS
  localparam int WCMD_WEIGHT_LSB = 0;  // [2:0]
  localparam int WCMD_LOCATION_LSB = 8;  // [15:8] r * 16 + c or i * 8 + jj
  localparam int WCMD_KIND_BIT = 16;  // 0 space edge, 1 time edge
  localparam int WCMD_TYPE_BIT = 17;  // 0 X graph, 1 Z graph
  localparam int WCMD_PATCH_LSB = 20;  // [21:20]

  // PATCH_CFG FIELDS
  localparam int CFG_ENABLE_BIT = 0;
  localparam int CFG_SINGLE_ROUND_BIT = 1;
  localparam int CFG_PREDECODER_BIT = 2;
  localparam int CFG_DISTANCE_LSB = 4;  // [7:4]
  localparam int CFG_RADIUS_LSB = 8;  // [11:8]
  localparam int CFG_BASIS_LSB = 12;  // [13:12], 3 gets SLVERR
  localparam int CFG_BASIS_W = $bits(basis_e);
  localparam int CFG_BASIS_NONE = int'(BASIS_NONE);
  localparam int CFG_BASIS_X = int'(BASIS_X);
  localparam int CFG_BASIS_Z = int'(BASIS_Z);

  // LOGICAL_REQ AND LOGICAL_RESP FIELDS
  localparam int LREQ_PATCH_LSB = 0;  // [1:0]
  localparam int LREQ_BASIS_BIT = 2;
  localparam int LREQ_RAW_BIT = 3;
  localparam int LREQ_ROUND_LSB = 16;  // [31:16]
  localparam int LRESP_VALID_BIT = 0;
  localparam int LRESP_RESULT_BIT = 1;
  localparam int LRESP_INVALID_BIT = 2;
  localparam int LRESP_EXPIRED_BIT = 3;
  localparam int LRESP_BUSY_BIT = 4;

  // FRAME_ADDR FIELDS
  localparam int FRAME_WORD_W = 3;  // 32 data qubits a word
  localparam int FRAME_ADDR_W = PATCH_W + 1 + FRAME_WORD_W;

  typedef struct packed {
    logic [FRAME_WORD_W-1:0] word;  // [5:3]
    logic frame;  // [2] 0 X frame bits, 1 Z frame bits
    patch_t patch;  // [1:0]
  } frame_addr_t;

  // RESET VALUES
  localparam logic [15:0] BUDGET_RESET = 16'd200;
  localparam logic [15:0] DEADLINE_RESET = 16'd1440;
  localparam int DIST_RESET = 3;

endpackage
