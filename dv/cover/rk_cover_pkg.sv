// Shared state of the cover monitors bound into the lanes.
package rk_cover_pkg;
  import rk_pkg::*;
  import rk_lattice_pkg::*;

  // Space edges erased in the job the growth engine of each lane holds now
  bit erased_edges[NUM_TYPES][edge_loc_t];

endpackage
