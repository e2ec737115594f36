// Sorted top-N list of one event, sorter to framer

interface tcj_list_if #(
    parameter int N = 12
);
  import tcj_pkg::*;

  logic valid;
  logic [TAG_W-1:0] tag;
  slot_t [N-1:0] entry;

  modport source(output valid, tag, entry);
  modport sink(input valid, tag, entry);
endinterface
