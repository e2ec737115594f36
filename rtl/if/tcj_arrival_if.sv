// Arrival-order stream, rx to perm

interface tcj_arrival_if;
  import tcj_pkg::*;

  logic valid;
  logic first;
  logic last;
  logic [ETA_BITS-1:0] index;
  logic [TAG_W-1:0] tag;
  logic bank;
  raw_tower_t [N_LANES-1:0][TOWERS_PER_WORD-1:0] tower;

  modport source(output valid, first, last, index, tag, bank, tower);
  modport sink(input valid, first, last, index, tag, bank, tower);
endinterface
