// Candidate slots of one centre, finder to sorter and sums

interface tcj_cand_if #(
    parameter int N_SLOT = 16
);
  import tcj_pkg::*;

  logic valid;
  logic first;
  logic last;
  logic [ETA_BITS-1:0] centre;
  logic [TAG_W-1:0] tag;
  logic bank;
  slot_t [N_SLOT-1:0] slot;

  modport source(output valid, first, last, centre, tag, bank, slot);
  modport sink(input valid, first, last, centre, tag, bank, slot);
endinterface
