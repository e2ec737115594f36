// Register and window access, csr to spy

interface tcj_spy_bus_if;
  import tcj_pkg::*;

  localparam int ADDR_W = 16;

  // One-cycle request; ack, err and rdata answer it one or more cycles later
  logic req;
  logic we;
  logic [ADDR_W-1:0] addr;
  logic [31:0] wdata;
  logic [3:0] strb;
  logic ack;
  logic err;
  logic [31:0] rdata;

  // Interrupt events, one cycle each
  logic frozen_event;
  logic play_done_event;

  // Disagreement between the copies of a triplicated spy setting, registered
  logic tmr_mismatch;

  modport master(
      output req, we, addr, wdata, strb,
      input ack, err, rdata, frozen_event, play_done_event, tmr_mismatch
  );
  modport slave(
      input req, we, addr, wdata, strb,
      output ack, err, rdata, frozen_event, play_done_event, tmr_mismatch
  );
endinterface
