// Vectoring CORDIC for missing ET and HT

module tcj_cordic
  import tcj_pkg::*;
#(
    parameter int IN_W = 44,
    parameter int MET_SHIFT = 19,
    parameter int MHT_SHIFT = 15
) (
    input logic clk,
    input logic clear,

    input logic met_valid,
    input logic [TAG_W-1:0] met_tag,
    input logic [IN_W-1:0] met_ax,
    input logic [IN_W-1:0] met_ay,
    input logic met_xneg,
    input logic met_yneg,

    input logic mht_valid,
    input logic [1:0] mht_pick,
    input logic [TAG_W-1:0] mht_tag,
    input logic [IN_W-1:0] mht_ax,
    input logic [IN_W-1:0] mht_ay,
    input logic mht_xneg,
    input logic mht_yneg,

    output logic out_valid,
    output logic out_kind,
    output logic [TAG_W-1:0] out_tag,
    output logic [MISS_W-1:0] out_mag,
    output logic [ANGLE_W-1:0] out_angle
);

  // Every build carries the tables of all three phi sizes but reads one
  /* verilator lint_off UNUSEDPARAM */
  `include "tcj_trig_tables.svh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int NormBits = CORDIC_IN_BITS;
  localparam int Iter = CORDIC_ITER;
  localparam int ShiftW = $clog2(IN_W + 1);
  localparam int DataW = 16;
  localparam int Stages = Iter + 2;
  localparam int Last = Iter - 1;

  if (Stages != CORDIC_LAT) begin : g_check_lat
    $error("tcj_cordic latency %0d differs from CORDIC_LAT", Stages);
  end

  typedef logic signed [DataW-1:0] data_t;

  // Select the request, MHT first should both arrive. The select is made
  // here and not in tcj_sum, so that a request path crosses the unit's wiring
  // only once between the flops of tcj_sum_mht and this stage.
  logic in_valid;
  logic in_kind;
  logic [TAG_W-1:0] in_tag;
  logic [IN_W-1:0] in_ax;
  logic [IN_W-1:0] in_ay;
  logic in_xneg;
  logic in_yneg;
  logic [4:0] in_shift;

  assign in_valid = met_valid || mht_valid;
  assign in_kind  = mht_valid;
  assign in_tag   = mht_valid ? mht_tag : met_tag;
  assign in_ax    = mht_pick[0] ? mht_ax : met_ax;
  assign in_ay    = mht_pick[1] ? mht_ay : met_ay;
  assign in_xneg  = mht_valid ? mht_xneg : met_xneg;
  assign in_yneg  = mht_valid ? mht_yneg : met_yneg;
  assign in_shift = mht_valid ? 5'(MHT_SHIFT) : 5'(MET_SHIFT);

  logic [Stages-1:0] valid;

  always_ff @(posedge clk) begin
    if (clear) begin
      valid <= '0;
    end else begin
      valid <= {valid[Stages-2:0], in_valid};
    end
  end

  // Find the leading one of both magnitudes as a one-hot position
  logic [IN_W-1:0] both;
  logic [IN_W-1:0] lead;

  assign both = in_ax | in_ay;

  for (genvar b = 0; b < IN_W; b++) begin : g_lead
    if (b == IN_W - 1) begin : g_top
      assign lead[b] = both[b];
    end else begin : g_below
      assign lead[b] = both[b] && !(|both[IN_W-1:b+1]);
    end
  end

  // Register the request with its leading one
  logic lead_kind;
  logic [TAG_W-1:0] lead_tag;
  logic lead_xneg;
  logic lead_yneg;
  logic lead_zero;
  logic lead_narrow;
  logic [4:0] lead_shift;
  logic [IN_W-1:0] lead_ax;
  logic [IN_W-1:0] lead_ay;
  logic [IN_W-1:0] lead_one;

  always_ff @(posedge clk) begin
    lead_kind   <= in_kind;
    lead_tag    <= in_tag;
    lead_xneg   <= in_xneg;
    lead_yneg   <= in_yneg;
    lead_zero   <= (both == '0);
    lead_narrow <= !(|both[IN_W-1:NormBits]);
    lead_shift  <= in_shift;
    lead_ax     <= in_ax;
    lead_ay     <= in_ay;
    lead_one    <= lead;
  end

  // Pick the NormBits-wide window under the leading one. This equals the
  // right shift by bit length - NormBits, without an adder ahead of the shifter.
  logic [  ShiftW-1:0] norm_shift;
  logic [NormBits-1:0] ax_norm;
  logic [NormBits-1:0] ay_norm;

  always_comb begin
    norm_shift = '0;
    ax_norm = lead_narrow ? lead_ax[NormBits-1:0] : '0;
    ay_norm = lead_narrow ? lead_ay[NormBits-1:0] : '0;
    for (int b = NormBits; b < IN_W; b++) begin
      if (lead_one[b]) begin
        norm_shift = norm_shift | ShiftW'(b + 1 - NormBits);
        ax_norm = ax_norm | lead_ax[b-:NormBits];
        ay_norm = ay_norm | lead_ay[b-:NormBits];
      end
    end
  end

  // Stage i holds the vector before iteration i. The stage registers load on
  // every edge, because a valid enable would put a multiplexer and a wide
  // fanout into each one-add stage. The valid bits travel beside them.
  for (genvar i = 0; i <= Last; i++) begin : g_stage
    logic kind;
    logic [TAG_W-1:0] tag;
    logic xneg;
    logic yneg;
    logic zero;
    data_t x;
    data_t y;
    data_t z;
    logic up_x;
    logic up_y;
    logic up_z;

    if (i == 0) begin : g_norm
      logic [ShiftW-1:0] norm;
      logic [4:0] shift;

      always_ff @(posedge clk) begin
        kind  <= lead_kind;
        tag   <= lead_tag;
        xneg  <= lead_xneg;
        yneg  <= lead_yneg;
        zero  <= lead_zero;
        x     <= data_t'(ax_norm);
        y     <= data_t'(ay_norm);
        z     <= '0;
        norm  <= norm_shift;
        shift <= lead_shift;
      end

      // The normalised y is never negative, so the first iteration turns down
      assign up_x = 1'b1;
      assign up_y = 1'b1;
      assign up_z = 1'b1;
    end else begin : g_rotate
      localparam data_t Atan = data_t'(ATAN_T[i-1]);
      logic right_mode;
      logic [4:0] right_shift;
      logic [4:0] left_shift;
      logic [DataW-1:0] round_bit;
      logic x_up;
      logic y_up;
      logic z_up;
      data_t x_step;
      data_t y_step;
      data_t y_next;

      assign x_up   = g_stage[i-1].up_x;
      assign y_up   = g_stage[i-1].up_y;
      assign z_up   = g_stage[i-1].up_z;
      assign x_step = g_stage[i-1].x >>> (i - 1);
      assign y_step = g_stage[i-1].y >>> (i - 1);
      assign y_next = g_stage[i-1].y + (x_step ^ {DataW{y_up}}) + data_t'(y_up);

      always_ff @(posedge clk) begin
        kind <= g_stage[i-1].kind;
        tag  <= g_stage[i-1].tag;
        xneg <= g_stage[i-1].xneg;
        yneg <= g_stage[i-1].yneg;
        zero <= g_stage[i-1].zero;
        x    <= g_stage[i-1].x + (y_step ^ {DataW{!x_up}}) + data_t'(!x_up);
        y    <= y_next;
        z    <= z_up ? g_stage[i-1].z + Atan : g_stage[i-1].z - Atan;
      end

      // Register the next direction once for each of x, y and z, so that no
      // sign bit drives all three adders
      (* keep *)
      always_ff @(posedge clk) begin
        up_x <= !y_next[DataW-1];
      end

      (* keep *)
      always_ff @(posedge clk) begin
        up_y <= !y_next[DataW-1];
      end

      (* keep *)
      always_ff @(posedge clk) begin
        up_z <= !y_next[DataW-1];
      end

      // Magnitude rounding from the normalising shift: right shift by
      // shift - norm with a half-LSB offset, or left shift by norm - shift
      if (i == 1) begin : g_round_setup
        logic [ShiftW-1:0] out_shift;
        logic [ShiftW-1:0] norm;

        assign out_shift = ShiftW'(g_stage[0].g_norm.shift);
        assign norm = g_stage[0].g_norm.norm;

        always_ff @(posedge clk) begin
          right_mode  <= norm < out_shift;
          right_shift <= 5'(out_shift - norm);
          left_shift  <= 5'(norm - out_shift);
          if (norm < out_shift && out_shift - norm <= ShiftW'(DataW - 1)) begin
            round_bit <= DataW'(1) << (out_shift - norm - 1'b1);
          end else begin
            round_bit <= '0;
          end
        end
      end else begin : g_round_carry
        always_ff @(posedge clk) begin
          right_mode  <= g_stage[i-1].g_rotate.right_mode;
          right_shift <= g_stage[i-1].g_rotate.right_shift;
          left_shift  <= g_stage[i-1].g_rotate.left_shift;
          round_bit   <= g_stage[i-1].g_rotate.round_bit;
        end
      end
    end
  end

  // Last iteration folded into the rounding of magnitude and angle
  localparam data_t AtanLast = data_t'(ATAN_T[Last]);

  logic [1:0] quadrant;
  logic mirror;
  data_t atan_step;
  logic [DataW-1:0] angle_base;
  logic [DataW-1:0] angle_full;

  // Angle + 32 as base +/- z, the base folding the quadrant, the
  // rounding offset and the last arctangent step
  assign quadrant = {g_stage[Last].xneg, g_stage[Last].yneg};
  assign mirror = g_stage[Last].xneg ^ g_stage[Last].yneg;
  assign atan_step = g_stage[Last].up_z ? AtanLast : -AtanLast;

  always_comb begin
    case (quadrant)
      2'b00:   angle_base = DataW'(32) + atan_step;
      2'b10:   angle_base = DataW'(32768 + 32) - atan_step;
      2'b11:   angle_base = DataW'(32768 + 32) + atan_step;
      default: angle_base = DataW'(32) - atan_step;
    endcase
  end

  assign angle_full = mirror ? angle_base - g_stage[Last].z : angle_base + g_stage[Last].z;

  // Before the last iteration y lies between -39 and 38 for every normalised
  // input (checked over all of them), so y >> 10 is 0 or -1 and the last
  // step adds one exactly when y is negative. It goes in as the carry with
  // the rounding bit.
  // The y direction after the last iteration has no adder to drive
  logic unused;
  assign unused = &{1'b0, g_stage[Last].up_y};

  // Register the rounded magnitude and the angle
  logic out_zero;
  logic out_right_mode;
  logic [4:0] out_right_shift;
  logic [4:0] out_left_shift;
  logic [DataW-1:0] rounded;
  logic [ANGLE_W-1:0] angle;

  always_ff @(posedge clk) begin
    out_kind <= g_stage[Last].kind;
    out_tag <= g_stage[Last].tag;
    out_zero <= g_stage[Last].zero;
    out_right_mode <= g_stage[Last].g_rotate.right_mode;
    out_right_shift <= g_stage[Last].g_rotate.right_shift;
    out_left_shift <= g_stage[Last].g_rotate.left_shift;
    rounded <= g_stage[Last].x + g_stage[Last].g_rotate.round_bit + DataW'(!g_stage[Last].up_x);
    angle <= ANGLE_W'(angle_full >> (DataW - ANGLE_W));
  end

  // Scale the magnitude back, saturating the left shift
  logic [ DataW-1:0] right_value;
  logic [DataW+15:0] left_value;

  assign right_value = rounded >> out_right_shift;
  assign left_value  = {16'b0, rounded} << out_left_shift;

  always_comb begin
    if (out_zero) begin
      out_mag = '0;
    end else if (out_right_mode) begin
      out_mag = right_value;
    end else if (left_value[DataW+15:MISS_W] != '0) begin
      out_mag = '1;
    end else begin
      out_mag = left_value[MISS_W-1:0];
    end
  end

  assign out_angle = out_zero ? '0 : angle;
  assign out_valid = valid[Stages-1];

endmodule
