// Event flag post into the event record

interface tcj_flag_if;
  import tcj_pkg::*;

  logic valid;
  logic [TAG_W-1:0] tag;
  flags_t flags;

  modport source(output valid, tag, flags);
  modport sink(input valid, tag, flags);
endinterface
