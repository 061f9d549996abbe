// Window shape and direction code shared by the peeler and its parts.
package rk_peel_pkg;
  import rk_pkg::*;

  localparam logic [2:0] NO_DIR = 3'd7;  // root of a tree without a boundary edge

  // Window shape as seen by the edge checks
  typedef struct packed {
    dist_t          distance;
    logic [T_W-1:0] length;
    logic           top_open;
    logic           bottom_open;
    logic           single_round;
  } shape_t;

endpackage
