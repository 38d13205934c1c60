// One lane of the SFU's table-interpolated functions, sixteen stages deep.
module sct_sfu_approx
  import sct_pkg::*;
  import sct_fp_pkg::*;
(
    input  logic      clk_i,
    input  logic      advance_i,
    input  sfu_func_e func_i,
    input  word_t     x_i,
    output word_t     result_o
);

  localparam int unsigned MAG_W = 64;
  localparam int unsigned LZC_W = 7;
  localparam int unsigned SEXP_W = 12;
  localparam int unsigned PROD_W = 57;  // mantissa times the turns-per-radian constant
  localparam int unsigned FIX_W = 40;  // exp2 argument, 8 integer and 32 fraction bits
  localparam int unsigned TURN_W = 32;  // fraction of a turn
  localparam int unsigned DX_W = 22;
  localparam int unsigned DQ_W = 16;
  localparam int unsigned C0_W = 34;
  localparam int unsigned C1_W = 28;
  localparam int unsigned C2_W = 20;
  localparam int unsigned COEF_FRAC = 31;
  localparam int unsigned LIN_W = C1_W + DX_W + 1;
  localparam int unsigned QUAD_W = C2_W + 2 * DQ_W + 1;
  localparam int unsigned C1_LO_W = 14;  // coefficient bits of the low linear products
  localparam int unsigned C1_HI_W = C1_W - C1_LO_W;
  localparam int unsigned DX_LO_W = 11;  // offset bits of the low linear products
  localparam int unsigned DX_HI_W = DX_W - DX_LO_W;
  localparam int unsigned DQ_LO_W = DQ_W;  // square bits of the low quadratic product
  localparam int unsigned TURN_K_W = PROD_W - MANT_W;
  localparam int unsigned TURN_K_LO_W = 17;  // constant bits of the middle and low turns products
  localparam int unsigned TURN_K_LOW_W = 9;  // constant bits of the low turns product
  localparam int unsigned POLY_PIECE_W = 11;  // polynomial bits of the low and middle log2 products
  localparam int unsigned LOG_T_W = 25;  // m - 1 with 24 fraction bits
  localparam int unsigned LOG_FRAC = 55;  // fraction bits of the log2 sum
  localparam int signed SMALL_ANGLE_EXP = -12;  // sin x = x and cos x = 1 below 2^-11
  localparam int signed EXP2_RANGE_EXP = 8;  // |x| >= 256 saturates exp2
  localparam int signed TURN_SHIFT = 26;
  localparam int unsigned TURN_AMOUNT_W = $clog2(PROD_W);
  localparam logic [TURN_K_W-1:0] TURNS_PER_RADIAN = 33'h1_45F3_06DD;  // 2^35 / (2 pi), rounded
  localparam logic [TURN_W-1:0] QUARTER_TURN = 32'h4000_0000;

  localparam logic [2:0] TABLE_RCP = 3'd0;
  localparam logic [2:0] TABLE_RSQRT = 3'd1;
  localparam logic [2:0] TABLE_EXP2 = 3'd2;
  localparam logic [2:0] TABLE_LOG2 = 3'd3;
  localparam logic [2:0] TABLE_SIN = 3'd4;

  typedef logic signed [SEXP_W-1:0] sexp_t;

  typedef struct packed {
    sfu_func_e func;
    logic      sign;
    word_t     special;
    logic      special_valid;
  } side_t;

  // Counted as a tree of halves, with the upper half's count taken unless it is all zero, so
  // that the normalizing shift does not wait on a chain of 64 priority steps.
  function automatic logic [LZC_W-1:0] lead_zeros64(input logic [MAG_W-1:0] value);
    logic [LZC_W-2:0] count[MAG_W];
    logic zero[MAG_W];
    for (int i = 0; i < MAG_W; i++) begin
      zero[i]  = !value[MAG_W-1-i];
      count[i] = '0;
    end
    for (int level = 0; level < LZC_W - 1; level++) begin
      for (int i = 0; i < (MAG_W >> (level + 1)); i++) begin
        count[i] = zero[2*i] ? count[2*i+1] | (LZC_W - 1)'(1 << level) : count[2*i];
        zero[i]  = zero[2*i] && zero[2*i+1];
      end
    end
    return zero[0] ? LZC_W'(MAG_W) : {1'b0, count[0]};
  endfunction

  // STAGE 0: OPERAND REGISTER
  // The operand is registered before any arithmetic, because the group select in front of it
  // leaves too little of the cycle for the turns product.
  sfu_func_e s0_func_q;
  word_t s0_x_q;

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      s0_func_q <= func_i;
      s0_x_q <= x_i;
    end
  end

  // STAGE 1: UNPACK, NORMALIZE, SPECIAL INPUTS
  /* verilator lint_off UNUSEDSIGNAL */
  // Normal and subnormal inputs take the same path.
  fp_class_t in_class;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [MANT_W-1:0] raw_mant;
  logic [4:0] in_zeros;
  logic [MANT_W-1:0] norm_mant;
  sexp_t raw_exp;
  sexp_t norm_exp;
  logic [FIX_W-1:0] exp2_fixed;
  logic [5:0] exp2_shift;
  word_t special;
  logic special_valid;
  logic in_nan;

  always_comb begin
    in_class = classify(s0_x_q);
    in_nan = in_class.snan || in_class.qnan;
    raw_mant = mantissa(s0_x_q);
    in_zeros = lead_zeros24(raw_mant);
    norm_mant = raw_mant << in_zeros;
    raw_exp = sexp_t'(exponent(s0_x_q)) - sexp_t'(BIAS);
    norm_exp = raw_exp - sexp_t'(in_zeros);

    exp2_shift = 6'(sexp_t'(EXP2_RANGE_EXP - 1) - raw_exp);
    if (raw_exp < sexp_t'(EXP2_RANGE_EXP - 1 - FIX_W)) exp2_fixed = '0;
    else exp2_fixed = {raw_mant, (FIX_W - MANT_W)'(0)} >> exp2_shift;

    special = CANONICAL_NAN;
    special_valid = in_nan;
    unique case (s0_func_q)
      SFU_RCP: begin
        if (in_class.zero) begin
          special = {s0_x_q[31], INF_BITS[30:0]};
          special_valid = 1'b1;
        end else if (in_class.infinity) begin
          special = {s0_x_q[31], 31'd0};
          special_valid = 1'b1;
        end
      end
      SFU_RSQ: begin
        if (in_class.zero) begin
          special = {s0_x_q[31], INF_BITS[30:0]};
          special_valid = 1'b1;
        end else if (s0_x_q[31]) begin
          special_valid = 1'b1;
        end else if (in_class.infinity) begin
          special = '0;
          special_valid = 1'b1;
        end
      end
      SFU_EXP2: begin
        if (!in_nan && (in_class.infinity || raw_exp >= sexp_t'(EXP2_RANGE_EXP))) begin
          special = s0_x_q[31] ? 32'd0 : INF_BITS;
          special_valid = 1'b1;
        end
      end
      SFU_LOG2: begin
        if (in_class.zero) begin
          special = {1'b1, INF_BITS[30:0]};
          special_valid = 1'b1;
        end else if (s0_x_q[31]) begin
          special_valid = 1'b1;
        end else if (in_class.infinity) begin
          special = INF_BITS;
          special_valid = 1'b1;
        end
      end
      SFU_SIN, SFU_COS: begin
        if (in_class.infinity) special_valid = 1'b1;
        else if (!in_nan && raw_exp <= sexp_t'(SMALL_ANGLE_EXP)) begin
          special = (s0_func_q == SFU_SIN) ? s0_x_q : ONE_BITS;
          special_valid = 1'b1;
        end
      end
      default: ;
    endcase
  end

  side_t side1_q;
  logic [MANT_W-1:0] s1_mant_q;
  sexp_t s1_exp_q;
  sexp_t s1_raw_exp_q;
  logic [PROD_W-TURN_K_LO_W-1:0] s1_turn_high_q;
  logic [MANT_W+TURN_K_LO_W-TURN_K_LOW_W-1:0] s1_turn_mid_q;
  logic [MANT_W+TURN_K_LOW_W-1:0] s1_turn_low_q;
  logic [FIX_W-1:0] s1_fixed_q;

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      side1_q <= '{
          func: s0_func_q,
          sign: s0_x_q[31],
          special: special,
          special_valid: special_valid
      };
      s1_mant_q <= norm_mant;
      s1_exp_q <= norm_exp;
      s1_raw_exp_q <= raw_exp;
      s1_turn_high_q <= raw_mant * TURNS_PER_RADIAN[TURN_K_W-1:TURN_K_LO_W];
      s1_turn_mid_q <= raw_mant * TURNS_PER_RADIAN[TURN_K_LO_W-1:TURN_K_LOW_W];
      s1_turn_low_q <= raw_mant * TURNS_PER_RADIAN[TURN_K_LOW_W-1:0];
      s1_fixed_q <= exp2_fixed;
    end
  end

  // STAGE 2: TURNS PRODUCT AND SHIFT, EXP2 INTEGER AND FRACTION
  // The product sum is registered and shifted into the turns fraction in the next stage, with
  // the shift worked out here. The sum and the shift in one cycle came within 100 ps of the clock.
  logic [PROD_W-1:0] turn_product;
  sexp_t turn_shift;
  logic turn_left;
  logic turn_zero;  // the shift leaves no product bit in the fraction
  logic [TURN_AMOUNT_W-1:0] turn_amount;
  logic signed [FIX_W:0] exp2_signed;

  always_comb begin
    turn_product = (PROD_W'(s1_turn_high_q) << TURN_K_LO_W) +
        (PROD_W'(s1_turn_mid_q) << TURN_K_LOW_W) + PROD_W'(s1_turn_low_q);

    turn_shift = s1_raw_exp_q - sexp_t'(TURN_SHIFT);
    turn_left = turn_shift >= 0;
    turn_zero = turn_shift >= sexp_t'(TURN_W) || turn_shift <= -sexp_t'(PROD_W);
    turn_amount = TURN_AMOUNT_W'(turn_left ? turn_shift : -turn_shift);

    exp2_signed = side1_q.sign ? -$signed({1'b0, s1_fixed_q}) : $signed({1'b0, s1_fixed_q});
  end

  side_t side2_q;
  logic [MANT_W-1:0] s2_mant_q;
  sexp_t s2_exp_q;
  logic [PROD_W-1:0] s2_turn_product_q;
  logic s2_turn_left_q;
  logic s2_turn_zero_q;
  logic [TURN_AMOUNT_W-1:0] s2_turn_amount_q;
  logic signed [FIX_W:0] s2_exp2_q;

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      side2_q <= side1_q;
      s2_mant_q <= s1_mant_q;
      s2_exp_q <= s1_exp_q;
      s2_turn_product_q <= turn_product;
      s2_turn_left_q <= turn_left;
      s2_turn_zero_q <= turn_zero;
      s2_turn_amount_q <= turn_amount;
      s2_exp2_q <= exp2_signed;
    end
  end

  // STAGE 3: TURNS, SIGNED TURNS, LOG2 ARGUMENT
  logic [TURN_W-1:0] turns;
  logic [TURN_W-1:0] signed_turns;
  logic signed [LOG_T_W-1:0] log_t;

  always_comb begin
    if (s2_turn_zero_q) turns = '0;
    else if (s2_turn_left_q) turns = TURN_W'(s2_turn_product_q << s2_turn_amount_q);
    else turns = TURN_W'(s2_turn_product_q >> s2_turn_amount_q);

    signed_turns = (side2_q.sign ? (~turns + 1'b1) : turns) +
        ((side2_q.func == SFU_COS) ? QUARTER_TURN : '0);
    // m in [1.5, 2) is taken as m / 2 so that log2 never cancels.
    if (s2_mant_q[FRAC_W-1])
      log_t = $signed({2'b0, s2_mant_q[FRAC_W-1:0]}) - (LOG_T_W'(1) << FRAC_W);
    else log_t = $signed({1'b0, s2_mant_q[FRAC_W-1:0], 1'b0});
    // Other functions take a factor of one, so the log2 product passes the polynomial on.
    if (side2_q.func != SFU_LOG2) log_t = LOG_T_W'(1);
  end

  side_t side3_q;
  logic [MANT_W-1:0] s3_mant_q;
  sexp_t s3_exp_q;
  logic [TURN_W-1:0] s3_turns_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // The last fraction bits fall below the table offset.
  logic signed [FIX_W:0] s3_exp2_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [LOG_T_W-1:0] s3_log_t_q;

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      side3_q <= side2_q;
      s3_mant_q <= s2_mant_q;
      s3_exp_q <= s2_exp_q;
      s3_turns_q <= signed_turns;
      s3_exp2_q <= s2_exp2_q;
      s3_log_t_q <= log_t;
    end
  end

  // STAGE 4: TABLE INDEX AND OFFSET
  localparam int unsigned QUADRANT_W = TURN_W - 2;

  logic [2:0] table_select;
  logic [7:0] table_index;
  logic [DX_W-1:0] offset;
  /* verilator lint_off UNUSEDSIGNAL */
  // The peak case replaces the table at a full quarter, and the last bit is below the offset.
  logic [QUADRANT_W:0] reflected;
  /* verilator lint_on UNUSEDSIGNAL */
  logic quadrant_odd;
  logic peak;  // the angle is exactly an odd quarter turn
  sexp_t result_exp;  // exponent of the magnitude's bit 0
  logic result_sign;

  always_comb begin
    quadrant_odd = s3_turns_q[QUADRANT_W];
    reflected = quadrant_odd ? ((QUADRANT_W + 1)'(1) << QUADRANT_W) - {1'b0, s3_turns_q[QUADRANT_W-1:0]} :
        {1'b0, s3_turns_q[QUADRANT_W-1:0]};
    peak = quadrant_odd && (s3_turns_q[QUADRANT_W-1:0] == '0);
    result_sign = 1'b0;
    result_exp = -sexp_t'(COEF_FRAC);
    unique case (side3_q.func)
      SFU_RCP: begin
        table_select = TABLE_RCP;
        table_index = s3_mant_q[FRAC_W-1-:8];
        offset = {s3_mant_q[FRAC_W-9:0], 7'd0};
        result_sign = side3_q.sign;
        result_exp = -sexp_t'(COEF_FRAC) - s3_exp_q;
      end
      SFU_RSQ: begin
        table_select = TABLE_RSQRT;
        table_index = {s3_exp_q[0], s3_mant_q[FRAC_W-1-:7]};
        offset = {s3_mant_q[FRAC_W-8:0], 6'd0};
        result_exp = -sexp_t'(COEF_FRAC) - ((s3_exp_q - sexp_t'(s3_exp_q[0])) >>> 1);
      end
      SFU_EXP2: begin
        table_select = TABLE_EXP2;
        table_index = {1'b0, s3_exp2_q[TURN_W-1-:7]};
        offset = s3_exp2_q[TURN_W-8-:DX_W];
        result_exp = -sexp_t'(COEF_FRAC) + sexp_t'($signed(s3_exp2_q[FIX_W:TURN_W]));
      end
      SFU_LOG2: begin
        table_select = TABLE_LOG2;
        table_index = s3_mant_q[FRAC_W-1-:8];
        offset = {s3_mant_q[FRAC_W-9:0], 7'd0};
        result_exp = -sexp_t'(LOG_FRAC);
      end
      default: begin
        table_select = TABLE_SIN;
        table_index = {1'b0, reflected[QUADRANT_W-1-:7]};
        offset = reflected[QUADRANT_W-8-:DX_W];
        result_sign = s3_turns_q[TURN_W-1];
      end
    endcase
  end

  side_t side4_q;
  logic [2:0] s4_select_q;
  logic [7:0] s4_index_q;
  logic [DX_W-1:0] s4_offset_q;
  logic s4_peak_q;
  sexp_t s4_result_exp_q;
  logic s4_result_sign_q;
  logic signed [LOG_T_W-1:0] s4_log_t_q;
  sexp_t s4_log_exp_q;

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      side4_q <= side3_q;
      s4_select_q <= table_select;
      s4_index_q <= table_index;
      s4_offset_q <= offset;
      s4_peak_q <= peak && (side3_q.func inside {SFU_SIN, SFU_COS});
      s4_result_exp_q <= result_exp;
      s4_result_sign_q <= result_sign;
      s4_log_t_q <= s3_log_t_q;
      s4_log_exp_q <= (side3_q.func == SFU_LOG2) ? s3_exp_q + sexp_t'(s3_mant_q[FRAC_W-1]) : '0;
    end
  end

  // STAGE 5: COEFFICIENT LOOKUP, OFFSET SQUARED
  logic [C0_W-1:0] coef0;
  logic [C1_W-1:0] coef1;
  logic [C2_W-1:0] coef2;

  sct_sfu_table u_table (
      .select_i(s4_select_q),
      .index_i (s4_index_q),
      .c0_o    (coef0),
      .c1_o    (coef1),
      .c2_o    (coef2)
  );

  side_t side5_q;
  logic signed [C0_W-1:0] s5_c0_q;
  logic signed [C1_W-1:0] s5_c1_q;
  logic signed [C2_W-1:0] s5_c2_q;
  logic [DX_W-1:0] s5_offset_q;
  logic [2*DQ_W-1:0] s5_square_q;
  logic s5_peak_q;
  sexp_t s5_result_exp_q;
  logic s5_result_sign_q;
  logic signed [LOG_T_W-1:0] s5_log_t_q;
  sexp_t s5_log_exp_q;

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      side5_q <= side4_q;
      s5_c0_q <= coef0;
      s5_c1_q <= coef1;
      s5_c2_q <= coef2;
      s5_offset_q <= s4_offset_q;
      s5_square_q <= s4_offset_q[DX_W-1-:DQ_W] * s4_offset_q[DX_W-1-:DQ_W];
      s5_peak_q <= s4_peak_q;
      s5_result_exp_q <= s4_result_exp_q;
      s5_result_sign_q <= s4_result_sign_q;
      s5_log_t_q <= s4_log_t_q;
      s5_log_exp_q <= s4_log_exp_q;
    end
  end

  // STAGE 6: PARTIAL PRODUCTS
  // The linear product is taken as four products of coefficient and offset halves and the
  // quadratic one in two halves of the square, all summed in the next stage. Any piece of the
  // offset times the whole 28-bit coefficient left a carry chain too long for the cycle.
  logic signed [C1_HI_W-1:0] c1_high;
  logic [C1_LO_W-1:0] c1_low;
  logic [DX_HI_W-1:0] offset_high;
  logic [DX_LO_W-1:0] offset_low;

  assign c1_high = s5_c1_q[C1_W-1:C1_LO_W];
  assign c1_low = s5_c1_q[C1_LO_W-1:0];
  assign offset_high = s5_offset_q[DX_W-1:DX_LO_W];
  assign offset_low = s5_offset_q[DX_LO_W-1:0];

  side_t side6_q;
  logic signed [C0_W-1:0] s6_c0_q;
  logic signed [C1_HI_W+DX_HI_W:0] s6_linear_high_high_q;  // coefficient half, offset half
  logic signed [C1_HI_W+DX_LO_W:0] s6_linear_high_low_q;
  logic [C1_LO_W+DX_HI_W-1:0] s6_linear_low_high_q;
  logic [C1_LO_W+DX_LO_W-1:0] s6_linear_low_low_q;
  logic signed [C2_W+DQ_LO_W:0] s6_quadratic_high_q;
  logic signed [C2_W+DQ_LO_W:0] s6_quadratic_low_q;
  logic s6_peak_q;
  sexp_t s6_result_exp_q;
  logic s6_result_sign_q;
  logic signed [LOG_T_W-1:0] s6_log_t_q;
  sexp_t s6_log_exp_q;

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      side6_q <= side5_q;
      s6_c0_q <= s5_c0_q;
      s6_linear_high_high_q <= c1_high * $signed({1'b0, offset_high});
      s6_linear_high_low_q <= c1_high * $signed({1'b0, offset_low});
      s6_linear_low_high_q <= c1_low * offset_high;
      s6_linear_low_low_q <= c1_low * offset_low;
      s6_quadratic_high_q <= s5_c2_q * $signed({1'b0, s5_square_q[2*DQ_W-1:DQ_LO_W]});
      s6_quadratic_low_q <= s5_c2_q * $signed({1'b0, s5_square_q[DQ_LO_W-1:0]});
      s6_peak_q <= s5_peak_q;
      s6_result_exp_q <= s5_result_exp_q;
      s6_result_sign_q <= s5_result_sign_q;
      s6_log_t_q <= s5_log_t_q;
      s6_log_exp_q <= s5_log_exp_q;
    end
  end

  // STAGE 7: LINEAR AND QUADRATIC TERMS
  logic signed [ LIN_W-1:0] linear;
  logic signed [QUAD_W-1:0] quadratic;

  always_comb begin
    linear = (LIN_W'(s6_linear_high_high_q) <<< (C1_LO_W + DX_LO_W)) +
        (LIN_W'(s6_linear_high_low_q) <<< C1_LO_W) + (LIN_W'(s6_linear_low_high_q) << DX_LO_W) +
        LIN_W'(s6_linear_low_low_q);
    quadratic = (QUAD_W'(s6_quadratic_high_q) <<< DQ_LO_W) + QUAD_W'(s6_quadratic_low_q);
  end

  side_t side7_q;
  logic signed [C0_W-1:0] s7_c0_q;
  logic signed [C0_W-1:0] s7_linear_q;
  logic signed [C0_W-1:0] s7_quadratic_q;
  logic s7_peak_q;
  sexp_t s7_result_exp_q;
  logic s7_result_sign_q;
  logic signed [LOG_T_W-1:0] s7_log_t_q;
  sexp_t s7_log_exp_q;

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      side7_q <= side6_q;
      s7_c0_q <= s6_c0_q;
      s7_linear_q <= C0_W'(linear >>> DX_W);
      s7_quadratic_q <= C0_W'(quadratic >>> (2 * DQ_W));
      s7_peak_q <= s6_peak_q;
      s7_result_exp_q <= s6_result_exp_q;
      s7_result_sign_q <= s6_result_sign_q;
      s7_log_t_q <= s6_log_t_q;
      s7_log_exp_q <= s6_log_exp_q;
    end
  end

  // STAGE 8: POLYNOMIAL SUM
  logic signed [C0_W-1:0] poly;

  always_comb begin
    poly = s7_c0_q + s7_linear_q + s7_quadratic_q;
    if (s7_peak_q) poly = C0_W'(1) << COEF_FRAC;
  end

  side_t side8_q;
  logic signed [C0_W-1:0] s8_poly_q;
  sexp_t s8_result_exp_q;
  logic s8_result_sign_q;
  logic signed [LOG_T_W-1:0] s8_log_t_q;
  sexp_t s8_log_exp_q;

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      side8_q <= side7_q;
      s8_poly_q <= poly;
      s8_result_exp_q <= s7_result_exp_q;
      s8_result_sign_q <= s7_result_sign_q;
      s8_log_t_q <= s7_log_t_q;
      s8_log_exp_q <= s7_log_exp_q;
    end
  end

  // STAGE 9: LOG2 PARTIAL PRODUCTS
  // The polynomial is taken in three pieces and the argument in two halves, so that no product
  // holds a carry chain much longer than 24 bits. A whole 25-bit argument times a polynomial
  // piece left too little of the cycle. The products are summed over the next two stages.
  localparam int unsigned LOG_T_LO_W = 13;  // argument bits of the low log2 products
  localparam int unsigned LOG_T_HI_W = LOG_T_W - LOG_T_LO_W;
  localparam int unsigned POLY_HI_W = C0_W - 2 * POLY_PIECE_W;
  localparam int unsigned LOG_PART_W = LOG_T_W + POLY_PIECE_W + 1;
  localparam int unsigned LOG_LOW_SUM_W = LOG_PART_W + POLY_PIECE_W;

  logic signed [LOG_T_HI_W-1:0] log_t_high;
  logic [LOG_T_LO_W-1:0] log_t_low;
  logic signed [POLY_HI_W-1:0] poly_high;
  logic [POLY_PIECE_W-1:0] poly_middle;
  logic [POLY_PIECE_W-1:0] poly_low;

  assign log_t_high = s8_log_t_q[LOG_T_W-1:LOG_T_LO_W];
  assign log_t_low = s8_log_t_q[LOG_T_LO_W-1:0];
  assign poly_high = s8_poly_q[C0_W-1:2*POLY_PIECE_W];
  assign poly_middle = s8_poly_q[2*POLY_PIECE_W-1:POLY_PIECE_W];
  assign poly_low = s8_poly_q[POLY_PIECE_W-1:0];

  side_t side9_q;
  logic signed [LOG_T_HI_W+POLY_HI_W-1:0] s9_high_high_q;  // argument half, polynomial piece
  logic signed [LOG_T_LO_W+POLY_HI_W:0] s9_low_high_q;
  logic signed [LOG_T_HI_W+POLY_PIECE_W:0] s9_high_middle_q;
  logic [LOG_T_LO_W+POLY_PIECE_W-1:0] s9_low_middle_q;
  logic signed [LOG_T_HI_W+POLY_PIECE_W:0] s9_high_low_q;
  logic [LOG_T_LO_W+POLY_PIECE_W-1:0] s9_low_low_q;
  sexp_t s9_log_exp_q;
  sexp_t s9_result_exp_q;
  logic s9_result_sign_q;

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      side9_q <= side8_q;
      s9_high_high_q <= log_t_high * poly_high;
      s9_low_high_q <= $signed({1'b0, log_t_low}) * poly_high;
      s9_high_middle_q <= log_t_high * $signed({1'b0, poly_middle});
      s9_low_middle_q <= log_t_low * poly_middle;
      s9_high_low_q <= log_t_high * $signed({1'b0, poly_low});
      s9_low_low_q <= log_t_low * poly_low;
      s9_log_exp_q <= s8_log_exp_q;
      s9_result_exp_q <= s8_result_exp_q;
      s9_result_sign_q <= s8_result_sign_q;
    end
  end

  // STAGE 10: LOG2 PRODUCTS BY POLYNOMIAL PIECE
  side_t side10_q;
  logic signed [LOG_PART_W-1:0] s10_high_q;
  logic signed [LOG_LOW_SUM_W-1:0] s10_low_sum_q;
  sexp_t s10_log_exp_q;
  sexp_t s10_result_exp_q;
  logic s10_result_sign_q;

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      side10_q <= side9_q;
      s10_high_q <= (LOG_PART_W'(s9_high_high_q) <<< LOG_T_LO_W) + LOG_PART_W'(s9_low_high_q);
      s10_low_sum_q <= (LOG_LOW_SUM_W'(s9_high_middle_q) <<< (LOG_T_LO_W + POLY_PIECE_W)) +
          (LOG_LOW_SUM_W'(s9_low_middle_q) << POLY_PIECE_W) +
          (LOG_LOW_SUM_W'(s9_high_low_q) <<< LOG_T_LO_W) + LOG_LOW_SUM_W'(s9_low_low_q);
      s10_log_exp_q <= s9_log_exp_q;
      s10_result_exp_q <= s9_result_exp_q;
      s10_result_sign_q <= s9_result_sign_q;
    end
  end

  // STAGE 11: LOG2 PRODUCT AND EXPONENT ADDED
  side_t side11_q;
  logic signed [MAG_W-1:0] s11_value_q;
  sexp_t s11_result_exp_q;
  logic s11_result_sign_q;

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      side11_q <= side10_q;
      s11_value_q <= (MAG_W'(s10_high_q) <<< (2 * POLY_PIECE_W)) + MAG_W'(s10_low_sum_q) +
          (MAG_W'(s10_log_exp_q) << LOG_FRAC);
      s11_result_exp_q <= s10_result_exp_q;
      s11_result_sign_q <= s10_result_sign_q;
    end
  end

  // STAGE 12: MAGNITUDE
  side_t side12_q;
  logic [MAG_W-1:0] s12_magnitude_q;
  sexp_t s12_result_exp_q;
  logic s12_result_sign_q;

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      side12_q <= side11_q;
      s12_magnitude_q <= s11_value_q[MAG_W-1] ? MAG_W'(-s11_value_q) : MAG_W'(s11_value_q);
      s12_result_exp_q <= s11_result_exp_q;
      s12_result_sign_q <= (side11_q.func == SFU_LOG2) ? s11_value_q[MAG_W-1] : s11_result_sign_q;
    end
  end

  // STAGE 13: NORMALIZE
  // The exponent is finished in the next stage, so the shift count is not also subtracted here.
  // The sticky bit does not wait for the shift. A bit falls below the kept significand when a
  // set bit stands at least SIG_W places above it.
  localparam int signed PACK_BIAS = MAG_W - 1 + BIAS;
  localparam int unsigned LOST_W = MAG_W - SIG_W;

  logic [ LZC_W-1:0] mag_zeros;
  logic [ SIG_W-1:0] mag_top;
  logic [LOST_W-1:0] covered;  // bit i: a bit at or above i + SIG_W is set

  assign mag_zeros = lead_zeros64(s12_magnitude_q);
  assign mag_top   = SIG_W'((s12_magnitude_q << mag_zeros) >> LOST_W);

  always_comb begin
    for (int i = 0; i < LOST_W; i++) covered[i] = |(s12_magnitude_q >> (i + SIG_W));
  end

  side_t side13_q;
  logic [SIG_W-1:0] s13_sig_q;
  logic s13_sticky_q;
  logic s13_zero_q;
  sexp_t s13_exp_base_q;  // biased exponent before the shift count
  logic [LZC_W-1:0] s13_zeros_q;
  logic s13_sign_q;

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      side13_q <= side12_q;
      s13_sig_q <= mag_top;
      s13_sticky_q <= (s12_magnitude_q[LOST_W-1:0] & covered) != '0;
      s13_zero_q <= s12_magnitude_q == '0;
      s13_exp_base_q <= s12_result_exp_q + sexp_t'(PACK_BIAS);
      s13_zeros_q <= mag_zeros;
      s13_sign_q <= s12_result_sign_q;
    end
  end

  // STAGE 14: DENORMALIZE, ROUNDING DECISION
  // The approximate functions round to nearest even and raise no flags.
  sexp_t biased;
  denorm_t denormal;
  logic up;

  always_comb begin
    biased = s13_exp_base_q - sexp_t'({1'b0, s13_zeros_q});
    denormal = denormalize(biased, s13_sig_q, s13_sticky_q);
    up = round_up(RM_RNE, s13_sign_q, denormal.sig[SIG_LSB], denormal.sig[SIG_LSB-1],
                  denormal.sticky);
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // Only the special result is still needed here.
  side_t side14_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [EXP_FIELD_W+FRAC_W-1:0] s14_unrounded_q;
  logic s14_up_q;
  logic s14_zero_q;
  logic s14_sign_q;

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      side14_q <= side13_q;
      s14_unrounded_q <= {denormal.exp_field, denormal.sig[SIG_W-2:SIG_LSB]};
      s14_up_q <= up;
      s14_zero_q <= s13_zero_q;
      s14_sign_q <= s13_sign_q;
    end
  end

  // STAGE 15: ROUND AND PACK
  logic [EXP_FIELD_W+FRAC_W-1:0] rounded;
  word_t final_result;

  always_comb begin
    rounded = s14_unrounded_q + (EXP_FIELD_W + FRAC_W)'(s14_up_q);
    if (side14_q.special_valid) final_result = side14_q.special;
    else if (s14_zero_q) final_result = {s14_sign_q, 31'd0};
    else if (rounded[EXP_FIELD_W+FRAC_W-1:FRAC_W] >= EXP_FIELD_W'(EXP_MAX))
      final_result = overflow_value(RM_RNE, s14_sign_q);
    else final_result = {s14_sign_q, rounded[EXP_W+FRAC_W-1:0]};
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) result_o <= final_result;
  end

endmodule
