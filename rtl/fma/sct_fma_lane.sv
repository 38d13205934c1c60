// One lane of the FMA pipe, five stages from operands to rounded result.
module sct_fma_lane
  import sct_pkg::*;
  import sct_fp_pkg::*;
(
    input  logic             clk_i,
    input  logic             advance_i,
    input  fma_func_e        func_i,
    input  fma_route_t       route_i,
    input  logic       [2:0] rm_i,
    input  word_t            a_i,
    input  word_t            b_i,
    input  word_t            c_i,
    output word_t            result_o,
    output logic       [4:0] flags_o
);

  // The sum field holds a sticky bit, two guard bits, the 48-bit product at
  // [50:3], a two-bit gap and the unshifted addend at [76:53], plus a carry.
  localparam int unsigned FIELD_W = 78;
  localparam int unsigned PROD_W = 2 * MANT_W;
  localparam int unsigned PROD_LSB = 3;
  localparam int unsigned ADD_LSB = 53;
  localparam int unsigned ALIGN_W = MANT_W + ADD_LSB + MANT_W;  // addend plus every shifted-out bit
  localparam int unsigned SHIFT_W = 7;
  localparam int unsigned SHIFT_MAX = 127;
  localparam int unsigned SHIFT_LOST = ADD_LSB + MANT_W;  // shifts at or past this lose the addend
  localparam int unsigned HALF_MANT_W = MANT_W / 2;
  localparam int unsigned LZC_W = 7;
  localparam int unsigned SEXP_W = 12;
  localparam int unsigned REXP_W = 10;
  localparam int unsigned INT_W = 32;

  // Exponent of field bit 3 is EF; these offsets tie it to the biased result.
  localparam int signed PROD_EXP_OFFSET = 2 * BIAS + 2 * FRAC_W;  // 300
  localparam int signed ADD_EXP_OFFSET = BIAS + FRAC_W;  // 150
  localparam int signed ALIGN_OFFSET = ADD_LSB - PROD_LSB;  // 50
  localparam int signed NORM_LIMIT_OFFSET = 200;
  localparam int signed CVT_SHIFT_OFFSET = 200;
  localparam logic [EXP_W-1:0] CVT_EXP_OVERFLOW = 8'd159;

  typedef enum logic [1:0] {
    KIND_FMA   = 2'd0,  // product plus addend
    KIND_ITOF  = 2'd1,  // integer to float
    KIND_FTOI  = 2'd2,  // float to integer
    KIND_FIXED = 2'd3   // result known after the first stage
  } kind_e;

  typedef logic signed [SEXP_W-1:0] sexp_t;

  function automatic logic [LZC_W-1:0] lead_zeros(input logic [FIELD_W-1:0] value);
    logic [2**LZC_W-1:0] found;  // a one in the node's span, node j of a level in slot j
    logic [LZC_W-1:0] count[2**LZC_W];  // zeros above that one
    found = {value, (2 ** LZC_W - FIELD_W)'(0)};
    for (int i = 0; i < 2 ** LZC_W; i++) count[i] = '0;
    for (int level = 0; level < LZC_W; level++) begin
      for (int j = 0; j < 2 ** (LZC_W - 1 - level); j++) begin
        count[j] = found[2*j+1] ? count[2*j+1] : (count[2*j] | LZC_W'(1 << level));
        found[j] = found[2*j+1] || found[2*j];
      end
    end
    return found[0] ? count[0] : LZC_W'(FIELD_W);
  endfunction

  // STAGE 1: UNPACK, PARTIAL PRODUCTS, ALIGNMENT AMOUNT, SIMPLE OPERATIONS
  logic negate_product;
  logic negate_addend;
  word_t mul_a;
  word_t mul_b;
  word_t add_c;
  fp_class_t class_a;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only some classes of the routed operands matter.
  fp_class_t class_b;
  fp_class_t class_ma;
  fp_class_t class_mb;
  fp_class_t class_ac;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [MANT_W-1:0] mant_a;
  logic [MANT_W-1:0] mant_b;
  logic [MANT_W-1:0] mant_c;
  sexp_t prod_exp;
  sexp_t add_exp;
  sexp_t shift_raw;
  sexp_t cvt_shift;
  logic prod_zero;
  logic add_zero;
  logic sign_prod;
  logic sign_add;

  // The staging register decodes the routing. Functions outside the multiply-add groups take rs1
  // as the addend, because conversions to integer align it through the addend shifter.
  always_comb begin
    negate_product = func_i inside {FMA_FNMSUB, FMA_FNMADD};
    negate_addend = func_i inside {FMA_FMSUB, FMA_FNMADD, FMA_FSUB};

    mul_a = a_i & {32{route_i.mul_a}};
    mul_b = (b_i & {32{route_i.mul_b}}) | (ONE_BITS & {32{route_i.mul_one}});
    add_c = (a_i & {32{route_i.add_a}}) | (b_i & {32{route_i.add_b}}) | (c_i & {32{route_i.add_c}});
  end

  assign class_a = classify(a_i);
  assign class_b = classify(b_i);
  assign class_ma = classify(mul_a);
  assign class_mb = classify(mul_b);
  assign class_ac = classify(add_c);
  assign mant_a = mantissa(mul_a);
  assign mant_b = mantissa(mul_b);
  assign mant_c = mantissa(add_c);
  assign prod_zero = class_ma.zero || class_mb.zero;
  assign add_zero = class_ac.zero;
  assign sign_prod = mul_a[31] ^ mul_b[31] ^ negate_product;
  // A product alone keeps its own sign when it is an exact zero.
  assign sign_add = (func_i == FMA_FMUL) ? sign_prod : (add_c[31] ^ negate_addend);

  assign prod_exp = sexp_t'(exponent(mul_a)) + sexp_t'(exponent(mul_b)) - sexp_t'(PROD_EXP_OFFSET);
  assign add_exp = sexp_t'(exponent(add_c)) - sexp_t'(ADD_EXP_OFFSET);
  assign shift_raw = sexp_t'(ALIGN_OFFSET) + prod_exp - add_exp;
  assign cvt_shift = sexp_t'(CVT_SHIFT_OFFSET) - sexp_t'(exponent(a_i));

  // Special operands of the fused group
  logic prod_inf;
  logic prod_nan;
  logic nan_in;
  logic snan_in;
  logic invalid_fma;
  logic [31:0] special_fma;
  logic special_fma_valid;

  always_comb begin
    prod_inf = class_ma.infinity || class_mb.infinity;
    prod_nan = class_ma.snan || class_ma.qnan || class_mb.snan || class_mb.qnan;
    nan_in = class_ma.snan || class_ma.qnan || class_mb.snan || class_mb.qnan ||
        class_ac.snan || class_ac.qnan;
    snan_in = class_ma.snan || class_mb.snan || class_ac.snan;
    invalid_fma = snan_in || (prod_inf && prod_zero) ||
        (prod_inf && !prod_nan && class_ac.infinity && (sign_prod != sign_add));
    special_fma_valid = 1'b1;
    if (invalid_fma || nan_in) special_fma = CANONICAL_NAN;
    else if (prod_inf) special_fma = {sign_prod, INF_BITS[30:0]};
    else if (class_ac.infinity) special_fma = {sign_add, INF_BITS[30:0]};
    else begin
      special_fma = '0;
      special_fma_valid = 1'b0;
    end
  end

  // Compares, min and max
  logic a_nan;
  logic b_nan;
  logic both_zero;
  logic mag_less;
  logic mag_equal;
  logic less_ordered;  // a < b with -0 below +0
  logic flt_result;
  logic feq_result;
  word_t minmax_result;
  logic [9:0] class_mask;

  always_comb begin
    a_nan = class_a.snan || class_a.qnan;
    b_nan = class_b.snan || class_b.qnan;
    both_zero = class_a.zero && class_b.zero;
    mag_less = a_i[30:0] < b_i[30:0];
    mag_equal = a_i[30:0] == b_i[30:0];
    if (a_i[31] != b_i[31]) less_ordered = a_i[31];
    else if (a_i[31]) less_ordered = !mag_less && !mag_equal;
    else less_ordered = mag_less;
    feq_result = !a_nan && !b_nan && ((a_i == b_i) || both_zero);
    flt_result = !a_nan && !b_nan && less_ordered && !both_zero;

    if (a_nan && b_nan) minmax_result = CANONICAL_NAN;
    else if (a_nan) minmax_result = b_i;
    else if (b_nan) minmax_result = a_i;
    else if ((func_i == FMA_FMIN) == less_ordered) minmax_result = a_i;
    else minmax_result = b_i;

    class_mask = {
      class_a.qnan,
      class_a.snan,
      !a_i[31] && class_a.infinity,
      !a_i[31] && class_a.normal,
      !a_i[31] && class_a.subnormal,
      !a_i[31] && class_a.zero,
      a_i[31] && class_a.zero,
      a_i[31] && class_a.subnormal,
      a_i[31] && class_a.normal,
      a_i[31] && class_a.infinity
    };
  end

  // First-stage result selection
  kind_e kind;
  word_t fixed_result;
  logic [4:0] fixed_flags;
  logic int_negative;
  word_t int_magnitude;

  always_comb begin
    kind = KIND_FIXED;
    fixed_result = '0;
    fixed_flags = '0;
    int_negative = (func_i == FMA_FCVT_SW) && a_i[31];
    int_magnitude = int_negative ? (~a_i + 32'd1) : a_i;
    unique case (func_i)
      FMA_FMADD, FMA_FMSUB, FMA_FNMSUB, FMA_FNMADD, FMA_FADD, FMA_FSUB, FMA_FMUL: begin
        kind = special_fma_valid ? KIND_FIXED : KIND_FMA;
        fixed_result = special_fma;
        fixed_flags[FLAG_NV] = invalid_fma;
      end
      FMA_FSGNJ: fixed_result = {b_i[31], a_i[30:0]};
      FMA_FSGNJN: fixed_result = {!b_i[31], a_i[30:0]};
      FMA_FSGNJX: fixed_result = {a_i[31] ^ b_i[31], a_i[30:0]};
      FMA_FMIN, FMA_FMAX: begin
        fixed_result = minmax_result;
        fixed_flags[FLAG_NV] = class_a.snan || class_b.snan;
      end
      FMA_FCVT_WS, FMA_FCVT_WUS: kind = KIND_FTOI;
      FMA_FCVT_SW, FMA_FCVT_SWU: kind = KIND_ITOF;
      FMA_FMV_XW, FMA_FMV_WX: fixed_result = a_i;
      FMA_FEQ: begin
        fixed_result = {31'd0, feq_result};
        fixed_flags[FLAG_NV] = class_a.snan || class_b.snan;
      end
      FMA_FLT: begin
        fixed_result = {31'd0, flt_result};
        fixed_flags[FLAG_NV] = a_nan || b_nan;
      end
      FMA_FLE: begin
        fixed_result = {31'd0, flt_result || feq_result};
        fixed_flags[FLAG_NV] = a_nan || b_nan;
      end
      FMA_FCLASS: fixed_result = {22'd0, class_mask};
      default: ;
    endcase
  end

  // Alignment amount and exponent of the product position
  logic [SHIFT_W-1:0] align_shift;
  logic align_lost;
  sexp_t field_exp;

  always_comb begin
    align_shift = '0;
    align_lost  = 1'b0;
    field_exp   = prod_exp;
    if (kind == KIND_FTOI) begin
      // The integer's unit lands at field bit 3, so EF is zero.
      field_exp   = '0;
      align_lost  = cvt_shift >= sexp_t'(SHIFT_LOST);
      align_shift = (cvt_shift > sexp_t'(SHIFT_MAX)) ? SHIFT_W'(SHIFT_MAX) : SHIFT_W'(cvt_shift);
    end else if (kind == KIND_ITOF) begin
      // The integer enters the adder as a product row, so the addend is shifted out.
      field_exp   = '0;
      align_shift = SHIFT_W'(SHIFT_MAX);
    end else if (prod_zero || (!add_zero && shift_raw < 0)) begin
      // The product is below the addend's last guard bit or absent.
      field_exp = add_exp - sexp_t'(ALIGN_OFFSET);
    end else if (!add_zero) begin
      align_lost  = shift_raw >= sexp_t'(SHIFT_LOST);
      align_shift = (shift_raw > sexp_t'(SHIFT_MAX)) ? SHIFT_W'(SHIFT_MAX) : SHIFT_W'(shift_raw);
    end
  end

  // Partial products
  // The products are written as rows of AND gates that are added up, so that synthesis does not
  // recode an operand into radix-4 digits on the path from the staging register.
  logic [MANT_W+HALF_MANT_W-1:0] part_low;
  logic [MANT_W+HALF_MANT_W-1:0] part_high;

  always_comb begin
    part_low  = '0;
    part_high = '0;
    for (int i = 0; i < HALF_MANT_W; i++) begin
      part_low += (MANT_W + HALF_MANT_W)'(mant_a & {MANT_W{mant_b[i]}}) << i;
      part_high += (MANT_W + HALF_MANT_W)'(mant_a & {MANT_W{mant_b[HALF_MANT_W+i]}}) << i;
    end
  end

  logic [MANT_W+HALF_MANT_W-1:0] s1_part_low_q;
  logic [MANT_W+HALF_MANT_W-1:0] s1_part_high_q;
  logic [MANT_W-1:0] s1_mant_c_q;
  logic [SHIFT_W-1:0] s1_shift_q;
  logic s1_lost_q;
  sexp_t s1_field_exp_q;
  logic s1_sign_prod_q;
  logic s1_sign_add_q;
  kind_e s1_kind_q;
  logic [2:0] s1_rm_q;
  word_t s1_fixed_q;
  logic [4:0] s1_fixed_flags_q;
  logic s1_int_negative_q;
  word_t s1_int_q;
  logic s1_unsigned_q;
  logic s1_nan_q;
  logic s1_int_overflow_q;

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      s1_part_low_q <= part_low;
      s1_part_high_q <= part_high;
      s1_mant_c_q <= mant_c;
      s1_shift_q <= align_shift;
      s1_lost_q <= align_lost;
      s1_field_exp_q <= field_exp;
      s1_sign_prod_q <= (kind == KIND_ITOF) ? 1'b0 : sign_prod;
      s1_sign_add_q <= (kind == KIND_ITOF) ? 1'b0 : sign_add;
      s1_kind_q <= kind;
      s1_rm_q <= rm_i;
      s1_fixed_q <= fixed_result;
      s1_fixed_flags_q <= fixed_flags;
      s1_int_negative_q <= (kind == KIND_FTOI) ? a_i[31] : int_negative;
      s1_int_q <= int_magnitude;
      s1_unsigned_q <= func_i == FMA_FCVT_WUS;
      s1_nan_q <= class_a.snan || class_a.qnan;
      s1_int_overflow_q <= a_i[30:23] >= CVT_EXP_OVERFLOW;
    end
  end

  // STAGE 2: ALIGN THE ADDEND, CARRY-SAVE SUM, LOW PART OF THE ADD
  // The add is split in three parts: the low part is added here, the middle part (the rest
  // of the product's reach) is kept as sum and carry rows, and above it only the addend
  // remains, which stage 3 increments.
  localparam int unsigned LOW_W = 19;
  localparam int unsigned SAVE_W = PROD_LSB + PROD_W + 1;  // the product and its carry out
  localparam int unsigned MID_W = SAVE_W - LOW_W;
  localparam int unsigned HIGH_W = FIELD_W - SAVE_W;

  logic subtract;
  logic [ALIGN_W-1:0] aligned_wide;
  logic [FIELD_W-1:0] addend_field;
  logic int_up;
  logic [SAVE_W-1:0] row_low;
  logic [SAVE_W-1:0] row_high;
  logic [FIELD_W-1:0] row_addend;
  logic [SAVE_W-1:0] save_sum;
  logic [SAVE_W-1:0] save_carry;
  logic [LOW_W:0] low_sum;

  // A conversion to integer always adds, whatever the sign of its operand.
  assign subtract = (s1_sign_prod_q != s1_sign_add_q) && (s1_kind_q != KIND_FTOI);
  assign aligned_wide = {s1_mant_c_q, (ALIGN_W - MANT_W)'(0)} >> s1_shift_q;

  always_comb begin
    addend_field = '0;
    addend_field[ADD_LSB+MANT_W-1:1] = aligned_wide[ALIGN_W-1-:(ADD_LSB+MANT_W-1)];
    addend_field[0] = (|aligned_wide[ALIGN_W-ADD_LSB-MANT_W:0]) ||
        (s1_lost_q && (s1_mant_c_q != '0));

    int_up = round_up(
      s1_rm_q,
      s1_int_negative_q,
      addend_field[PROD_LSB],
      addend_field[PROD_LSB-1],
      |addend_field[PROD_LSB-2:0]
    );

    // Partial product rows, with the integer conversions' operands in the empty high row
    row_low = SAVE_W'(s1_part_low_q) << PROD_LSB;
    row_high = SAVE_W'(s1_part_high_q) << (PROD_LSB + HALF_MANT_W);
    if (s1_kind_q == KIND_ITOF) row_high = SAVE_W'(s1_int_q) << PROD_LSB;
    if (s1_kind_q == KIND_FTOI) row_high[PROD_LSB] = int_up;
    row_addend = subtract ? ~addend_field : addend_field;

    save_sum = row_low ^ row_high ^ row_addend[SAVE_W-1:0];
    save_carry = ((row_low & row_high) | (row_low & row_addend[SAVE_W-1:0]) |
        (row_high & row_addend[SAVE_W-1:0])) << 1;
    low_sum = (LOW_W + 1)'(save_sum[LOW_W-1:0]) + (LOW_W + 1)'(save_carry[LOW_W-1:0]);
  end

  logic [LOW_W-1:0] s2_low_q;
  logic s2_low_carry_q;
  logic [MID_W-1:0] s2_mid_sum_q;
  logic [MID_W-1:0] s2_mid_carry_q;
  logic [HIGH_W-1:0] s2_high_q;
  logic s2_subtract_q;
  logic s2_int_inexact_q;
  sexp_t s2_field_exp_q;
  logic s2_sign_prod_q;
  logic s2_sign_add_q;
  kind_e s2_kind_q;
  logic [2:0] s2_rm_q;
  word_t s2_fixed_q;
  logic [4:0] s2_fixed_flags_q;
  logic s2_int_negative_q;
  logic s2_unsigned_q;
  logic s2_nan_q;
  logic s2_int_overflow_q;

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      s2_low_q <= low_sum[LOW_W-1:0];
      s2_low_carry_q <= low_sum[LOW_W];
      s2_mid_sum_q <= save_sum[SAVE_W-1:LOW_W];
      s2_mid_carry_q <= save_carry[SAVE_W-1:LOW_W];
      s2_high_q <= row_addend[FIELD_W-1:SAVE_W];
      s2_subtract_q <= subtract;
      s2_int_inexact_q <= |addend_field[PROD_LSB-1:0];
      s2_field_exp_q <= s1_field_exp_q;
      s2_sign_prod_q <= s1_sign_prod_q;
      s2_sign_add_q <= s1_sign_add_q;
      s2_kind_q <= s1_kind_q;
      s2_rm_q <= s1_rm_q;
      s2_fixed_q <= s1_fixed_q;
      s2_fixed_flags_q <= s1_fixed_flags_q;
      s2_int_negative_q <= s1_int_negative_q;
      s2_unsigned_q <= s1_unsigned_q;
      s2_nan_q <= s1_nan_q;
      s2_int_overflow_q <= s1_int_overflow_q;
    end
  end

  // STAGE 3: CARRY-SELECT ADD OF THE MIDDLE AND HIGH PARTS
  // A subtraction adds the inverted addend, so sum is P - A - 1 and its carry out shows P > A.
  // The result is then sum + 1, and otherwise ~sum, which is A - P, so no second subtractor is
  // needed. P = A gives ~sum = 0, and the zero takes its sign from the rounding mode later.
  localparam int unsigned TREE_LEVELS = $clog2(MID_W);

  logic [LOW_W:0] low_next;
  logic [MID_W-1:0] mid_plain;
  logic [MID_W-1:0] mid_next;
  logic [HIGH_W-1:0] high_next;
  logic [MID_W-1:0] group_generate;
  logic [MID_W-1:0] group_propagate;
  logic carry_low_next;
  logic carry_mid;
  logic [FIELD_W-1:0] sum;
  logic [SAVE_W-1:0] sum_next;  // low and middle parts of sum + 1
  logic prod_larger;  // P > A when subtracting
  logic [FIELD_W-1:0] magnitude;
  logic sign_result;

  always_comb begin
    low_next = (LOW_W + 1)'(s2_low_q) + (LOW_W + 1)'(1);
    mid_plain = s2_mid_sum_q + s2_mid_carry_q;
    mid_next = s2_mid_sum_q + s2_mid_carry_q + MID_W'(1);
    high_next = s2_high_q + HIGH_W'(1);

    // Middle carry out by a tree, so that the choice of result does not wait for the sums
    group_generate = s2_mid_sum_q & s2_mid_carry_q;
    group_propagate = s2_mid_sum_q | s2_mid_carry_q;
    for (int level = 0; level < TREE_LEVELS; level++) begin
      for (int i = 0; i + (1 << level) < MID_W; i += 2 << level) begin
        group_generate[i] = group_generate[i+(1<<level)] ||
            (group_propagate[i+(1<<level)] && group_generate[i]);
        group_propagate[i] = group_propagate[i+(1<<level)] && group_propagate[i];
      end
    end

    // The low part's own carry and its all-ones case never occur together.
    carry_low_next = s2_low_carry_q || low_next[LOW_W];
    carry_mid = group_generate[0] || (group_propagate[0] && s2_low_carry_q);

    sum = {carry_mid ? high_next : s2_high_q, s2_low_carry_q ? mid_next : mid_plain, s2_low_q};
    sum_next = {carry_low_next ? mid_next : mid_plain, low_next[LOW_W-1:0]};
    prod_larger = carry_mid && (&s2_high_q);

    if (!s2_subtract_q) begin
      magnitude   = sum;
      sign_result = (s2_kind_q == KIND_ITOF) ? s2_int_negative_q : s2_sign_prod_q;
    end else if (prod_larger) begin
      // P > A needs the middle part's carry out of sum, so sum + 1 keeps the high part of sum.
      magnitude   = {sum[FIELD_W-1:SAVE_W], sum_next};
      sign_result = s2_sign_prod_q;
    end else begin
      magnitude   = ~sum;
      sign_result = s2_sign_add_q;
    end
  end

  logic [FIELD_W-1:0] s3_magnitude_q;
  sexp_t s3_field_exp_q;
  logic s3_sign_q;
  logic s3_zero_sign_q;
  kind_e s3_kind_q;
  logic [2:0] s3_rm_q;
  word_t s3_fixed_q;
  logic [4:0] s3_fixed_flags_q;
  logic s3_int_negative_q;
  logic [INT_W:0] s3_int_rounded_q;
  logic s3_int_inexact_q;
  logic s3_unsigned_q;
  logic s3_nan_q;
  logic s3_int_overflow_q;

  // A conversion to integer adds its rounding increment at the integer's unit, so its
  // rounded value is the plain sum there.
  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      s3_magnitude_q <= magnitude;
      s3_field_exp_q <= s2_field_exp_q;
      s3_sign_q <= sign_result;
      s3_zero_sign_q <= (s2_sign_prod_q == s2_sign_add_q) ? s2_sign_prod_q : (s2_rm_q == RM_RDN);
      s3_kind_q <= s2_kind_q;
      s3_rm_q <= s2_rm_q;
      s3_fixed_q <= s2_fixed_q;
      s3_fixed_flags_q <= s2_fixed_flags_q;
      s3_int_negative_q <= s2_int_negative_q;
      s3_int_rounded_q <= sum[PROD_LSB+:INT_W+1];
      s3_int_inexact_q <= s2_int_inexact_q;
      s3_unsigned_q <= s2_unsigned_q;
      s3_nan_q <= s2_nan_q;
      s3_int_overflow_q <= s2_int_overflow_q;
    end
  end

  // STAGE 4: NORMALIZE, SATURATE THE INTEGER CONVERSION
  logic [LZC_W-1:0] zeros;
  sexp_t norm_limit;
  logic underflow_deep;
  logic [LZC_W-1:0] norm_shift;
  logic [FIELD_W-1:0] normalized;
  logic normalized_top;
  /* verilator lint_off UNUSEDSIGNAL */
  // A normal result has a positive exponent below 2^10.
  sexp_t exp_unclamped;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    zeros = lead_zeros(s3_magnitude_q);
    norm_limit = s3_field_exp_q + sexp_t'(NORM_LIMIT_OFFSET);
    underflow_deep = norm_limit < 0;
    if (underflow_deep) norm_shift = '0;
    else if (norm_limit < sexp_t'(zeros)) norm_shift = LZC_W'(norm_limit);
    else norm_shift = zeros;
    normalized = s3_magnitude_q << norm_shift;

    // The leading bit and exponent come from the count, not from the shifted field, so the
    // exponent does not wait for the shifter.
    normalized_top = underflow_deep ? s3_magnitude_q[FIELD_W-1] :
        (s3_magnitude_q != '0) && (norm_limit >= sexp_t'(zeros));
    exp_unclamped = underflow_deep ? norm_limit + 1 : norm_limit + 1 - sexp_t'(zeros);
  end

  localparam logic [INT_W:0] INT_MAX_MAG = 33'h0_7FFF_FFFF;
  localparam logic [INT_W:0] INT_MIN_MAG = 33'h0_8000_0000;

  word_t int_result;
  logic [4:0] int_flags;
  logic int_invalid;
  word_t int_saturated;

  always_comb begin
    if (s3_unsigned_q) begin
      int_invalid = s3_nan_q || s3_int_overflow_q || (!s3_int_negative_q && s3_int_rounded_q[INT_W])
          || (s3_int_negative_q && (s3_int_rounded_q != '0));
      int_saturated = (s3_nan_q || !s3_int_negative_q) ? 32'hFFFF_FFFF : 32'h0000_0000;
    end else begin
      int_invalid = s3_nan_q || s3_int_overflow_q ||
          (!s3_int_negative_q && (s3_int_rounded_q > INT_MAX_MAG)) ||
          (s3_int_negative_q && (s3_int_rounded_q > INT_MIN_MAG));
      int_saturated = (s3_nan_q || !s3_int_negative_q) ? 32'h7FFF_FFFF : 32'h8000_0000;
    end
    int_flags = '0;
    if (int_invalid) begin
      int_result = int_saturated;
      int_flags[FLAG_NV] = 1'b1;
    end else begin
      int_result = s3_int_negative_q ? (~s3_int_rounded_q[INT_W-1:0] + 32'd1) :
          s3_int_rounded_q[INT_W-1:0];
      int_flags[FLAG_NX] = s3_int_inexact_q;
    end
  end

  logic [FIELD_W-1:0] s4_normalized_q;
  logic [REXP_W-1:0] s4_exp_q;
  logic s4_deep_q;
  logic s4_zero_q;
  logic s4_sign_q;
  logic s4_fixed_valid_q;
  logic [2:0] s4_rm_q;
  word_t s4_fixed_q;
  logic [4:0] s4_fixed_flags_q;

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      s4_normalized_q <= normalized;
      s4_exp_q <= normalized_top ? REXP_W'(exp_unclamped) : '0;
      s4_deep_q <= underflow_deep;
      s4_zero_q <= s3_magnitude_q == '0;
      s4_sign_q <= (s3_magnitude_q == '0) ? s3_zero_sign_q : s3_sign_q;
      s4_fixed_valid_q <= s3_kind_q inside {KIND_FIXED, KIND_FTOI};
      s4_rm_q <= s3_rm_q;
      s4_fixed_q <= (s3_kind_q == KIND_FTOI) ? int_result : s3_fixed_q;
      s4_fixed_flags_q <= (s3_kind_q == KIND_FTOI) ? int_flags : s3_fixed_flags_q;
    end
  end

  // STAGE 5: ROUND
  localparam int unsigned MANT_LSB = FIELD_W - MANT_W;  // 54

  /* verilator lint_off UNUSEDSIGNAL */
  // The hidden bit is carried by the exponent, so only the fraction is added.
  logic [MANT_W-1:0] mant_pre;
  /* verilator lint_on UNUSEDSIGNAL */
  logic guard;
  logic sticky;
  logic up;
  logic [REXP_W+FRAC_W-1:0] rounded;
  logic overflow;
  logic inexact;
  logic tiny_up;  // rounding at full precision would reach the smallest normal
  logic tiny;
  word_t round_result;
  logic [4:0] round_flags;

  always_comb begin
    if (s4_deep_q) begin
      mant_pre = '0;
      guard = 1'b0;
      sticky = 1'b1;
    end else begin
      mant_pre = s4_normalized_q[FIELD_W-1-:MANT_W];
      guard = s4_normalized_q[MANT_LSB-1];
      sticky = |s4_normalized_q[MANT_LSB-2:0];
    end
    up = round_up(s4_rm_q, s4_sign_q, mant_pre[0], guard, sticky);
    rounded = {s4_exp_q, mant_pre[FRAC_W-1:0]} + (REXP_W + FRAC_W)'(up);
    overflow = rounded[REXP_W+FRAC_W-1:FRAC_W] >= REXP_W'(EXP_MAX);
    inexact = guard || sticky;

    tiny_up = !s4_deep_q && (&s4_normalized_q[FIELD_W-2-:MANT_W]) && round_up(
      s4_rm_q,
      s4_sign_q,
      s4_normalized_q[MANT_LSB-1],
      s4_normalized_q[MANT_LSB-2],
      |s4_normalized_q[MANT_LSB-3:0]
    );
    tiny = (s4_exp_q == '0) && !tiny_up;

    round_flags = '0;
    if (overflow) begin
      round_result = overflow_value(s4_rm_q, s4_sign_q);
      round_flags[FLAG_OF] = 1'b1;
      round_flags[FLAG_NX] = 1'b1;
    end else begin
      round_result = {s4_sign_q, rounded[EXP_W+FRAC_W-1:0]};
      round_flags[FLAG_NX] = inexact;
      round_flags[FLAG_UF] = inexact && tiny;
    end

    if (s4_zero_q) begin
      round_result = {s4_sign_q, 31'd0};
      round_flags  = '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      result_o <= s4_fixed_valid_q ? s4_fixed_q : round_result;
      flags_o  <= s4_fixed_valid_q ? s4_fixed_flags_q : round_flags;
    end
  end

endmodule
