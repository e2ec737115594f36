// Spy checks

module tcj_spy_chk
  import tcj_pkg::*;
  import tcj_spy_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic soft_rst,
    input logic req,
    input logic pending,
    input logic ack,
    input logic err,
    input logic error,
    input logic armed,
    input logic frozen,
    input logic frame_only,
    input logic arm,
    input logic arm_frame,
    input logic play_start,
    input logic freeze,
    input logic frozen_event,
    input logic playing,
    input logic play,
    input logic play_ready,
    input logic play_begin,
    input logic lane_valid,
    input logic lane_last,
    input logic capture,
    input logic play_read,
    input logic in_access,
    input logic in_hold,
    input logic in_retry,
    input logic access_we,
    input logic in_port_read,
    input logic in_read,
    input logic frame_read,
    input logic capture_pending,
    input logic capture_now,
    input logic play_load,
    input logic play_load_ram,
    input logic play_ram_due,
    input logic play_keep_ahead,
    input logic frame_store,
    input logic frame_access,
    input logic tx_valid,
    input logic tx_first,
    input logic frame_done,
    input logic play_done,
    input logic freeze_request,
    input logic bunch_hit,
    input logic orbit_en,
    input logic flag_hit,
    input logic play_endless,
    input logic play_stopping,
    input logic play_pass_end,
    input logic [15:0] access_addr,
    input logic [LANE_BITS-1:0] lane_select,
    input logic [LANE_BITS-1:0] lane_select_next,
    input logic lane_select_mismatch,
    input logic [N_LANES-1:0] in_write_hit,
    input logic [SPY_ROW_W-1:0] in_write_row,
    input logic [N_LANES-1:0] in_write_data_select,
    input logic [N_LANES-1:0] in_mask_high,
    input logic [N_LANES-1:0] in_mask_low,
    input logic [N_LANES-1:0] in_lane_hit,
    input logic [N_LANES-1:0] in_play_port,
    input logic frame_write,
    input logic [FRAME_ROW_W-1:0] frame_write_row,
    input logic [OUT_W/32-1:0] frame_write_mask,
    input logic [(OUT_W+63)/64-1:0] frame_write_data_select,
    input logic [OUT_W-1:0] frame_stored_data,
    input logic [3:0][FRAME_WORD_W-1:0] frame_read_word,
    input logic [BUNCH_W-1:0] cond_bunch,
    input logic cond_bunch_en,
    input logic [ORBIT_W-1:0] cond_orbit,
    input flags_t flag_mask,
    input logic bunch_sampled_hit,
    input logic orbit_sampled_hit,
    input logic flag_sampled_hit,
    input logic settings_mismatch,
    input logic tmr_mismatch
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // One request at a time, answered one edge after it is acted on, or three
  // edges after for a served window read
  logic window_read;

  assign window_read = !access_we && ((in_access && !in_hold) || frame_access);

  // Track the window read's wait states in flops that rst_n clears, because
  // $past would still see a read that a one-edge reset abandoned
  logic [1:0] read_waits;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_waits <= '0;
    end else begin
      read_waits <= {read_waits[0], window_read};
    end
  end

  a_one_outstanding :
  assert property (req |-> !pending && !ack && read_waits == '0);

  a_ack_after_pending :
  assert property ((pending || in_access) && !in_hold && !window_read |=> ack);

  a_ack_after_window_read :
  assert property (window_read |=> !ack ##1 !ack ##1 ack);

  a_ack_only_after_pending :
  assert property (ack |-> $past(
      (pending || in_access) && !in_hold && !window_read
  ) || $past(
      window_read, 3
  ));

  // Answer with the refusal decided for the access, from the error flop alone
  logic answered_error;

  always_ff @(posedge clk) begin
    if (pending) answered_error <= error;
  end

  a_err_of_access :
  assert property (err == (ack && answered_error));

  // Try a held SPY_IN access again two edges after its first try
  a_in_hold_retries :
  assert property (in_hold |=> in_retry && !ack ##1 in_access);

  a_in_retry_only_after_hold :
  assert property (in_retry |-> $past(in_hold));

  // Act on a SPY_IN read only with the lane voted just before the acting edge
  a_in_read_lane :
  assert property (in_read |-> in_lane_hit == N_LANES'(1) << lane_select);

  // Write the lane voted just before the acting edge, one edge later
  a_in_write_copy :
  assert property (1'b1 |=> in_write_hit == ($past(
      in_access && access_we && !in_hold
  ) ? N_LANES'(1) << $past(
      lane_select
  ) : '0));

  a_in_write_address :
  assert property (in_write_hit != '0 |-> in_write_row == access_addr[10:3]);

  a_in_write_data_copy :
  assert property (in_write_data_select == in_write_hit);

  a_in_write_mask_copy :
  assert property (in_mask_high == ~(in_write_hit & ~{N_LANES{access_addr[2]}})
      && in_mask_low == ~(in_write_hit & {N_LANES{access_addr[2]}}));

  // Write a SPY_FRAME row one edge after the write acts, as SPY_IN does
  a_frame_write_copy :
  assert property (1'b1 |=> frame_write == $past(frame_access && access_we));

  a_frame_write_data_copy :
  assert property (frame_write_data_select == {((OUT_W + 63) / 64) {frame_write}});

  a_frame_write_address :
  assert property (frame_write |-> frame_write_row == FRAME_ROW_W'(access_addr[11:5]));

  a_frame_write_mask :
  assert property (frame_write_mask == (frame_write ? (OUT_W / 32)'(1) << access_addr[4:2] : '1));

  // Keep every byte's copy of the frame word select equal to the word read,
  // from the edge the read acts at until the next window read
  a_frame_read_word_copy :
  assert property (frame_read |=> frame_read_word == {4{$past(access_addr[4:2])}});

  a_frame_read_word_held :
  assert property (!frame_read |=> $stable(frame_read_word));

  // Keep every macro's lane and playback port copy equal to its master
  a_in_lane_copy :
  assert property (1'b1 |=> in_lane_hit == N_LANES'(1) << $past(lane_select_next));

  // Outside a two-copy upset of SPY_LANE, which they take one edge later, the copies match the vote
  a_in_lane_vote :
  assert property (!lane_select_mismatch |-> in_lane_hit == N_LANES'(1) << lane_select);

  a_in_play_port_copy :
  assert property (in_play_port == {N_LANES{playing || play_start}});

  a_play_read_owns_port :
  assert property (play_read |-> playing || play_start);

  a_capture_not_play_port :
  assert property (capture |-> !(playing || play_start));

  a_capture_write_not_play_port :
  assert property (capture_now |-> in_play_port == '0);

  // Match the compare taken at the sample with the stored word
  a_bunch_sampled :
  assert property (frame_done |-> bunch_sampled_hit == (cond_bunch_en
      && frame_stored_data[FRAME_BUNCH_LSB+:BUNCH_W] == cond_bunch));

  a_orbit_sampled :
  assert property (frame_done |-> orbit_sampled_hit == (!orbit_en
      || frame_stored_data[FRAME_ORBIT_LSB+:ORBIT_W] == cond_orbit));

  a_flag_sampled :
  assert property (frame_done |-> flag_sampled_hit
      == |(frame_stored_data[FRAME_FLAGS_LSB+:FLAG_W] & flag_mask));

  // Register the settings mismatch one edge after the copies disagree
  a_tmr_mismatch_registered :
  assert property ($past(rst_n) |-> tmr_mismatch == $past(settings_mismatch));

  // Capture and freeze states
  a_armed_or_frozen :
  assert property (!(armed && frozen));

  a_freeze_from_armed :
  assert property (freeze |-> armed);

  a_frozen_event_once :
  assert property (frozen_event |-> frozen && !armed && $past(freeze));

  a_record_only_armed :
  assert property (frame_done |-> armed);

  a_frame_only_by_arm :
  assert property ($changed(frame_only) |-> $past(arm || arm_frame || !rst_n));

  a_arm_frame_not_armed :
  assert property (arm_frame |-> !armed && !arm && !freeze_request);

  // Keep the input rows out of capture while they play
  a_play_armed_frame_only :
  assert property (playing |-> !armed || frame_only);

  a_arm_not_playing :
  assert property (arm |-> !playing);

  a_start_armed_frame_only :
  assert property (play_start |-> !playing && (!armed || frame_only));

  a_no_input_capture_frame_only :
  assert property (frame_only |-> !capture);

  a_no_input_write_playing :
  assert property (playing |-> !capture);

  a_play_within_playing :
  assert property (play |-> playing);

  // Start a played event only between the events that rx reads
  a_play_ready_playing :
  assert property (play_ready |-> playing);

  a_play_begins_between_events :
  assert property (disable iff (!rst_n || soft_rst) play_begin |-> !lane_valid || lane_last);

  // Keep every RAM port to one user
  a_in_port_one_user :
  assert property ($onehot0({capture_now, play_read, in_port_read, in_write_hit != '0}));

  a_frame_port_one_user :
  assert property ($onehot0({frame_store, frame_read, frame_write}));

  // Drop only a captured word taken at the freeze edge
  a_capture_dropped_at_freeze :
  assert property (capture_pending && !capture_now |-> $past(freeze));

  // Load the flops after the input RAM for one user at a time, and take the
  // staged word only at an event start
  a_play_load_one_user :
  assert property (!(play_load && $past(in_port_read)));

  a_play_load_stage_at_start :
  assert property (play_load && !play_load_ram |-> play_begin);

  a_play_start_alone :
  assert property (play_begin |-> !play_ram_due);

  a_play_stage_not_capture :
  assert property (!(play_keep_ahead && capture));

  a_play_stage_port :
  assert property (play_keep_ahead |-> in_play_port == '1);

  // Drop the rest of a frame that was on the lanes at an arm
  logic first_since_arm;

  always_ff @(posedge clk) begin
    if (!rst_n || arm || arm_frame) begin
      first_since_arm <= 1'b0;
    end else if (tx_valid && tx_first) begin
      first_since_arm <= 1'b1;
    end
  end

  a_arm_drops_older_frame :
  assert property (frame_store |-> first_since_arm);

  a_capture_armed :
  assert property (capture |-> armed);

  a_window_not_armed :
  assert property ((in_access || frame_access) |-> !armed);

  a_window_not_playing :
  assert property (in_access |-> !playing);

  // Switch playback only at event boundaries
  a_play_covers_event :
  assert property (disable iff (!rst_n || soft_rst) play |-> lane_valid);

  a_play_holds_in_event :
  assert property (disable iff (!rst_n || soft_rst) lane_valid && !lane_last |=> play == $past(
      play
  ));

  a_play_done_ends :
  assert property (play_done |-> !playing);

  // Cover each freeze condition
  c_freeze_bunch :
  cover property (freeze && bunch_hit && !orbit_en);

  c_freeze_bunch_orbit :
  cover property (freeze && bunch_hit && orbit_en);

  c_freeze_flag :
  cover property (freeze && flag_hit);

  c_freeze_software :
  cover property (freeze && freeze_request);

  // Cover each playback mode and each way it ends
  c_play_passes :
  cover property (play_read && play_pass_end && !play_endless);

  c_play_until_stopped :
  cover property (play_read && play_pass_end && play_endless);

  c_play_end_count :
  cover property (disable iff (!rst_n || soft_rst) playing && !play_stopping ##1 !playing);

  c_play_end_stop :
  cover property (disable iff (!rst_n || soft_rst) playing && play_stopping ##1 !playing);

  c_play_end_soft_reset :
  cover property (playing && soft_rst);

  // Cover the frame spy armed alone around playback
  c_arm_frame_while_playing :
  cover property (arm_frame && playing);

  c_start_while_frame_armed :
  cover property (play_start && armed && frame_only);

  c_freeze_during_playback :
  cover property (freeze && playing);

  c_play_end_frame_armed :
  cover property (play_done && armed && frame_only);

endmodule

bind tcj_spy tcj_spy_chk u_spy_chk (
    .clk(clk),
    .rst_n(rst_n),
    .soft_rst(cfg.soft_rst),
    .req(bus.req),
    .pending(pending),
    .ack(bus.ack),
    .err(bus.err),
    .error(error),
    .armed(armed),
    .frozen(frozen),
    .frame_only(frame_only),
    .arm(arm),
    .arm_frame(arm_frame),
    .play_start(play_start),
    .freeze(freeze),
    .frozen_event(bus.frozen_event),
    .playing(playing),
    .play(lane.play),
    .play_ready(lane.play_ready),
    .play_begin(u_play.begin_event),
    .lane_valid(lane.valid),
    .lane_last(lane.last),
    .capture(u_in.capture),
    .play_read(play_read),
    .in_access(in_access),
    .in_hold(in_hold),
    .in_retry(in_retry),
    .access_we(req_we),
    .in_port_read(in_port_read),
    .in_read(in_read),
    .frame_read(frame_read),
    .capture_pending(u_in.capture_pending),
    .capture_now(u_in.capture_now),
    .play_load(play_load),
    .play_load_ram(play_load_ram),
    .play_ram_due(u_play.other_out || u_play.began),
    .play_keep_ahead(play_keep_ahead),
    .frame_store(u_frame.store),
    .frame_access(frame_access),
    .tx_valid(tx_valid),
    .tx_first(tx_first),
    .frame_done(frame_done),
    .play_done(bus.play_done_event),
    .freeze_request(freeze_request),
    .bunch_hit(frame_done && bunch_hit && orbit_hit),
    .orbit_en(cond.orbit_en),
    .flag_hit(frame_done && flag_hit),
    .play_endless(u_play.endless),
    .play_stopping(u_play.stop_req || u_play.stopping),
    .play_pass_end(u_play.pass_end),
    .access_addr(req_addr),
    .lane_select(lane_select),
    .lane_select_next(lane_select_next),
    .lane_select_mismatch(mismatch[0]),
    .in_write_hit(u_in.write_hit),
    .in_write_row(u_in.write_address),
    .in_write_data_select(u_in.write_data_select),
    .in_mask_high(u_in.mask_high),
    .in_mask_low(u_in.mask_low),
    .in_lane_hit(u_in.lane_hit),
    .in_play_port(u_in.play_port),
    .frame_write(u_frame.write),
    .frame_write_row(u_frame.write_row),
    .frame_write_mask(u_frame.write_mask_word),
    .frame_write_data_select(u_frame.write_data_select),
    .frame_stored_data(u_frame.sample_data),
    .frame_read_word(u_frame.read_word),
    .cond_bunch(cond.bunch),
    .cond_bunch_en(cond.bunch_en),
    .cond_orbit(cond_orbit),
    .flag_mask(flag_mask),
    .bunch_sampled_hit(bunch_hit),
    .orbit_sampled_hit(orbit_hit),
    .flag_sampled_hit(flag_hit),
    .settings_mismatch(|mismatch),
    .tmr_mismatch(bus.tmr_mismatch)
);
