// Link CRC tables

package pza_link_crc_pkg;

  // LCRC is the reflected CRC-32, bytes in wire order, each byte LSB first
  localparam logic [31:0] LCRC_POLY = 32'hEDB88320;
  localparam logic [15:0] DLLP_CRC_POLY = 16'hD008;

  // Row b of a matrix holds the input bits that feed output bit b
  typedef logic [31:0][31:0] crc_matrix_t;

  function automatic logic [31:0] lcrc_zero_bit(logic [31:0] state);
    return state[0] ? ((state >> 1) ^ LCRC_POLY) : (state >> 1);
  endfunction

  // Inverse of one zero-bit step: bit 31 of the result tells whether the polynomial was added
  function automatic logic [31:0] lcrc_back_bit(logic [31:0] state);
    return state[31] ? (((state ^ LCRC_POLY) << 1) | 32'd1) : (state << 1);
  endfunction

  function automatic logic [31:0] lcrc_dw(logic [31:0] state, logic [31:0] data);
    logic [31:0] next = state;
    for (int byte_index = 0; byte_index < 4; byte_index++) begin
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        next = lcrc_zero_bit(next ^ {31'd0, data[8*(3-byte_index)+bit_index]});
      end
    end
    return next;
  endfunction

  function automatic logic [31:0] lcrc_zero(logic [31:0] state, int unsigned bits);
    logic [31:0] next = state;
    for (int unsigned step = 0; step < bits; step++) next = lcrc_zero_bit(next);
    return next;
  endfunction

  function automatic logic [31:0] lcrc_back(logic [31:0] state, int unsigned bits);
    logic [31:0] next = state;
    for (int unsigned step = 0; step < bits; step++) next = lcrc_back_bit(next);
    return next;
  endfunction

  function automatic logic [31:0] matrix_apply(crc_matrix_t matrix, logic [31:0] value);
    logic [31:0] result;
    for (int b = 0; b < 32; b++) result[b] = ^(matrix[b] & value);
    return result;
  endfunction

  // Advance by zero bits
  function automatic crc_matrix_t matrix_zero(int unsigned bits);
    crc_matrix_t matrix;
    logic [31:0] column;
    for (int j = 0; j < 32; j++) begin
      column = lcrc_zero(32'd1 << j, bits);
      for (int b = 0; b < 32; b++) matrix[b][j] = column[b];
    end
    return matrix;
  endfunction

  // Step back over zero bits
  function automatic crc_matrix_t matrix_back(int unsigned bits);
    crc_matrix_t matrix;
    logic [31:0] column;
    for (int j = 0; j < 32; j++) begin
      column = lcrc_back(32'd1 << j, bits);
      for (int b = 0; b < 32; b++) matrix[b][j] = column[b];
    end
    return matrix;
  endfunction

  function automatic crc_matrix_t matrix_multiply(crc_matrix_t left, crc_matrix_t right);
    crc_matrix_t product;
    logic [31:0] column;
    logic [31:0] right_column;
    for (int j = 0; j < 32; j++) begin
      for (int b = 0; b < 32; b++) right_column[b] = right[b][j];
      column = matrix_apply(left, right_column);
      for (int b = 0; b < 32; b++) product[b][j] = column[b];
    end
    return product;
  endfunction

  // One data DW from zero state
  function automatic crc_matrix_t matrix_dw();
    crc_matrix_t matrix;
    logic [31:0] column;
    for (int j = 0; j < 32; j++) begin
      column = lcrc_dw(32'd0, 32'd1 << j);
      for (int b = 0; b < 32; b++) matrix[b][j] = column[b];
    end
    return matrix;
  endfunction

  // The sequence DW's upper half is zero on the stream but outside the LCRC, so the seed is stepped
  // back over those 16 bits.
  localparam logic [31:0] LCRC_SEED = lcrc_back(32'hFFFF_FFFF, 16);

  // LCRC DW from the final state, least significant CRC byte first
  function automatic logic [31:0] lcrc_value(logic [31:0] state);
    logic [31:0] crc = ~state;
    return {crc[7:0], crc[15:8], crc[23:16], crc[31:24]};
  endfunction

  // State after a TLP and its LCRC DW, plain and inverted
  function automatic logic [31:0] lcrc_residue(logic nullified);
    logic [31:0] state = lcrc_dw(LCRC_SEED, 32'h0000_0123);
    logic [31:0] lcrc = lcrc_value(state);
    return lcrc_dw(state, nullified ? ~lcrc : lcrc);
  endfunction

  localparam logic [31:0] LCRC_RESIDUE = lcrc_residue(1'b0);
  localparam logic [31:0] LCRC_RESIDUE_NULLIFIED = lcrc_residue(1'b1);

  // DLLP CRC-16 over the four body bytes, complemented, as carried in DW 1 bits 31:16
  function automatic logic [15:0] dllp_crc(logic [31:0] body);
    logic [15:0] state = 16'hFFFF;
    for (int byte_index = 0; byte_index < 4; byte_index++) begin
      state = state ^ {8'd0, body[8*(3-byte_index)+:8]};
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        state = state[0] ? ((state >> 1) ^ DLLP_CRC_POLY) : (state >> 1);
      end
    end
    state = ~state;
    return {state[7:0], state[15:8]};
  endfunction

endpackage
