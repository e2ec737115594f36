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

  // Candidate in the network. Eta is cut to ETA_BITS to save flops, which is
  // safe because tcj_sort_chk asserts that no candidate lies above its centre.
  typedef struct packed {
    logic valid;
    logic [OBJ_QUAL_W-1:0] quality;
    logic [OBJ_PHI_W-1:0] phi;
    logic [ETA_BITS-1:0] eta;
    logic [OBJ_ET_W-1:0] et;
  } centre_slot_t;

  // Narrow a candidate, empty slots zeroed
  function automatic centre_slot_t to_centre(input slot_t entry);
    centre_slot_t slot;
    slot = '0;
    if (entry.valid) begin
      slot.valid = 1'b1;
      slot.quality = entry.obj.quality;
      slot.phi = entry.obj.phi;
      slot.eta = entry.obj.eta[ETA_BITS-1:0];
      slot.et = entry.obj.et;
    end
    return slot;
  endfunction

  // Widen a network entry. Empty entries are already zero in the network.
  function automatic slot_t to_slot(input centre_slot_t entry);
    slot_t slot;
    slot.valid = entry.valid;
    slot.obj.quality = entry.quality;
    slot.obj.phi = entry.phi;
    slot.obj.eta = OBJ_ETA_W'(entry.eta);
    slot.obj.et = entry.et;
    return slot;
  endfunction

  // Order within the network, on the key of the merge
  function automatic logic centre_above(input centre_slot_t a, input centre_slot_t b);
    return ranks_above(to_slot(a), to_slot(b));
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
