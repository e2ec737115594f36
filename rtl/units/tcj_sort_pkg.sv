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

  // Candidate of one centre. Every candidate of a centre has the centre's
  // eta, so the network carries it once per centre instead of per slot.
  typedef struct packed {
    logic valid;
    logic [OBJ_QUAL_W-1:0] quality;
    logic [OBJ_PHI_W-1:0] phi;
    logic [OBJ_ET_W-1:0] et;
  } strip_slot_t;

  localparam int STRIP_KEY_W = 1 + OBJ_ET_W + PHI_BITS;
  typedef logic [STRIP_KEY_W-1:0] strip_key_t;

  // Order within one centre: valid first, then ET, then the lower phi. The
  // quality bits ride along unsorted.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic strip_key_t strip_key(input strip_slot_t entry);
    return {entry.valid, entry.et, ~entry.phi[PHI_BITS-1:0]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic strip_above(input strip_slot_t a, input strip_slot_t b);
    return strip_key(a) > strip_key(b);
  endfunction

  // Drop the eta of a candidate, empty slots zeroed
  function automatic strip_slot_t to_strip(input slot_t entry);
    strip_slot_t slot;
    slot = '0;
    if (entry.valid) begin
      slot.valid = 1'b1;
      slot.quality = entry.obj.quality;
      slot.phi = entry.obj.phi;
      slot.et = entry.obj.et;
    end
    return slot;
  endfunction

  // Put the centre's eta back, empty slots zeroed
  function automatic slot_t with_eta(input strip_slot_t entry, input logic [ETA_BITS-1:0] eta);
    slot_t slot;
    slot = '0;
    if (entry.valid) begin
      slot.valid = 1'b1;
      slot.obj.quality = entry.quality;
      slot.obj.phi = entry.phi;
      slot.obj.eta = OBJ_ETA_W'(eta);
      slot.obj.et = entry.et;
    end
    return slot;
  endfunction

  // Network stages of n inputs, one compare-exchange level per stage with
  // the first level in the input stage
  function automatic int net_stages(input int n);
    return bitonic_stages(n);
  endfunction

  // Network, compare, count and merge stages
  function automatic int sort_latency(input int n);
    return net_stages(n) + 3;
  endfunction

endpackage
