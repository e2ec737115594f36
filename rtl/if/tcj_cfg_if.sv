// Configuration from csr, with the bank handshakes

interface tcj_cfg_if;
  import tcj_pkg::*;

  // Thresholds by physical bank, and the bank new events take
  thr_t [N_BANKS-1:0] thr;
  logic live_bank;

  // Datapath soft reset, one cycle
  logic soft_rst;

  // Timing registers, applied by ctl at resync
  logic [BUNCH_W-1:0] orbit_length;
  logic [ROT_BITS-1:0] slot;

  // Armed swap, reported by ctl one edge after it swaps, when csr moves the live bank
  logic arm_pending;
  logic [ORBIT_W-1:0] arm_orbit;
  logic swap;

  // End of the old bank's events: last word of the first frame on the new bank
  logic frame_done;
  logic frame_done_bank;

  // Refill of the idle RAM banks from the live ones
  logic refill_req;
  logic parity_test;
  logic cal_refill_done;
  logic jet_refill_done;

  modport csr(
      output thr, live_bank, soft_rst, orbit_length, slot, arm_pending, arm_orbit, refill_req, parity_test,
      input swap, frame_done, frame_done_bank, cal_refill_done, jet_refill_done
  );
  modport ctl(
      input thr, live_bank, soft_rst, orbit_length, slot, arm_pending, arm_orbit,
      output swap, frame_done, frame_done_bank
  );
  modport cal(input thr, live_bank, soft_rst, refill_req, parity_test, output cal_refill_done);
  modport jet(input thr, live_bank, soft_rst, refill_req, parity_test, output jet_refill_done);
  modport unit(input thr, live_bank, soft_rst);
endinterface
