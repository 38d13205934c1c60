// Hsiao (39,32) SECDED code of the register banks and shared memory.
package sct_ecc_pkg;

  localparam int unsigned ECC_DATA_W = 32;
  localparam int unsigned ECC_CHECK_W = 7;
  localparam int unsigned ECC_CODE_W = ECC_DATA_W + ECC_CHECK_W;
  localparam int unsigned ECC_BIT_W = 6;  // a codeword bit number, 0 to 38

  typedef logic [ECC_DATA_W-1:0] ecc_data_t;
  typedef logic [ECC_CHECK_W-1:0] ecc_check_t;  // check bits, a syndrome or a column
  typedef logic [ECC_CODE_W-1:0] ecc_code_t;  // data in 31:0, check bits in 38:32
  typedef logic [ECC_BIT_W-1:0] ecc_bit_t;

  // CHECK MATRIX
  // Row j: the data bits that check bit j covers. Rows 0 to 4 weigh 14, rows 5 and 6 weigh 13.
  localparam logic [ECC_CHECK_W-1:0][ECC_DATA_W-1:0] ECC_ROW_MASK = {
    32'hED52_2910,
    32'hDAA9_1488,
    32'hB664_B244,
    32'h719C_4E22,
    32'h0F83_C1E1,
    32'h007F_C01F,
    32'h0000_3FFF
  };

  // Column of data bit i, bit j for row j: the 3-of-7 patterns in increasing order of their
  // rows, without 0x61, 0x62 and 0x1C. The same matrix as ECC_ROW_MASK, read by columns.
  localparam logic [ECC_DATA_W-1:0][ECC_CHECK_W-1:0] ECC_DATA_COLUMN = {
    7'h70,
    7'h68,
    7'h58,
    7'h38,
    7'h64,
    7'h54,
    7'h34,
    7'h4C,
    7'h2C,
    7'h52,
    7'h32,
    7'h4A,
    7'h2A,
    7'h1A,
    7'h46,
    7'h26,
    7'h16,
    7'h0E,
    7'h51,
    7'h31,
    7'h49,
    7'h29,
    7'h19,
    7'h45,
    7'h25,
    7'h15,
    7'h0D,
    7'h43,
    7'h23,
    7'h13,
    7'h0B,
    7'h07
  };

  // Data 0 with check bits c0 and c1 set, two bits from the codeword of zero.
  localparam ecc_code_t ECC_POISON = {7'b000_0011, 32'h0000_0000};

  localparam ecc_bit_t ECC_NO_BIT = '1;  // position of a syndrome that names no bit

  // FUNCTIONS
  function automatic ecc_check_t ecc_check(input ecc_data_t data);
    ecc_check_t check;
    for (int j = 0; j < ECC_CHECK_W; j++) begin
      check[j] = ^(data & ECC_ROW_MASK[j]);
    end
    return check;
  endfunction

  function automatic ecc_code_t ecc_encode(input ecc_data_t data);
    return {ecc_check(data), data};
  endfunction

  function automatic ecc_check_t ecc_syndrome(input ecc_code_t code);
    return ecc_check(code[ECC_DATA_W-1:0]) ^ code[ECC_CODE_W-1:ECC_DATA_W];
  endfunction

  // Codeword column of bit k, for k from 0 to 38.
  function automatic ecc_check_t ecc_column(input ecc_bit_t k);
    ecc_check_t column;
    if (k < ECC_BIT_W'(ECC_DATA_W)) begin
      column = ECC_DATA_COLUMN[k[4:0]];
    end else begin
      column = ecc_check_t'(1) << (k - ECC_BIT_W'(ECC_DATA_W));
    end
    return column;
  endfunction

  // Codeword bit whose column equals the syndrome, or ECC_NO_BIT.
  function automatic ecc_bit_t ecc_position(input ecc_check_t syndrome);
    ecc_bit_t position;
    position = ECC_NO_BIT;
    for (int k = 0; k < ECC_CODE_W; k++) begin
      if (syndrome == ecc_column(ecc_bit_t'(k))) position = ecc_bit_t'(k);
    end
    return position;
  endfunction

endpackage
