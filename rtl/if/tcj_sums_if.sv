// Energy sums of one event, sums to framer

interface tcj_sums_if;
  import tcj_pkg::*;

  // Total ET and missing ET
  logic met_valid;
  logic [TAG_W-1:0] met_tag;
  logic [SUM_ET_W-1:0] et_total;
  logic et_sat;
  logic [MISS_W-1:0] met;
  logic [ANGLE_W-1:0] met_phi;

  // HT and missing HT
  logic mht_valid;
  logic [TAG_W-1:0] mht_tag;
  logic [SUM_HT_W-1:0] ht;
  logic ht_sat;
  logic [MISS_W-1:0] mht;
  logic [ANGLE_W-1:0] mht_phi;

  modport source(
      output met_valid, met_tag, et_total, et_sat, met, met_phi,
      output mht_valid, mht_tag, ht, ht_sat, mht, mht_phi
  );
  modport sink(
      input met_valid, met_tag, et_total, et_sat, met, met_phi,
      input mht_valid, mht_tag, ht, ht_sat, mht, mht_phi
  );
endinterface
