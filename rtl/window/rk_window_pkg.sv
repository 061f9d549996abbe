// Ring sizes and job list entries shared by the window manager and its intake.
package rk_window_pkg;
  import rk_pkg::*;

  // SIZES
  localparam int DRING_DEPTH = 512;  // defect entries per patch and type
  localparam int ERING_DEPTH = 256;  // erasure entries per patch
  localparam int DPTR_W = $clog2(DRING_DEPTH) + 1;  // with wrap bit
  localparam int EPTR_W = $clog2(ERING_DEPTH) + 1;
  localparam int ENTRY_W = 16;
  localparam int EROUND_W = ENTRY_W - NUM_TYPES - QUBIT_W;  // low bits of an erasure's round
  localparam int SLOT_W = 2;  // four entries a RAM word
  localparam int DWORDS = NUM_PATCHES * DRING_DEPTH / 4;
  localparam int EWORDS = NUM_PATCHES * ERING_DEPTH / 4;
  localparam int DADDR_W = PATCH_W + DPTR_W - 1 - SLOT_W;
  localparam int EADDR_W = PATCH_W + EPTR_W - 1 - SLOT_W;
  localparam int CUT_W = 1 << STAB_W;
  localparam int EPOCH_W = 4;
  localparam int LIST_DEPTH = 8;

  typedef logic [DPTR_W-1:0] dptr_t;
  typedef logic [EPTR_W-1:0] eptr_t;
  typedef logic [EPOCH_W-1:0] epoch_t;
  typedef logic [CUT_W-1:0] cut_bits_t;

  // Erasure ring entry
  // The round keeps only its low bits, which is enough to place it in a window of WIN_MAX rounds.
  typedef struct packed {
    logic [NUM_TYPES-1:0] types;
    logic [EROUND_W-1:0] round;
    qubit_t qubit;
  } erasure_entry_t;

  // A closed window as kept in the job list
  typedef struct packed {
    job_t job;
    epoch_t epoch;
    logic end_stream;  // final or restart flush, its cut never reaches a later window
    logic [NUM_TYPES-1:0] prepared;  // types with a zero reference, first window only
    logic [NUM_TYPES-1:0] erasure_first;  // round 0 carries erasures of that type
    dptr_t [NUM_TYPES-1:0] dstart;
    dptr_t [NUM_TYPES-1:0] dcommit;
    dptr_t [NUM_TYPES-1:0] dend;
    eptr_t estart;
    eptr_t ecommit;
    eptr_t eend;
  } entry_t;

  // A window offered to or held by one lane
  typedef struct packed {
    job_t   job;
    epoch_t epoch;
    logic   end_stream;
    dptr_t  dstart;
    dptr_t  dcommit;
    dptr_t  dend;
    eptr_t  estart;
    eptr_t  ecommit;
    eptr_t  eend;
  } lane_job_t;

  localparam int ENTRY_BITS = $bits(entry_t);

  // Only round 0 of a prepared first window differs between the lanes.
  function automatic lane_job_t lane_view(input entry_t entry, input int t);
    lane_job_t view;
    view.job = entry.job;
    view.job.bottom_open = entry.job.bottom_open && !entry.prepared[t];
    view.job.erasure_rounds[0] = entry.erasure_first[t];
    view.epoch = entry.epoch;
    view.end_stream = entry.end_stream;
    view.dstart = entry.dstart[t];
    view.dcommit = entry.dcommit[t];
    view.dend = entry.dend[t];
    view.estart = entry.estart;
    view.ecommit = entry.ecommit;
    view.eend = entry.eend;
    return view;
  endfunction

endpackage
