// Event timing from ctl

interface tcj_timing_if;
  import tcj_pkg::*;

  // Event start, sampled at edge E_k + 1; ev_resync marks the first event after a resync
  logic ev_start;
  logic [TAG_W-1:0] ev_tag;
  logic ev_bank;
  logic ev_resync;

  // Accepted orbit marker, sampled one edge after the marker
  logic marker;

  // Frame start, sampled by tx at edge E_k + FRAME_L - TX_LAT
  logic frame_start;
  logic [TAG_W-1:0] frame_tag;
  logic [BUNCH_W-1:0] frame_bunch;
  logic [ORBIT_W-1:0] frame_orbit;
  flags_t frame_flags;

  modport source(
      output ev_start, ev_tag, ev_bank, ev_resync, marker,
      output frame_start, frame_tag, frame_bunch, frame_orbit, frame_flags
  );
  modport sink(
      input ev_start, ev_tag, ev_bank, ev_resync, marker,
      input frame_start, frame_tag, frame_bunch, frame_orbit, frame_flags
  );
endinterface
