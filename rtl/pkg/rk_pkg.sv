// Shared widths, addresses and the records passed between units.
package rk_pkg;

  // SIZES
  localparam int NUM_PATCHES = 4;
  localparam int PATCH_W = 2;
  localparam int ROUND_W = 16;
  localparam int DIST_W = 4;
  localparam int DIST_MIN = 3;
  localparam int DIST_MAX = 15;
  localparam int WIN_MAX = 30;  // 2 x DIST_MAX rounds
  localparam int T_W = 5;
  localparam int I_W = 4;
  localparam int JJ_W = 3;
  localparam int STAB_W = I_W + JJ_W;  // (i, jj), bit position in a packet
  localparam int NODE_W = T_W + STAB_W;  // (t, i, jj)
  localparam int NUM_NODES = 1 << NODE_W;
  localparam int RC_W = 4;
  localparam int QUBIT_W = 2 * RC_W;  // r * 16 + c
  localparam int SEQ_W = 8;
  localparam int TIME_W = 16;  // deadline, budget and latency registers
  localparam int STAMP_W = 32;  // free-running cycle stamp
  localparam int WEIGHT_W = 3;
  localparam int WEIGHT_DEFAULT = 2;
  localparam int RADIUS_W = 4;
  localparam int NUM_DIRS = 6;
  localparam int NUM_TYPES = 2;

  // INGRESS
  localparam int SYN_DATA_W = 64;
  localparam int SYN_USER_W = 1 + ROUND_W + PATCH_W;  // {final, round, patch}
  localparam int BEATS_PER_PACKET = 8;
  localparam int BEAT_W = 3;

  // EGRESS AND HOST
  localparam int FRM_DATA_W = 32;
  localparam int AXIL_ADDR_W = 12;
  localparam int AXIL_DATA_W = 32;

  // The boundary node sits at t = 31, which no window round reaches.
  localparam logic [NODE_W-1:0] BOUNDARY_NODE = '1;

  // The down edge of round 0 (open bottom) is stored as time edge 31.
  localparam logic [T_W-1:0] BOTTOM_EDGE_T = '1;

  typedef logic [PATCH_W-1:0] patch_t;
  typedef logic [ROUND_W-1:0] round_t;
  typedef logic [DIST_W-1:0] dist_t;
  typedef logic [T_W-1:0] wround_t;
  typedef logic [STAB_W-1:0] stab_t;
  typedef logic [NODE_W-1:0] node_t;
  typedef logic [QUBIT_W-1:0] qubit_t;
  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [STAMP_W-1:0] stamp_t;
  typedef logic [WEIGHT_W-1:0] weight_t;
  typedef logic [RADIUS_W-1:0] radius_t;

  typedef enum logic {
    TYPE_X = 1'b0,
    TYPE_Z = 1'b1
  } stype_e;

  // Direction order is fixed: it sets fusion order and predecoder tie-breaks.
  typedef enum logic [2:0] {
    DIR_UP   = 3'd0,
    DIR_DOWN = 3'd1,
    DIR_PP   = 3'd2,  // (+1,+1), data (i, j)
    DIR_PM   = 3'd3,  // (+1,-1), data (i, j-1)
    DIR_MP   = 3'd4,  // (-1,+1), data (i-1, j)
    DIR_MM   = 3'd5   // (-1,-1), data (i-1, j-1)
  } dir_e;

  typedef logic [NUM_DIRS-1:0] dir_mask_t;  // bit n is dir_e n

  // PATCH CONFIGURATION
  // Start basis of the next stream that the host starts on freshly prepared qubits
  typedef enum logic [1:0] {
    BASIS_NONE = 2'd0,  // measured reference for both types
    BASIS_X    = 2'd1,  // X plaquettes start from zero outcomes
    BASIS_Z    = 2'd2   // Z plaquettes start from zero outcomes
  } basis_e;

  typedef struct packed {
    basis_e basis;  // one-shot, cleared by the stream start that takes it
    logic enable;
    logic single_round;
    logic predecoder_en;
    dist_t distance;
    radius_t radius;  // 0 selects (d-1)/2
  } patch_cfg_t;

  // WINDOW STATUS
  typedef enum logic [1:0] {
    STATUS_OK = 2'd0,
    STATUS_FAILED = 2'd1,  // overrun, nothing committed
    STATUS_DISCARDED = 2'd2,  // resynchronisation, rounds in no window
    STATUS_RSVD = 2'd3
  } status_e;

  // JOB DESCRIPTOR
  typedef struct packed {
    patch_t patch;
    seq_t seq;
    round_t first_round;  // stream round number of window round 0
    logic [T_W-1:0] length;  // W, 1 to 30 (0 only for a discard job)
    logic [T_W-1:0] commit_len;  // C, rounds 0 to C-1 are committed
    logic top_open;
    logic bottom_open;  // first window of a windowed stream
    logic flush;
    logic discard;  // no decoding, header only with STATUS_DISCARDED
    dist_t distance;
    logic single_round;
    logic predecoder_en;
    radius_t radius;
    logic [WIN_MAX-1:0] erasure_rounds;  // bit t: round t carries erasures
    stamp_t close_time;  // ingress TLAST handshake of the closing round
  } job_t;

  // A window as the budget tracks it
  typedef struct packed {
    patch_t patch;
    seq_t   seq;
  } window_id_t;

  // WINDOW LOAD STREAM (window manager to lane)
  typedef enum logic [1:0] {
    LOAD_DEFECT = 2'd0,
    LOAD_ERASURE = 2'd1,
    LOAD_END = 2'd2
  } load_kind_e;

  typedef struct packed {
    load_kind_e kind;
    wround_t t;
    logic [RC_W-1:0] a;  // i for a defect, r for an erasure
    logic [RC_W-1:0] b;  // jj for a defect (upper bit 0), c for an erasure
  } load_t;

  // PREDECODER OUTPUTS (predecoder to the lane's commit merge)
  localparam int NUM_DIST_CLASSES = 7;  // d = 3 + 2k

  typedef logic [NUM_DIST_CLASSES-1:0] dist_mask_t;  // bit k: d = 3 + 2k

  typedef enum logic [1:0] {
    PRE_TOGGLE = 2'd0,  // frame toggle of a space edge in the commit region
    PRE_CUT    = 2'd1,  // up edge from round C-1
    PRE_END    = 2'd2   // last record of a job
  } pre_corr_kind_e;

  typedef struct packed {
    pre_corr_kind_e kind;
    wround_t t;
    qubit_t qubit;
    stab_t stab;
  } pre_corr_t;

  // One per job, in job order
  typedef struct packed {
    job_t job;
    logic engine;  // the engine decodes this job and the peeler commits it
  } pre_order_t;

  // DETECTION BEATS (ingress to compressor)
  typedef struct packed {
    patch_t patch;
    round_t round;
    logic first;  // first packet of a stream, its reference
    logic [NUM_TYPES-1:0] prepared;  // reference: types taken as zero; round 0 erasures: ref_data's type
    logic final_round;
    logic gap;  // the stream restarted after missing rounds
    round_t gap_size;
    stamp_t stamp;  // TLAST handshake time of this packet
    logic [BEAT_W-1:0] beat;
    logic [SYN_DATA_W-1:0] data;  // detection events or erasure flags, masked
    logic [SYN_DATA_W-1:0] ref_data;  // round 0 erasure beats: flags of a prepared reference
  } det_beat_t;

  // SPARSE EVENTS (compressor to window manager)
  typedef enum logic [1:0] {
    EVT_DEFECT_X  = 2'd0,
    EVT_DEFECT_Z  = 2'd1,
    EVT_ERASURE   = 2'd2,
    EVT_ROUND_END = 2'd3
  } evt_kind_e;

  typedef struct packed {
    evt_kind_e kind;
    patch_t patch;
    round_t round;
    logic [QUBIT_W-1:0] index;  // stab_t for defects, qubit_t for erasures
    logic [NUM_TYPES-1:0] types;  // erasures: the types that take it
    logic first;
    logic [NUM_TYPES-1:0] prepared;  // round end of a reference: types taken as zero
    logic final_round;
    logic gap;
    round_t gap_size;
    stamp_t stamp;
  } evt_t;

  // COMMIT STREAM (lane to Pauli frame)
  typedef enum logic [1:0] {
    COMMIT_HEADER = 2'd0,
    COMMIT_TOGGLE = 2'd1,
    COMMIT_END = 2'd2
  } commit_kind_e;

  typedef struct packed {
    commit_kind_e kind;
    patch_t patch;
    seq_t seq;
    round_t first_round;
    logic [T_W-1:0] commit_len;
    status_e status;
    logic flush;
    stamp_t close_time;
    wround_t t;  // toggle round within the window
    qubit_t qubit;  // toggle data qubit r * 16 + c
  } commit_t;

  // FRAME UPDATE HEADER WORD
  typedef struct packed {
    logic marker;  // 1 for a header, 0 for a toggle word
    logic reserved;
    logic flush;
    status_e status;
    logic stype;
    patch_t patch;
    seq_t seq;
    round_t first_round;
  } frame_header_t;

  // CUT STREAM (lane to window manager)
  typedef enum logic {
    CUT_TOGGLE = 1'b0,
    CUT_DONE   = 1'b1
  } cut_kind_e;

  typedef struct packed {
    cut_kind_e kind;
    stab_t stab;
    status_e status;
  } cut_t;

  // WEIGHT AND CONFIGURATION COMMANDS (host registers to weight table)
  typedef enum logic [1:0] {
    WCMD_SPACE  = 2'd0,  // one data qubit, one type
    WCMD_TIME   = 2'd1,  // one stabilizer, one type
    WCMD_CONFIG = 2'd2   // patch configuration
  } wcmd_kind_e;

  typedef struct packed {
    wcmd_kind_e kind;
    patch_t patch;
    stype_e stype;
    logic [QUBIT_W-1:0] location;  // qubit_t or stab_t
    weight_t weight;
    patch_cfg_t cfg;
  } wcmd_t;

  // STATISTICS EVENTS (to host registers)
  typedef struct packed {
    logic defect_x;
    logic defect_z;
    logic escalation_x;
    logic escalation_z;
    logic overrun_x;
    logic overrun_z;
    logic failed_window;
    logic lost_rounds;
    round_t lost_count;
    logic [1:0] dropped_packet;  // the round buffer's and the window manager's drops in one cycle
    logic ring_overflow;
    logic late_window;
    logic committed_window;
    logic engine_on_x;
    logic engine_on_z;
    logic [6:0] outside_bits;  // set bits outside the lattice in one beat
    logic latency_valid;
    logic [TIME_W-1:0] latency;  // held at 65,535
  } stat_events_t;

  // LOGICAL READOUT
  typedef struct packed {
    patch_t patch;
    logic   basis;  // 0: Z basis (X frame on row 0), 1: X basis (Z frame on column 0)
    logic   raw;
    round_t round;
  } logical_req_t;

  typedef struct packed {
    logic result;
    logic invalid;  // a window failed or was discarded since the last frame clear
    logic expired;  // the round is older than the held history
  } logical_resp_t;


  // LANE MEMORIES
  localparam int NODE_WORD_W = NODE_W - 1;  // node RAM, two entries a word
  localparam int EDGE_WORD_W = 7;  // edge bank, 16 edges a word
  localparam int WT_ADDR_W = 7;  // weight table, four nodes a word
  localparam int RAM_DATA_W = 64;
  localparam int NUM_EDGE_BANKS = 6;  // space by (r & 1, c & 1), then time by t & 1
  localparam int TOUCHED_W = NODE_W;  // touched list index
  localparam int COUNT_W = NODE_W + 1;

  // Node RAM entry. A root has parent equal to its own address and holds the cluster fields.
  typedef struct packed {
    logic member;
    logic defect;
    logic visited;  // peeler walk mark
    node_t parent;
    logic [COUNT_W-1:0] size;
    logic parity;
    logic boundary;
    logic [1:0] spare;
  } node_entry_t;

  // Edge slot: growth in half-edge units and the spanning-forest mark
  typedef struct packed {
    logic tree;
    logic [WEIGHT_W-1:0] growth;
  } edge_slot_t;

  // UNIT ENABLES
  // Each lane has three enables, placed X then Z so that a pair is indexed by stype_e.
  typedef enum logic [3:0] {
    UNIT_INGRESS = 4'd0,
    UNIT_COMPRESSOR = 4'd1,
    UNIT_WINDOW = 4'd2,
    UNIT_PRE_X = 4'd3,  // predecoder and commit merge
    UNIT_PRE_Z = 4'd4,
    UNIT_ENGINE_X = 4'd5,  // growth engine and tracker
    UNIT_ENGINE_Z = 4'd6,
    UNIT_PEEL_X = 4'd7,
    UNIT_PEEL_Z = 4'd8,
    UNIT_FRAME = 4'd9,
    UNIT_WEIGHT = 4'd10
  } unit_e;
  localparam int NUM_UNITS = 11;

endpackage
