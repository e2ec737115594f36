// Calibrated strip stream, cal to the finders

interface tcj_cal_strip_if;
  import tcj_pkg::*;

  logic valid;
  logic first;
  logic last;
  logic [ETA_BITS-1:0] eta;
  logic [TAG_W-1:0] tag;
  logic bank;
  cal_tower_t [N_PHI-1:0] tower;

  modport source(output valid, first, last, eta, tag, bank, tower);
  modport sink(input valid, first, last, eta, tag, bank, tower);
endinterface
