// One dot product of eight FP16 or BF16 products and a binary32 accumulator.
module sct_mma_dot
  import sct_fp_pkg::*;
(
    input  logic              clk_i,
    input  logic              advance_i,
    input  logic              bf16_i,
    input  logic [ 2:0]       rm_i,
    input  logic [ 7:0][15:0] a_i,        // row of A, element k is column k
    input  logic [ 7:0][15:0] b_i,        // column of B, element k is row k
    input  logic [31:0]       c_i,
    output logic [31:0]       result_o,
    output logic [ 4:0]       flags_o
);

  localparam int unsigned PRODUCTS = 8;
  localparam int unsigned ADDENDS = PRODUCTS + 1;
  localparam int unsigned ELEMENT_SIG_W = 11;
  localparam int unsigned PROD_W = 2 * ELEMENT_SIG_W;
  localparam int unsigned ALIGN_EXP_W = 9;  // alignment exponent with a bias of 256
  localparam int unsigned FIELD_W = 28;  // grid from 2^E down to 2^(E-27)
  localparam int unsigned SHIFT_W = 5;
  localparam int unsigned SUM_W = 33;
  localparam int signed ALIGN_BIAS = 256;

  typedef logic [ALIGN_EXP_W-1:0] align_exp_t;

  typedef struct packed {
    logic                     sign;
    logic [ELEMENT_SIG_W-1:0] sig;
    logic signed [9:0]        exp;   // unbiased, a subnormal takes the minimum
    logic                     zero;
    logic infinite;
    logic                     nan;
    logic                     snan;
  } element_t;

  function automatic element_t unpack(input logic [15:0] x, input logic bf16);
    element_t e;
    logic exp_zero;
    logic exp_ones;
    logic frac_zero;
    logic quiet;

    e.sign = x[15];
    if (bf16) begin
      exp_zero = (x[14:7] == '0);
      exp_ones = (&x[14:7]);
      frac_zero = (x[6:0] == '0);
      quiet = x[6];
      e.sig = {!exp_zero, x[6:0], 3'b000};
      e.exp = exp_zero ? -10'sd126 : $signed({2'b00, x[14:7]}) - 10'sd127;
    end else begin
      exp_zero = (x[14:10] == '0);
      exp_ones = (&x[14:10]);
      frac_zero = (x[9:0] == '0);
      quiet = x[9];
      e.sig = {!exp_zero, x[9:0]};
      e.exp = exp_zero ? -10'sd14 : $signed({5'b00000, x[14:10]}) - 10'sd15;
    end
    e.zero = exp_zero && frac_zero;
    e.infinite = exp_ones && frac_zero;
    e.nan = exp_ones && !frac_zero;
    e.snan = e.nan && !quiet;
    return e;
  endfunction

  function automatic align_exp_t larger(input align_exp_t x, input align_exp_t y);
    return (x > y) ? x : y;
  endfunction

  // Full adder rows of the tree
  function automatic logic [2*SUM_W-1:0] compress(
      input logic [SUM_W-1:0] x, input logic [SUM_W-1:0] y, input logic [SUM_W-1:0] z);
    logic [SUM_W-1:0] sum;
    logic [SUM_W-1:0] carry;
    sum = x ^ y ^ z;
    carry = {
      (x[SUM_W-2:0] & y[SUM_W-2:0]) | (x[SUM_W-2:0] & z[SUM_W-2:0]) | (y[SUM_W-2:0] & z[SUM_W-2:0]),
      1'b0
    };
    return {carry, sum};
  endfunction

  // STAGE 1: UNPACK, MULTIPLY, SPECIAL CASES
  element_t a_elem[PRODUCTS];
  element_t b_elem[PRODUCTS];
  logic [PRODUCTS-1:0][PROD_W-1:0] product;
  logic [PRODUCTS-1:0] product_sign;
  align_exp_t [PRODUCTS-1:0] product_exp;
  logic [PRODUCTS-1:0] product_zero;
  logic [PRODUCTS-1:0] product_inf;
  logic [PRODUCTS-1:0] product_invalid;
  logic [PRODUCTS-1:0] product_nan_in;
  logic [PRODUCTS-1:0] product_snan_in;

  for (genvar k = 0; k < PRODUCTS; k++) begin : g_product
    align_exp_t exp_sum;
    logic finite_a;
    logic finite_b;

    assign a_elem[k] = unpack(a_i[k], bf16_i);
    assign b_elem[k] = unpack(b_i[k], bf16_i);
    assign finite_a = !a_elem[k].infinite && !a_elem[k].nan;
    assign finite_b = !b_elem[k].infinite && !b_elem[k].nan;

    assign product[k] = PROD_W'(a_elem[k].sig) * PROD_W'(b_elem[k].sig);
    assign product_sign[k] = a_elem[k].sign ^ b_elem[k].sign;
    assign exp_sum = align_exp_t'(a_elem[k].exp) + align_exp_t'(b_elem[k].exp) +
        align_exp_t'(ALIGN_BIAS + 1);
    assign product_zero[k] = a_elem[k].zero || b_elem[k].zero;
    assign product_exp[k] = (finite_a && finite_b && !product_zero[k]) ? exp_sum : '0;

    assign product_nan_in[k] = a_elem[k].nan || b_elem[k].nan;
    assign product_snan_in[k] = a_elem[k].snan || b_elem[k].snan;
    assign product_invalid[k] = (a_elem[k].infinite && b_elem[k].zero) ||
        (a_elem[k].zero && b_elem[k].infinite);
    assign product_inf[k] = (a_elem[k].infinite || b_elem[k].infinite) && !product_nan_in[k] &&
        !product_zero[k];
  end

  // Accumulator
  logic c_zero;
  logic c_inf;
  logic c_nan;
  logic c_snan;
  logic [MANT_W-1:0] c_sig;
  align_exp_t c_exp;

  assign c_zero = (c_i[30:0] == '0);
  assign c_inf = (c_i[30:23] == EXP_MAX) && (c_i[22:0] == '0);
  assign c_nan = (c_i[30:23] == EXP_MAX) && (c_i[22:0] != '0);
  assign c_snan = c_nan && !c_i[22];
  assign c_sig = mantissa(c_i);
  assign c_exp = (c_zero || c_inf || c_nan) ? '0 : align_exp_t'(exponent(
      c_i
  )) + align_exp_t'(ALIGN_BIAS - BIAS);

  // Special result
  logic nan_in;
  logic snan_in;
  logic invalid_product;
  logic pos_inf;
  logic neg_inf;
  logic all_zero;
  logic all_negative;
  logic any_negative;
  logic special;
  logic special_nv;
  logic [31:0] special_word;

  always_comb begin
    nan_in = c_nan || (product_nan_in != '0);
    snan_in = c_snan || (product_snan_in != '0);
    invalid_product = product_invalid != '0;
    pos_inf = (c_inf && !c_i[31]) || ((product_inf & ~product_sign) != '0);
    neg_inf = (c_inf && c_i[31]) || ((product_inf & product_sign) != '0);
    all_zero = c_zero && (&product_zero);
    all_negative = c_i[31] && (&product_sign);
    any_negative = c_i[31] || (product_sign != '0);

    special_nv = snan_in || invalid_product || (pos_inf && neg_inf);
    special = 1'b1;
    if (nan_in || invalid_product || (pos_inf && neg_inf)) special_word = CANONICAL_NAN;
    else if (pos_inf || neg_inf) special_word = {neg_inf, INF_BITS[30:0]};
    else if (all_zero) special_word = {all_negative || (rm_i == RM_RDN && any_negative), 31'd0};
    else begin
      special = 1'b0;
      special_word = '0;
    end
  end

  // First level of the largest exponent
  // Taken here beside the multipliers, because the exponent path of stage 1 is short and the
  // compare tree, the distances and the shift limit do not fit in stage 2 together.
  align_exp_t [PRODUCTS/2-1:0] pair_exp;

  for (genvar i = 0; i < PRODUCTS / 2; i++) begin : g_pair_exp
    assign pair_exp[i] = larger(product_exp[2*i], product_exp[2*i+1]);
  end

  logic [PRODUCTS-1:0][PROD_W-1:0] s1_product_q;
  logic [PRODUCTS-1:0] s1_product_sign_q;
  align_exp_t [PRODUCTS-1:0] s1_product_exp_q;
  align_exp_t [PRODUCTS/2-1:0] s1_pair_exp_q;
  logic [MANT_W-1:0] s1_c_sig_q;
  logic s1_c_sign_q;
  align_exp_t s1_c_exp_q;
  logic s1_special_q;
  logic s1_special_nv_q;
  logic [31:0] s1_special_word_q;
  logic [2:0] s1_rm_q;

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      s1_product_q      <= product;
      s1_product_sign_q <= product_sign;
      s1_product_exp_q  <= product_exp;
      s1_pair_exp_q     <= pair_exp;
      s1_c_sig_q        <= c_sig;
      s1_c_sign_q       <= c_i[31];
      s1_c_exp_q        <= c_exp;
      s1_special_q      <= special;
      s1_special_nv_q   <= special_nv;
      s1_special_word_q <= special_word;
      s1_rm_q           <= rm_i;
    end
  end

  // STAGE 2: LARGEST EXPONENT AND SHIFTS
  align_exp_t [ADDENDS-1:0] addend_exp;
  align_exp_t max_exp;
  logic [ADDENDS-1:0][SHIFT_W-1:0] shift;

  assign addend_exp = {s1_c_exp_q, s1_product_exp_q};

  always_comb begin
    align_exp_t level2 [2];
    align_exp_t level3;
    for (int i = 0; i < 2; i++) level2[i] = larger(s1_pair_exp_q[2*i], s1_pair_exp_q[2*i+1]);
    level3  = larger(level2[0], level2[1]);
    max_exp = larger(level3, addend_exp[ADDENDS-1]);
  end

  for (genvar k = 0; k < ADDENDS; k++) begin : g_shift
    align_exp_t distance;
    assign distance = max_exp - addend_exp[k];
    assign shift[k] = (distance >= align_exp_t'(FIELD_W)) ? SHIFT_W'(FIELD_W) : SHIFT_W'(distance);
  end

  logic [PRODUCTS-1:0][PROD_W-1:0] s2_product_q;
  logic [ADDENDS-1:0] s2_sign_q;
  logic [ADDENDS-1:0][SHIFT_W-1:0] s2_shift_q;
  logic [MANT_W-1:0] s2_c_sig_q;
  align_exp_t s2_max_exp_q;
  logic s2_special_q;
  logic s2_special_nv_q;
  logic [31:0] s2_special_word_q;
  logic [2:0] s2_rm_q;

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      s2_product_q      <= s1_product_q;
      s2_sign_q         <= {s1_c_sign_q, s1_product_sign_q};
      s2_shift_q        <= shift;
      s2_c_sig_q        <= s1_c_sig_q;
      s2_max_exp_q      <= max_exp;
      s2_special_q      <= s1_special_q;
      s2_special_nv_q   <= s1_special_nv_q;
      s2_special_word_q <= s1_special_word_q;
      s2_rm_q           <= s1_rm_q;
    end
  end

  // STAGE 3: ALIGN, TRUNCATE, CARRY-SAVE TREE
  logic [ADDENDS-1:0][FIELD_W-1:0] field;
  logic [ADDENDS-1:0][SUM_W-1:0] addend;
  logic [ADDENDS-1:0] dropped;
  logic [3:0] negatives;

  for (genvar k = 0; k < ADDENDS; k++) begin : g_align
    logic [FIELD_W-1:0] placed;
    logic [FIELD_W-1:0] lost_mask;

    if (k < PRODUCTS) begin : g_product_field
      assign placed = {s2_product_q[k], (FIELD_W - PROD_W)'(0)};
    end else begin : g_c_field
      assign placed = {s2_c_sig_q, (FIELD_W - MANT_W)'(0)};
    end

    assign field[k]   = placed >> s2_shift_q[k];
    assign lost_mask  = ~({FIELD_W{1'b1}} << s2_shift_q[k]);
    assign dropped[k] = (placed & lost_mask) != '0;
    assign addend[k]  = s2_sign_q[k] ? ~SUM_W'(field[k]) : SUM_W'(field[k]);
  end

  // The inverted addends need one more each to be negated, so their count is a tenth addend.
  always_comb begin
    negatives = '0;
    for (int k = 0; k < ADDENDS; k++) negatives += 4'(s2_sign_q[k]);
  end

  logic [2*SUM_W-1:0] row0;
  logic [2*SUM_W-1:0] row1;
  logic [2*SUM_W-1:0] row2;
  logic [2*SUM_W-1:0] row3;
  logic [2*SUM_W-1:0] row4;
  logic [2*SUM_W-1:0] row5;
  logic [2*SUM_W-1:0] row6;
  logic [2*SUM_W-1:0] row7;

  assign row0 = compress(addend[0], addend[1], addend[2]);
  assign row1 = compress(addend[3], addend[4], addend[5]);
  assign row2 = compress(addend[6], addend[7], addend[8]);

  assign row3 = compress(row0[SUM_W-1:0], row0[2*SUM_W-1:SUM_W], row1[SUM_W-1:0]);
  assign row4 = compress(row1[2*SUM_W-1:SUM_W], row2[SUM_W-1:0], row2[2*SUM_W-1:SUM_W]);

  assign row5 = compress(row3[SUM_W-1:0], row3[2*SUM_W-1:SUM_W], row4[SUM_W-1:0]);

  assign row6 = compress(row5[SUM_W-1:0], row5[2*SUM_W-1:SUM_W], row4[2*SUM_W-1:SUM_W]);

  assign row7 = compress(row6[SUM_W-1:0], row6[2*SUM_W-1:SUM_W], SUM_W'(negatives));

  logic [SUM_W-1:0] s3_sum_q;
  logic [SUM_W-1:0] s3_carry_q;
  logic s3_truncated_q;
  align_exp_t s3_max_exp_q;
  logic s3_special_q;
  logic s3_special_nv_q;
  logic [31:0] s3_special_word_q;
  logic [2:0] s3_rm_q;

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      s3_sum_q          <= row7[SUM_W-1:0];
      s3_carry_q        <= row7[2*SUM_W-1:SUM_W];
      s3_truncated_q    <= dropped != '0;
      s3_max_exp_q      <= s2_max_exp_q;
      s3_special_q      <= s2_special_q;
      s3_special_nv_q   <= s2_special_nv_q;
      s3_special_word_q <= s2_special_word_q;
      s3_rm_q           <= s2_rm_q;
    end
  end

  // STAGES 4 TO 6
  sct_mma_round u_round (
      .clk_i         (clk_i),
      .advance_i     (advance_i),
      .sum_i         (s3_sum_q),
      .carry_i       (s3_carry_q),
      .truncated_i   (s3_truncated_q),
      .max_exp_i     (s3_max_exp_q),
      .special_i     (s3_special_q),
      .special_nv_i  (s3_special_nv_q),
      .special_word_i(s3_special_word_q),
      .rm_i          (s3_rm_q),
      .result_o      (result_o),
      .flags_o       (flags_o)
  );

endmodule
