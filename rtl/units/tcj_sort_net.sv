// Pipelined bitonic sorting network

module tcj_sort_net
  import tcj_pkg::*, tcj_sort_pkg::*;
#(
    parameter int N_IN   = 16,
    parameter int N_KEEP = 12
) (
    input  logic        clk,
    input  centre_slot_t din [  N_IN],
    output centre_slot_t dout[N_KEEP]
);

  localparam int Width = 1 << $clog2(N_IN);
  localparam int Levels = bitonic_stages(N_IN);
  localparam int WireBits = $clog2(Width);

  typedef logic [Width-1:0] wire_mask_t;

  // Merge block size of a level, counted from 1
  function automatic int block_size(input int level);
    int count;
    count = 0;
    for (int block = 2; block <= Width; block *= 2) begin
      for (int distance = block / 2; distance >= 1; distance /= 2) begin
        count++;
        if (count == level) return block;
      end
    end
    return 0;
  endfunction

  // Compare distance of a level
  function automatic int distance_of(input int level);
    int count;
    count = 0;
    for (int block = 2; block <= Width; block *= 2) begin
      for (int distance = block / 2; distance >= 1; distance /= 2) begin
        count++;
        if (count == level) return distance;
      end
    end
    return 0;
  endfunction

  // Outputs of a level that reach a kept output, traced back from the end
  function automatic wire_mask_t live_outputs(input int level);
    wire_mask_t live;
    wire_mask_t live_in;
    int distance;
    live = '0;
    for (int w = 0; w < N_KEEP; w++) live[w] = 1'b1;
    for (int l = Levels; l > level; l--) begin
      distance = distance_of(l);
      live_in  = '0;
      for (int w = 0; w < Width; w++) live_in[w] = live[w] | live[w^distance];
      live = live_in;
    end
    return live;
  endfunction

  // Pad to a power of two with empty slots
  centre_slot_t level_in[Width];

  for (genvar w = 0; w < Width; w++) begin : g_pad
    if (w < N_IN) begin : g_input
      assign level_in[w] = din[w];
    end else begin : g_empty
      assign level_in[w] = '0;
    end
  end

  // One compare-exchange level per stage. The first level sits in the input
  // stage. Pruned outputs are tied to zero and nothing reads them, so
  // synthesis drops their logic and registers.
  for (genvar l = 1; l <= Levels; l++) begin : g_level
    localparam int Block = block_size(l);
    localparam int Distance = distance_of(l);
    localparam wire_mask_t Live = live_outputs(l);

    centre_slot_t prev[Width];
    centre_slot_t next[Width];
    centre_slot_t q[Width];

    if (l == 1) begin : g_first
      assign prev = level_in;
    end else begin : g_next
      assign prev = g_level[l-1].q;
    end

    // Exchange each pair, higher key to the upper wire in descending blocks
    always_comb begin
      for (int w = 0; w < Width; w++) begin
        logic [WireBits-1:0] upper;
        logic [WireBits-1:0] lower;
        logic take_higher;
        logic take_lower;

        upper = WireBits'(w & ~Distance);
        lower = WireBits'(w | Distance);
        take_higher = ((w & Block) == 0) == (w == int'(upper));
        take_lower = centre_above(prev[lower], prev[upper]) == take_higher;
        if (Live[w]) begin
          next[w] = take_lower ? prev[lower] : prev[upper];
        end else begin
          next[w] = '0;
        end
      end
    end

    always_ff @(posedge clk) begin
      q <= next;
    end
  end

  for (genvar w = 0; w < N_KEEP; w++) begin : g_out
    assign dout[w] = g_level[Levels].q[w];
  end

endmodule
