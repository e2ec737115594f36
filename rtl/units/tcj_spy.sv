// Spy buffers and playback

module tcj_spy
  import tcj_pkg::*;
  import tcj_spy_pkg::*;
(
    input logic clk,
    input logic rst_n,
    tcj_cfg_if.unit cfg,
    tcj_timing_if.sink timing,
    tcj_spy_lane_if.spy lane,
    input logic [OUT_W-1:0] tx_data,
    input logic tx_valid,
    input logic tx_first,
    input logic tx_last,
    tcj_spy_bus_if.slave bus
);

  localparam int AddrW = 16;
  localparam int N_SETTINGS = 5;

  // Register the request
  logic pending;
  logic req_we;
  logic [AddrW-1:0] req_addr;
  logic [31:0] req_wdata;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= 1'b0;
    end else begin
      pending <= bus.req;
    end
  end

  always_ff @(posedge clk) begin
    if (bus.req) begin
      req_we <= bus.we;
      req_addr <= bus.addr;
      req_wdata <= bus.wdata;
    end
  end

  // Spy state and settings
  logic armed;
  logic frozen;
  logic frame_only;
  logic playing;
  logic held;
  logic [SPY_SLOT_W-1:0] held_slot;
  logic [LANE_BITS-1:0] lane_select;
  cond_t cond;
  logic [ORBIT_W-1:0] cond_orbit;
  flags_t flag_mask;
  play_cfg_t play_cfg;
  logic [31:0] record_data;

  // Decode the address
  logic [3:0] page;
  logic [9:0] word;
  logic reg_page;
  logic [3:0] record_slot_full;
  logic record_hit;

  assign page = req_addr[AddrW-1:PAGE_LSB];
  assign word = req_addr[PAGE_LSB-1:2];
  assign reg_page = page == PAGE_SPY_REGS;
  assign record_slot_full = req_addr[7:4];
  assign record_hit = (req_addr[11:8] == RECORD_BLOCK) && (int'(record_slot_full) < SPY_EVENTS);

  // Status word
  logic [31:0] status_value;

  always_comb begin
    status_value = '0;
    status_value[SPY_STATUS_ARMED] = armed;
    status_value[SPY_STATUS_FROZEN] = frozen;
    status_value[SPY_STATUS_HELD] = held;
    status_value[SPY_STATUS_PLAYING] = playing;
    status_value[SPY_STATUS_FRAME_ONLY] = frame_only;
    if (held) begin
      status_value[SPY_STATUS_FIRST_ROW+:SPY_ROW_W] = {held_slot, {ETA_BITS{1'b0}}};
      status_value[SPY_STATUS_SLOT+:SPY_SLOT_W] = held_slot;
    end
  end

  // Read the register
  logic [31:0] reg_rdata;

  always_comb begin
    reg_rdata = '0;
    if (reg_page && record_hit) begin
      reg_rdata = record_data;
    end else if (reg_page) begin
      case (word)
        10'(WORD_SPY_STATUS): reg_rdata = status_value;
        10'(WORD_SPY_LANE): reg_rdata[LANE_BITS-1:0] = lane_select;
        10'(WORD_SPY_COND): begin
          reg_rdata[BUNCH_W-1:0]   = cond.bunch;
          reg_rdata[COND_BUNCH_EN] = cond.bunch_en;
          reg_rdata[COND_ORBIT_EN] = cond.orbit_en;
        end
        10'(WORD_SPY_COND_ORBIT): reg_rdata = cond_orbit;
        10'(WORD_SPY_FLAG_MASK): reg_rdata[FLAG_W-1:0] = flag_mask;
        10'(WORD_PLAY_CFG): begin
          reg_rdata[SPY_ROW_W-1:0] = play_cfg.first_row;
          reg_rdata[PLAY_CFG_EVENTS+:PLAY_EVENTS_W] = play_cfg.events;
          reg_rdata[PLAY_CFG_PASSES+:PLAY_PASSES_W] = play_cfg.passes;
        end
        default: ;
      endcase
    end
  end

  // Decide the access one edge before it acts
  // The request cycle tests the refusal rules on the state after its edge and
  // registers every action and load, so that the access acts at the next edge
  // from flops alone, the RAM reads and writes included. A request never
  // meets a pending access, so the settings it merges with are the ones after
  // the edge.
  logic [3:0] early_page;
  logic [9:0] early_word;
  logic early_aligned;
  logic early_reg_page;
  logic early_in_page;
  logic early_frame_page;
  logic [3:0] early_record_slot;
  logic early_record_hit;
  logic [6:0] early_frame_row;
  logic early_frame_hit;
  logic armed_next;
  logic frame_only_next;
  logic playing_next;

  assign early_page = bus.addr[AddrW-1:PAGE_LSB];
  assign early_word = bus.addr[PAGE_LSB-1:2];
  assign early_aligned = bus.addr[1:0] == 2'b00;
  assign early_reg_page = early_page == PAGE_SPY_REGS;
  assign early_in_page = early_page == PAGE_SPY_IN;
  assign early_frame_page = early_page == PAGE_SPY_FRAME;
  assign early_record_slot = bus.addr[7:4];
  assign early_record_hit = (bus.addr[11:8] == RECORD_BLOCK)
      && (int'(early_record_slot) < SPY_EVENTS);
  assign early_frame_row = bus.addr[11:5];
  assign early_frame_hit = (int'(early_frame_row) < FRAME_ROWS)
      && (int'(early_frame_row[2:0]) < FRAME_WORDS);

  // Expand the byte strobes
  logic [31:0] byte_mask;
  logic [31:0] set_bits;

  assign byte_mask = strobe_mask(bus.strb);
  assign set_bits  = bus.wdata & byte_mask;

  // Look up the register, its merged value and its refusal rules
  logic [31:0] early_value;
  logic [31:0] early_merged;
  logic writable;
  logic early_error;
  logic [PLAY_EVENTS_W-1:0] merged_events;
  logic ctrl_clash;

  assign merged_events = early_merged[PLAY_CFG_EVENTS+:PLAY_EVENTS_W];

  // Refuse a SPY_CTRL write that sets two of ARM, FREEZE and ARM_FRAME
  assign ctrl_clash = (set_bits[SPY_CTRL_ARM] && set_bits[SPY_CTRL_FREEZE])
      || (set_bits[SPY_CTRL_ARM_FRAME] && (set_bits[SPY_CTRL_ARM] || set_bits[SPY_CTRL_FREEZE]));

  always_comb begin
    early_value = '0;
    writable = 1'b0;
    early_error = 1'b0;
    if (!early_aligned) begin
      early_error = 1'b1;
    end else if (early_reg_page && early_record_hit) begin
      early_error = armed_next;
    end else if (early_reg_page) begin
      case (early_word)
        10'(WORD_SPY_CTRL): begin
          writable = 1'b1;
          early_error = bus.we && (ctrl_clash
              || (set_bits[SPY_CTRL_ARM] && (armed_next || playing_next))
              || (set_bits[SPY_CTRL_ARM_FRAME] && armed_next)
              || (set_bits[SPY_CTRL_FREEZE] && !armed_next));
        end
        10'(WORD_SPY_STATUS): ;
        10'(WORD_SPY_LANE): begin
          early_value[LANE_BITS-1:0] = lane_select;
          writable = 1'b1;
          early_error = bus.we && (early_merged >= 32'(N_LANES));
        end
        10'(WORD_SPY_COND): begin
          early_value[BUNCH_W-1:0] = cond.bunch;
          early_value[COND_BUNCH_EN] = cond.bunch_en;
          early_value[COND_ORBIT_EN] = cond.orbit_en;
          writable = 1'b1;
        end
        10'(WORD_SPY_COND_ORBIT): begin
          early_value = cond_orbit;
          writable = 1'b1;
        end
        10'(WORD_SPY_FLAG_MASK): begin
          early_value[FLAG_W-1:0] = flag_mask;
          writable = 1'b1;
        end
        10'(WORD_PLAY_CTRL): begin
          writable = 1'b1;
          early_error = bus.we && ((set_bits[PLAY_CTRL_START] && set_bits[PLAY_CTRL_STOP])
              || (set_bits[PLAY_CTRL_START] && ((armed_next && !frame_only_next)
              || playing_next)));
        end
        10'(WORD_PLAY_CFG): begin
          early_value[SPY_ROW_W-1:0] = play_cfg.first_row;
          early_value[PLAY_CFG_EVENTS+:PLAY_EVENTS_W] = play_cfg.events;
          early_value[PLAY_CFG_PASSES+:PLAY_PASSES_W] = play_cfg.passes;
          writable = 1'b1;
          early_error = bus.we && (playing_next || (merged_events == '0)
              || (int'(merged_events) > SPY_EVENTS));
        end
        default: early_error = 1'b1;
      endcase
    end else if (early_in_page) begin
      writable = 1'b1;
      early_error = bus.addr[11] || armed_next || playing_next || (bus.we && bus.strb != 4'hF);
    end else if (early_frame_page) begin
      writable = 1'b1;
      early_error = !early_frame_hit || armed_next || (bus.we && bus.strb != 4'hF);
    end else begin
      early_error = 1'b1;
    end
    if (bus.we && !writable) early_error = 1'b1;
  end

  assign early_merged = merge_bytes(early_value, byte_mask, bus.wdata);

  // Register the actions and loads of a served access
  logic early_served;
  logic early_reg_write;
  logic early_ctrl;
  logic early_play_ctrl;
  logic error;
  logic [31:0] merged;
  logic arm;
  logic arm_frame;
  logic arming;
  logic freeze_request;
  logic play_start;
  logic play_stop;
  logic in_access;
  logic in_hold;
  logic in_retry;
  logic frame_access;
  logic load_lane;
  logic load_cond;
  logic load_cond_orbit;
  logic load_flag_mask;
  logic load_play_cfg;

  assign early_served = bus.req && !early_error;
  assign early_reg_write = early_served && bus.we && early_reg_page && !early_record_hit;
  assign early_ctrl = early_reg_write && (early_word == 10'(WORD_SPY_CTRL));
  assign early_play_ctrl = early_reg_write && (early_word == 10'(WORD_PLAY_CTRL));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arm <= 1'b0;
      arm_frame <= 1'b0;
      freeze_request <= 1'b0;
      play_start <= 1'b0;
      play_stop <= 1'b0;
      in_access <= 1'b0;
      frame_access <= 1'b0;
      load_lane <= 1'b0;
      load_cond <= 1'b0;
      load_cond_orbit <= 1'b0;
      load_flag_mask <= 1'b0;
      load_play_cfg <= 1'b0;
    end else begin
      arm <= early_ctrl && set_bits[SPY_CTRL_ARM];
      arm_frame <= early_ctrl && set_bits[SPY_CTRL_ARM_FRAME];
      freeze_request <= early_ctrl && set_bits[SPY_CTRL_FREEZE];
      play_start <= early_play_ctrl && set_bits[PLAY_CTRL_START];
      play_stop <= early_play_ctrl && set_bits[PLAY_CTRL_STOP];
      in_access <= (early_served && early_in_page) || in_retry;
      frame_access <= early_served && early_frame_page;
      load_lane <= early_reg_write && (early_word == 10'(WORD_SPY_LANE));
      load_cond <= early_reg_write && (early_word == 10'(WORD_SPY_COND));
      load_cond_orbit <= early_reg_write && (early_word == 10'(WORD_SPY_COND_ORBIT));
      load_flag_mask <= early_reg_write && (early_word == 10'(WORD_SPY_FLAG_MASK));
      load_play_cfg <= early_reg_write && (early_word == 10'(WORD_PLAY_CFG));
    end
  end

  always_ff @(posedge clk) begin
    if (bus.req) begin
      error  <= early_error;
      merged <= early_merged;
    end
  end

  assign arming = arm || arm_frame;

  // Form each setting's next value for the lane copies and the freeze compares
  logic [LANE_BITS-1:0] lane_load_value;
  cond_t cond_load_value;
  flags_t flag_mask_load_value;
  play_cfg_t play_cfg_load_value;
  logic [LANE_BITS-1:0] lane_select_next;
  cond_t cond_next;
  logic [ORBIT_W-1:0] cond_orbit_next;
  flags_t flag_mask_next;

  assign lane_load_value = merged[LANE_BITS-1:0];
  assign cond_load_value = {merged[COND_ORBIT_EN], merged[COND_BUNCH_EN], merged[BUNCH_W-1:0]};
  assign flag_mask_load_value = merged[FLAG_W-1:0];
  assign play_cfg_load_value = {
    merged[PLAY_CFG_PASSES+:PLAY_PASSES_W],
    merged[PLAY_CFG_EVENTS+:PLAY_EVENTS_W],
    merged[SPY_ROW_W-1:0]
  };
  assign lane_select_next = !rst_n ? '0 : load_lane ? lane_load_value : lane_select;
  assign cond_next = load_cond ? cond_load_value : cond;
  assign cond_orbit_next = load_cond_orbit ? merged : cond_orbit;
  assign flag_mask_next = load_flag_mask ? flag_mask_load_value : flag_mask;

  // Keep the settings in three copies
  logic [N_SETTINGS-1:0] mismatch;

  tcj_tmr #(
      .WIDTH(LANE_BITS)
  ) u_lane_select (
      .clk(clk),
      .rst_n(rst_n),
      .load(load_lane),
      .load_value(lane_load_value),
      .value(lane_select),
      .mismatch(mismatch[0])
  );

  tcj_tmr #(
      .WIDTH($bits(cond_t))
  ) u_cond (
      .clk(clk),
      .rst_n(rst_n),
      .load(load_cond),
      .load_value(cond_load_value),
      .value(cond),
      .mismatch(mismatch[1])
  );

  tcj_tmr #(
      .WIDTH(ORBIT_W)
  ) u_cond_orbit (
      .clk(clk),
      .rst_n(rst_n),
      .load(load_cond_orbit),
      .load_value(merged),
      .value(cond_orbit),
      .mismatch(mismatch[2])
  );

  tcj_tmr #(
      .WIDTH(FLAG_W)
  ) u_flag_mask (
      .clk(clk),
      .rst_n(rst_n),
      .load(load_flag_mask),
      .load_value(flag_mask_load_value),
      .value(flag_mask),
      .mismatch(mismatch[3])
  );

  tcj_tmr #(
      .WIDTH($bits(play_cfg_t)),
      .RESET_VALUE(PLAY_CFG_RESET)
  ) u_play_cfg (
      .clk(clk),
      .rst_n(rst_n),
      .load(load_play_cfg),
      .load_value(play_cfg_load_value),
      .value(play_cfg),
      .mismatch(mismatch[4])
  );

  // Hold a SPY_IN access while the lane copies lag the vote
  // A two-copy upset changes the voted SPY_LANE with no write, and the
  // per-macro copies take it one edge later. An access that acts within two
  // edges of such a change is tried again two edges later, so it acts on the
  // new lane.
  logic [LANE_BITS-1:0] lane_follow;
  logic lane_moved;
  logic lane_moved_seen;

  always_ff @(posedge clk) begin
    lane_follow <= lane_select_next;
  end

  assign lane_moved = lane_select != lane_follow;
  assign in_hold = in_access && (lane_moved_seen || lane_moved);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_moved_seen <= 1'b0;
      in_retry <= 1'b0;
    end else begin
      lane_moved_seen <= lane_moved;
      in_retry <= in_hold;
    end
  end

  // Slots and records
  logic capturing;
  logic [SPY_SLOT_W-1:0] capture_slot;
  logic frame_take;
  logic [SPY_SLOT_W-1:0] frame_slot;
  logic frame_done;
  logic [SPY_SLOT_W-1:0] done_slot;
  logic [BUNCH_W-1:0] done_bunch;
  logic [ORBIT_W-1:0] done_orbit;

  tcj_spy_record u_record (
      .clk(clk),
      .rst_n(rst_n),
      .soft_rst(cfg.soft_rst),
      .armed(armed),
      .arm(arming),
      .ev_start(timing.ev_start),
      .ev_tag(timing.ev_tag),
      .ev_bank(timing.ev_bank),
      .lane_valid(lane.valid),
      .lane_last(lane.last),
      .lane_play(lane.play),
      .lane_masked(lane.masked),
      .lane_crc_error(lane.crc_error),
      .capturing(capturing),
      .capture_slot(capture_slot),
      .frame_start(timing.frame_start),
      .frame_tag(timing.frame_tag),
      .frame_take(frame_take),
      .frame_slot(frame_slot),
      .frame_done(frame_done),
      .done_slot(done_slot),
      .done_bunch(done_bunch),
      .done_orbit(done_orbit),
      .held(held),
      .held_slot(held_slot),
      .read_slot(SPY_SLOT_W'(record_slot_full)),
      .read_word(req_addr[3:2]),
      .read_data(record_data)
  );

  // Compare each frame word as it is sampled
  // The compare uses the condition of the next cycle, in which the stored
  // word is tested, so that the freeze decision reads flops only.
  logic bunch_hit;
  logic orbit_hit;
  logic flag_hit;

  always_ff @(posedge clk) begin
    if (tx_valid) begin
      bunch_hit <= cond_next.bunch_en && (tx_data[FRAME_BUNCH_LSB+:BUNCH_W] == cond_next.bunch);
      orbit_hit <= !cond_next.orbit_en || (tx_data[FRAME_ORBIT_LSB+:ORBIT_W] == cond_orbit_next);
      flag_hit  <= |(tx_data[FRAME_FLAGS_LSB+:FLAG_W] & flag_mask_next);
    end
  end

  // Freeze on a matching frame or on request
  logic match;
  logic freeze;

  assign match  = frame_done && ((bunch_hit && orbit_hit) || flag_hit);
  assign freeze = armed && (freeze_request || match);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed <= 1'b0;
      frozen <= 1'b0;
      frame_only <= 1'b0;
      bus.frozen_event <= 1'b0;
    end else begin
      if (arming) begin
        armed <= 1'b1;
        frozen <= 1'b0;
        frame_only <= arm_frame;
      end else if (freeze) begin
        armed  <= 1'b0;
        frozen <= 1'b1;
      end
      bus.frozen_event <= freeze;
    end
  end

  assign armed_next = arming || (armed && !freeze);
  assign frame_only_next = arming ? arm_frame : frame_only;

  // Playback
  logic play_read;
  logic [SPY_ROW_W-1:0] play_row;
  logic play_load;
  logic play_load_ram;
  logic play_keep_ahead;

  tcj_spy_play u_play (
      .clk(clk),
      .rst_n(rst_n),
      .soft_rst(cfg.soft_rst),
      .start(play_start),
      .stop(play_stop),
      .cfg(play_cfg),
      .ev_start(timing.ev_start),
      .last_word(lane.valid && lane.last),
      .playing(playing),
      .playing_next(playing_next),
      .play(lane.play),
      .play_ready(lane.play_ready),
      .read(play_read),
      .read_row(play_row),
      .load(play_load),
      .load_ram(play_load_ram),
      .keep_ahead(play_keep_ahead),
      .done(bus.play_done_event)
  );

  // Read a served window at its acting edge, from the registered request
  // A held SPY_IN read reads the RAM all the same, and its answer waits for
  // the retry, so that the hold compare reaches no macro pin.
  logic in_port_read;
  logic in_read;
  logic frame_read;

  assign in_port_read = in_access && !req_we;
  assign in_read = in_port_read && !in_hold;
  assign frame_read = frame_access && !req_we;

  // Buffers
  logic in_capture;
  logic [31:0] in_rdata;
  logic [31:0] frame_rdata;

  // Write input rows only after ARM, so the rows can play under a frame-only capture
  assign in_capture = armed && !frame_only && capturing && lane.valid;

  tcj_spy_in u_in (
      .clk(clk),
      .rst_n(rst_n),
      .capture(in_capture),
      .capture_row({capture_slot, lane.index}),
      .capture_word(lane.word),
      .armed(armed),
      .play_read(play_read),
      .play_row(play_row),
      .play_load(play_load),
      .play_load_ram(play_load_ram),
      .play_keep_ahead(play_keep_ahead),
      .play_word(lane.play_word),
      .play_port_next(playing_next || (early_play_ctrl && set_bits[PLAY_CTRL_START])),
      .window_read(in_port_read),
      .window_lane(lane_select),
      .lane_next(lane_select_next),
      .window_row(req_addr[10:3]),
      .window_half(req_addr[2]),
      .window_rdata(in_rdata),
      .write(in_access && req_we && !in_hold),
      .write_row(req_addr[10:3]),
      .write_half(req_addr[2]),
      .write_data(req_wdata)
  );

  tcj_spy_frame u_frame (
      .clk(clk),
      .rst_n(rst_n),
      .armed(armed),
      .arm(arming),
      .tx_data(tx_data),
      .tx_valid(tx_valid),
      .tx_first(tx_first),
      .tx_last(tx_last),
      .take(frame_take),
      .slot(frame_slot),
      .done(frame_done),
      .done_slot(done_slot),
      .done_bunch(done_bunch),
      .done_orbit(done_orbit),
      .window_read(frame_read),
      .window_write(frame_access && req_we),
      .window_row(FRAME_ROW_W'(req_addr[11:5])),
      .window_word(req_addr[4:2]),
      .write_data(req_wdata),
      .window_rdata(frame_rdata)
  );

  // Answer from flops only
  // A served window read is answered two edges later than other accesses.
  // The RAM is read at the acting edge, a flop takes its output at the next,
  // and the lane, half and word selects on those flops end in the answer
  // flop one edge after that.
  logic ack;
  logic ack_error;
  logic window_read;
  logic window_wait;
  logic window_answer;
  logic window_from_frame;
  logic [31:0] answer;

  assign window_read = in_read || frame_read;

  // Only a refused access answers with an error, and it is answered at the
  // edge after its request cycle, so the error flop takes its own answer
  // there. A served access, held or a window read, has no error.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ack <= 1'b0;
      ack_error <= 1'b0;
      window_wait <= 1'b0;
      window_answer <= 1'b0;
    end else begin
      ack <= ((pending || in_access) && !in_hold && !window_read) || window_answer;
      ack_error <= pending && error;
      window_wait <= window_read;
      window_answer <= window_wait;
    end
  end

  always_ff @(posedge clk) begin
    if (window_read) window_from_frame <= frame_access;
  end

  // Load the answer at the acknowledge edge, and zero otherwise
  always_ff @(posedge clk) begin
    if (window_answer) begin
      answer <= window_from_frame ? frame_rdata : in_rdata;
    end else if (pending && !in_hold && !window_read) begin
      answer <= (req_we || error) ? '0 : reg_rdata;
    end else begin
      answer <= '0;
    end
  end

  assign bus.ack   = ack;
  assign bus.err   = ack_error;
  assign bus.rdata = answer;

  // Register the copy compares, which the csr counts in place of its own sample
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bus.tmr_mismatch <= 1'b0;
    end else begin
      bus.tmr_mismatch <= |mismatch;
    end
  end

endmodule
