// Status and error events for the registers

interface tcj_status_if;
  import tcj_pkg::*;

  // Lanes
  logic [N_LANES-1:0] lane_locked;
  logic [N_LANES-1:0] lane_fail;
  logic [N_LANES-1:0] lane_crc;

  // LUT parity
  logic cal_parity;
  logic jet_parity;

  // Timing, each from a flop. orbit_advance is high one edge after the edge that advanced the orbit.
  logic marker_err;
  logic slot_drop;
  logic frame_sent;
  logic synced;
  logic orbit_advance;
  logic [BUNCH_W-1:0] bunch;
  logic [ORBIT_W-1:0] orbit;

  // Disagreement between the copies of the live timing settings
  logic ctl_tmr_mismatch;

  modport rx(output lane_locked, lane_fail, lane_crc);
  modport cal(output cal_parity);
  modport jet(output jet_parity);
  modport ctl(
      output marker_err, slot_drop, frame_sent, synced, orbit_advance, bunch, orbit, ctl_tmr_mismatch
  );
  modport csr(
      input lane_locked, lane_fail, lane_crc, cal_parity, jet_parity,
      input marker_err, slot_drop, frame_sent, synced, orbit_advance, bunch, orbit, ctl_tmr_mismatch
  );
endinterface
