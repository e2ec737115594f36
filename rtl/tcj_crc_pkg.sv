// CRC-16 update networks

package tcj_crc_pkg;

  localparam int CRC_W = 16;
  localparam logic [CRC_W-1:0] CRC_POLY = 16'h1021;
  localparam logic [CRC_W-1:0] CRC_INIT = 16'hFFFF;

  // List the XOR terms of each output bit
  typedef struct packed {
    logic [CRC_W-1:0][CRC_W-1:0] on_crc;
    logic [CRC_W-1:0][63:0] on_data;
  } crc_matrix_t;

  // Find the terms by running the serial register on one-hot inputs
  function automatic crc_matrix_t crc_matrix(input int data_w);
    crc_matrix_t matrix;
    logic [CRC_W-1:0] state;
    logic feedback;

    matrix = '0;
    for (int source = 0; source < CRC_W + data_w; source++) begin
      state = '0;
      if (source < CRC_W) state[source] = 1'b1;
      for (int b = data_w - 1; b >= 0; b--) begin
        feedback = state[CRC_W-1] ^ (source == CRC_W + b);
        state = {state[CRC_W-2:0], 1'b0} ^ (feedback ? CRC_POLY : '0);
      end
      for (int out = 0; out < CRC_W; out++) begin
        if (source < CRC_W) matrix.on_crc[out][source] = state[out];
        else matrix.on_data[out][source-CRC_W] = state[out];
      end
    end
    return matrix;
  endfunction

  localparam crc_matrix_t CRC_MATRIX_64 = crc_matrix(64);
  localparam crc_matrix_t CRC_MATRIX_48 = crc_matrix(48);

  // Update with a 64-bit word, bit 63 first
  function automatic logic [CRC_W-1:0] crc16_update64(input logic [CRC_W-1:0] crc,
                                                      input logic [63:0] data);
    logic [CRC_W-1:0] next;
    for (int out = 0; out < CRC_W; out++) begin
      next[out] = ^(CRC_MATRIX_64.on_crc[out] & crc) ^ ^(CRC_MATRIX_64.on_data[out] & data);
    end
    return next;
  endfunction

  // Update with 48 bits, bit 47 first
  function automatic logic [CRC_W-1:0] crc16_update48(input logic [CRC_W-1:0] crc,
                                                      input logic [47:0] data);
    logic [CRC_W-1:0] next;
    for (int out = 0; out < CRC_W; out++) begin
      next[out] = ^(CRC_MATRIX_48.on_crc[out] & crc) ^ ^(CRC_MATRIX_48.on_data[out][47:0] & data);
    end
    return next;
  endfunction

endpackage
