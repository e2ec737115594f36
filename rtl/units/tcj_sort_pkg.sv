// Sorter key

package tcj_sort_pkg;
  import tcj_pkg::*;

  localparam int KEY_W = 1 + OBJ_ET_W + IDX_BITS;
  typedef logic [KEY_W-1:0] key_t;

  // Valid first, then ET, then the lower tower index
  function automatic key_t sort_key(input slot_t entry);
    return {entry.valid, entry.obj.et, ~entry.obj.eta[ETA_BITS-1:0], ~entry.obj.phi[PHI_BITS-1:0]};
  endfunction

  function automatic logic ranks_above(input slot_t a, input slot_t b);
    return sort_key(a) > sort_key(b);
  endfunction

endpackage
