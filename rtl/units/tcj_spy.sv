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
  logic [3:0] req_strb;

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
      req_strb <= bus.strb;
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
  logic aligned;
  logic reg_page;
  logic in_page;
  logic frame_page;
  logic [3:0] record_slot_full;
  logic record_hit;
  logic in_hit;
  logic [6:0] frame_row_full;
  logic frame_hit;

  assign page = req_addr[AddrW-1:PAGE_LSB];
  assign word = req_addr[PAGE_LSB-1:2];
  assign aligned = req_addr[1:0] == 2'b00;
  assign reg_page = page == PAGE_SPY_REGS;
  assign in_page = page == PAGE_SPY_IN;
  assign frame_page = page == PAGE_SPY_FRAME;
  assign record_slot_full = req_addr[7:4];
  assign record_hit = (req_addr[11:8] == RECORD_BLOCK) && (int'(record_slot_full) < SPY_EVENTS);
  assign in_hit = !req_addr[11];
  assign frame_row_full = req_addr[11:5];
  assign frame_hit = (int'(frame_row_full) < FRAME_ROWS) && (int'(frame_row_full[2:0]) < FRAME_WORDS);

  // Expand the byte strobes
  logic [31:0] byte_mask;
  logic [31:0] set_bits;

  assign byte_mask = strobe_mask(req_strb);
  assign set_bits  = req_wdata & byte_mask;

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

  // Look up the register, its read value and its refusal rules
  logic [31:0] reg_rdata;
  logic [31:0] merged;
  logic writable;
  logic error;
  logic [PLAY_EVENTS_W-1:0] merged_events;
  logic ctrl_clash;

  assign merged_events = merged[PLAY_CFG_EVENTS+:PLAY_EVENTS_W];

  // Refuse a SPY_CTRL write that sets two of ARM, FREEZE and ARM_FRAME
  assign ctrl_clash = (set_bits[SPY_CTRL_ARM] && set_bits[SPY_CTRL_FREEZE])
      || (set_bits[SPY_CTRL_ARM_FRAME] && (set_bits[SPY_CTRL_ARM] || set_bits[SPY_CTRL_FREEZE]));

  always_comb begin
    reg_rdata = '0;
    merged = '0;
    writable = 1'b0;
    error = 1'b0;
    if (!aligned) begin
      error = 1'b1;
    end else if (reg_page && record_hit) begin
      reg_rdata = record_data;
      error = armed;
    end else if (reg_page) begin
      case (word)
        10'(WORD_SPY_CTRL): begin
          writable = 1'b1;
          error = req_we && (ctrl_clash || (set_bits[SPY_CTRL_ARM] && (armed || playing))
              || (set_bits[SPY_CTRL_ARM_FRAME] && armed) || (set_bits[SPY_CTRL_FREEZE] && !armed));
        end
        10'(WORD_SPY_STATUS): reg_rdata = status_value;
        10'(WORD_SPY_LANE): begin
          reg_rdata[LANE_BITS-1:0] = lane_select;
          merged = merge_bytes(reg_rdata, byte_mask, req_wdata);
          writable = 1'b1;
          error = req_we && (merged >= 32'(N_LANES));
        end
        10'(WORD_SPY_COND): begin
          reg_rdata[BUNCH_W-1:0] = cond.bunch;
          reg_rdata[COND_BUNCH_EN] = cond.bunch_en;
          reg_rdata[COND_ORBIT_EN] = cond.orbit_en;
          merged = merge_bytes(reg_rdata, byte_mask, req_wdata);
          writable = 1'b1;
        end
        10'(WORD_SPY_COND_ORBIT): begin
          reg_rdata = cond_orbit;
          merged = merge_bytes(reg_rdata, byte_mask, req_wdata);
          writable = 1'b1;
        end
        10'(WORD_SPY_FLAG_MASK): begin
          reg_rdata[FLAG_W-1:0] = flag_mask;
          merged = merge_bytes(reg_rdata, byte_mask, req_wdata);
          writable = 1'b1;
        end
        10'(WORD_PLAY_CTRL): begin
          writable = 1'b1;
          error = req_we && ((set_bits[PLAY_CTRL_START] && set_bits[PLAY_CTRL_STOP])
              || (set_bits[PLAY_CTRL_START] && ((armed && !frame_only) || playing)));
        end
        10'(WORD_PLAY_CFG): begin
          reg_rdata[SPY_ROW_W-1:0] = play_cfg.first_row;
          reg_rdata[PLAY_CFG_EVENTS+:PLAY_EVENTS_W] = play_cfg.events;
          reg_rdata[PLAY_CFG_PASSES+:PLAY_PASSES_W] = play_cfg.passes;
          merged = merge_bytes(reg_rdata, byte_mask, req_wdata);
          writable = 1'b1;
          error = req_we && (playing || (merged_events == '0)
              || (int'(merged_events) > SPY_EVENTS));
        end
        default: error = 1'b1;
      endcase
    end else if (in_page) begin
      writable = 1'b1;
      error = !in_hit || armed || playing || (req_we && req_strb != 4'hF);
    end else if (frame_page) begin
      writable = 1'b1;
      error = !frame_hit || armed || (req_we && req_strb != 4'hF);
    end else begin
      error = 1'b1;
    end
    if (req_we && !writable) error = 1'b1;
  end

  // Act on the access
  logic served;
  logic reg_write;
  logic arm;
  logic arm_frame;
  logic arming;
  logic freeze_request;
  logic play_start;
  logic play_stop;
  logic in_access;
  logic frame_access;

  assign served = pending && !error;
  assign reg_write = served && req_we && reg_page && !record_hit;
  assign arm = reg_write && (word == 10'(WORD_SPY_CTRL)) && set_bits[SPY_CTRL_ARM];
  assign arm_frame = reg_write && (word == 10'(WORD_SPY_CTRL)) && set_bits[SPY_CTRL_ARM_FRAME];
  assign arming = arm || arm_frame;
  assign freeze_request = reg_write && (word == 10'(WORD_SPY_CTRL)) && set_bits[SPY_CTRL_FREEZE];
  assign play_start = reg_write && (word == 10'(WORD_PLAY_CTRL)) && set_bits[PLAY_CTRL_START];
  assign play_stop = reg_write && (word == 10'(WORD_PLAY_CTRL)) && set_bits[PLAY_CTRL_STOP];
  assign in_access = served && in_page;
  assign frame_access = served && frame_page;

  // Keep the settings in three copies
  logic [N_SETTINGS-1:0] mismatch;

  tcj_tmr #(
      .WIDTH(LANE_BITS)
  ) u_lane_select (
      .clk(clk),
      .rst_n(rst_n),
      .load(reg_write && (word == 10'(WORD_SPY_LANE))),
      .load_value(merged[LANE_BITS-1:0]),
      .value(lane_select),
      .mismatch(mismatch[0])
  );

  tcj_tmr #(
      .WIDTH($bits(cond_t))
  ) u_cond (
      .clk(clk),
      .rst_n(rst_n),
      .load(reg_write && (word == 10'(WORD_SPY_COND))),
      .load_value({merged[COND_ORBIT_EN], merged[COND_BUNCH_EN], merged[BUNCH_W-1:0]}),
      .value(cond),
      .mismatch(mismatch[1])
  );

  tcj_tmr #(
      .WIDTH(ORBIT_W)
  ) u_cond_orbit (
      .clk(clk),
      .rst_n(rst_n),
      .load(reg_write && (word == 10'(WORD_SPY_COND_ORBIT))),
      .load_value(merged),
      .value(cond_orbit),
      .mismatch(mismatch[2])
  );

  tcj_tmr #(
      .WIDTH(FLAG_W)
  ) u_flag_mask (
      .clk(clk),
      .rst_n(rst_n),
      .load(reg_write && (word == 10'(WORD_SPY_FLAG_MASK))),
      .load_value(merged[FLAG_W-1:0]),
      .value(flag_mask),
      .mismatch(mismatch[3])
  );

  tcj_tmr #(
      .WIDTH($bits(play_cfg_t)),
      .RESET_VALUE(PLAY_CFG_RESET)
  ) u_play_cfg (
      .clk(clk),
      .rst_n(rst_n),
      .load(reg_write && (word == 10'(WORD_PLAY_CFG))),
      .load_value({merged[PLAY_CFG_PASSES+:PLAY_PASSES_W], merged_events, merged[SPY_ROW_W-1:0]}),
      .value(play_cfg),
      .mismatch(mismatch[4])
  );

  // Slots and records
  logic capturing;
  logic [SPY_SLOT_W-1:0] capture_slot;
  logic frame_take;
  logic [SPY_SLOT_W-1:0] frame_slot;
  logic frame_done;
  logic [SPY_SLOT_W-1:0] done_slot;
  logic [BUNCH_W-1:0] done_bunch;
  logic [ORBIT_W-1:0] done_orbit;
  flags_t done_flags;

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

  // Freeze on a matching frame or on request
  logic bunch_match;
  logic orbit_match;
  logic match;
  logic freeze;

  assign bunch_match = cond.bunch_en && (done_bunch == cond.bunch);
  assign orbit_match = !cond.orbit_en || (done_orbit == cond_orbit);
  assign match = frame_done && ((bunch_match && orbit_match) || |(done_flags & flag_mask));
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

  // Playback
  logic play_read;
  logic play_hold;
  logic play_take;
  logic playing_next;
  logic [SPY_ROW_W-1:0] play_row;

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
      .read_hold(play_hold),
      .take(play_take),
      .read_row(play_row),
      .done(bus.play_done_event)
  );

  // Predict a served window read one edge before it acts
  // The RAM is read in the request cycle, so that a flop takes the macro
  // output before the answer. The refusal rules see the state after this
  // edge, which is the state the access acts on.
  logic [3:0] early_page;
  logic early_aligned;
  logic [6:0] early_frame_row;
  logic armed_next;
  logic early_in;
  logic early_frame;

  assign early_page = bus.addr[AddrW-1:PAGE_LSB];
  assign early_aligned = bus.addr[1:0] == 2'b00;
  assign early_frame_row = bus.addr[11:5];
  assign armed_next = arming || (armed && !freeze);
  assign early_in = bus.req && !bus.we && early_aligned && (early_page == PAGE_SPY_IN)
      && !bus.addr[11] && !armed_next && !playing_next;
  assign early_frame = bus.req && !bus.we && early_aligned && (early_page == PAGE_SPY_FRAME)
      && (int'(early_frame_row) < FRAME_ROWS) && (int'(early_frame_row[2:0]) < FRAME_WORDS)
      && !armed_next;

  // Predict a served window write the same way, so that the buffers take its
  // address, enable and mask from flops at the acting edge
  logic early_in_write;
  logic early_frame_write;

  assign early_in_write = bus.req && bus.we && early_aligned && (early_page == PAGE_SPY_IN)
      && !bus.addr[11] && (bus.strb == 4'hF) && !armed_next && !playing_next;
  assign early_frame_write = bus.req && bus.we && early_aligned
      && (early_page == PAGE_SPY_FRAME) && (int'(early_frame_row) < FRAME_ROWS)
      && (int'(early_frame_row[2:0]) < FRAME_WORDS) && (bus.strb == 4'hF) && !armed_next;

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
      .play_read(play_read),
      .play_hold(play_hold),
      .play_take(play_take),
      .play_row(play_row),
      .play_word(lane.play_word),
      .early_read(early_in),
      .early_lane(lane_select),
      .early_row(bus.addr[10:3]),
      .early_half(bus.addr[2]),
      .early_rdata(in_rdata),
      .early_write(early_in_write),
      .early_write_row(bus.addr[10:3]),
      .early_write_half(bus.addr[2]),
      .write_data(req_wdata)
  );

  tcj_spy_frame u_frame (
      .clk(clk),
      .rst_n(rst_n),
      .soft_rst(cfg.soft_rst),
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
      .done_flags(done_flags),
      .early_read(early_frame),
      .early_row(FRAME_ROW_W'(early_frame_row)),
      .early_word(bus.addr[4:2]),
      .early_rdata(frame_rdata),
      .early_write(early_frame_write),
      .early_write_row(FRAME_ROW_W'(early_frame_row)),
      .early_write_word(bus.addr[4:2]),
      .write_data(req_wdata)
  );

  // Answer one edge after acting, from flops only
  logic ack;
  logic ack_error;
  logic [31:0] ack_rdata;
  logic from_in;
  logic from_frame;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ack <= 1'b0;
    end else begin
      ack <= pending;
    end
  end

  always_ff @(posedge clk) begin
    if (pending) begin
      ack_error <= error;
      ack_rdata <= (req_we || error) ? '0 : reg_rdata;
      from_in <= in_access && !req_we;
      from_frame <= frame_access && !req_we;
    end
  end

  assign bus.ack = ack;
  assign bus.err = ack && ack_error;
  assign bus.rdata = !ack ? '0 : from_in ? in_rdata : from_frame ? frame_rdata : ack_rdata;
  assign bus.tmr_mismatch = |mismatch;

endmodule
