// One FP16 or BF16 element of an FMA lane, in the five stages of the binary32 datapath.
module sct_fma_half
  import sct_pkg::*;
  import sct_fp_pkg::*;
(
    input  logic            clk_i,
    input  logic            advance_i,
    input  pk_func_e        func_i,
    input  logic            bf16_i,
    input  logic     [ 2:0] rm_i,
    input  logic     [15:0] a_i,
    input  logic     [15:0] b_i,
    input  logic     [15:0] c_i,
    input  word_t           wide_i,    // binary32 source of fcvt.h2.s and fcvt.bf2.s
    output word_t           result_o,  // the element in bits 15:0, or a_i widened to binary32
    output logic     [ 4:0] flags_o
);

  // The sum field holds a sticky bit, two guard bits, the 22-bit product at [24:3], a two-bit
  // gap and the unshifted 11-bit addend at [37:27], plus a carry. Field bit 23 weighs
  // 2^field_exp. A conversion from binary32 puts its 24-bit significand at [24:1].
  localparam int unsigned HALF_SIG_W = 11;
  localparam int unsigned PROD_W = 2 * HALF_SIG_W;
  localparam int unsigned FIELD_W = 39;
  localparam int unsigned PROD_LSB = 3;
  localparam int unsigned ADD_LSB = 27;
  localparam int unsigned WIDE_SIG_W = 24;
  localparam int unsigned ALIGN_W = HALF_SIG_W + FIELD_W - 1;  // addend and every shifted-out bit
  localparam int unsigned SHIFT_W = 6;
  localparam int unsigned SHIFT_MAX = FIELD_W - 1;  // the addend lies wholly in the sticky bit
  localparam int unsigned LZC_W = 6;
  localparam int unsigned SEXP_W = 12;
  localparam int unsigned REXP_W = 10;
  localparam int unsigned FRAC_H_W = 10;

  localparam int signed ALIGN_OFFSET = ADD_LSB + HALF_SIG_W - PROD_LSB - PROD_W + 1;  // 14
  localparam int signed TOP_OFFSET = 15;  // field bit 38 weighs 2^(field_exp + 15)

  // FORMATS
  localparam int signed FP16_BIAS = 15;
  localparam int signed BF16_BIAS = 127;
  localparam int signed FP16_EMIN = -14;
  localparam int signed BF16_EMIN = -126;
  localparam logic [REXP_W-1:0] FP16_EXP_INF = 10'd31;
  localparam logic [REXP_W-1:0] BF16_EXP_INF = 10'd255;
  localparam logic [15:0] FP16_NAN = 16'h7E00;
  localparam logic [15:0] BF16_NAN = 16'h7FC0;
  localparam logic [15:0] FP16_INF = 16'h7C00;
  localparam logic [15:0] BF16_INF = 16'h7F80;
  localparam logic [15:0] FP16_MAX = 16'h7BFF;
  localparam logic [15:0] BF16_MAX = 16'h7F7F;
  localparam logic [15:0] FP16_ONE = 16'h3C00;
  localparam logic [15:0] BF16_ONE = 16'h3F80;

  typedef enum logic [1:0] {
    KIND_FMA   = 2'd0,  // product plus addend
    KIND_CVT   = 2'd1,  // binary32 significand, rounded to the format
    KIND_FIXED = 2'd2,  // result known after the first stage
    KIND_WIDEN = 2'd3   // element carried to the last stage and widened there
  } kind_e;

  typedef logic signed [SEXP_W-1:0] sexp_t;

  typedef struct packed {
    logic                sign;
    sexp_t               exp;  // unbiased, a subnormal at the minimum exponent
    logic [HALF_SIG_W-1:0]    sig;  // hidden bit at bit 10, BF16 fraction in the bits below it
    fp_class_t           cls;
  } unpacked_t;

  function automatic unpacked_t unpack(input logic [15:0] x, input logic bf16);
    unpacked_t u;
    logic [7:0] exp_field;
    logic [FRAC_H_W-1:0] frac;
    logic [7:0] exp_used;
    logic exp_zero;
    logic exp_ones;
    if (bf16) begin
      exp_field = x[14:7];
      frac = {x[6:0], 3'b000};
      exp_ones = &x[14:7];
    end else begin
      exp_field = {3'b000, x[14:10]};
      frac = x[9:0];
      exp_ones = &x[14:10];
    end
    exp_zero = (exp_field == '0);
    u.sign = x[15];
    u.sig = {!exp_zero, frac};
    exp_used = exp_zero ? 8'd1 : exp_field;
    u.exp = sexp_t'({4'b0000, exp_used}) - (bf16 ? sexp_t'(BF16_BIAS) : sexp_t'(FP16_BIAS));
    u.cls.zero = exp_zero && (frac == '0);
    u.cls.subnormal = exp_zero && (frac != '0);
    u.cls.normal = !exp_zero && !exp_ones;
    u.cls.infinity = exp_ones && (frac == '0);
    u.cls.snan = exp_ones && (frac != '0) && !frac[FRAC_H_W-1];
    u.cls.qnan = exp_ones && frac[FRAC_H_W-1];
    return u;
  endfunction

  function automatic logic [LZC_W-1:0] lead_zeros(input logic [FIELD_W-1:0] value);
    logic [LZC_W-1:0] count;
    logic found;
    count = LZC_W'(FIELD_W);
    found = 1'b0;
    for (int i = FIELD_W - 1; i >= 0; i--) begin
      if (!found && value[i]) begin
        count = LZC_W'(FIELD_W - 1 - i);
        found = 1'b1;
      end
    end
    return count;
  endfunction

  // STAGE 1: UNPACK, PRODUCT, ALIGNMENT AMOUNT, SIMPLE OPERATIONS
  logic is_fma_group;
  logic is_add_group;
  logic negate_product;
  logic negate_addend;
  logic [15:0] one;
  logic [15:0] canonical_nan;
  logic [15:0] mul_b;
  logic [15:0] add_c;
  unpacked_t op_a;
  unpacked_t op_mb;
  unpacked_t op_ac;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the class of the second source and of a binary32 source matters.
  unpacked_t op_b;
  fp_class_t class_wide;
  /* verilator lint_on UNUSEDSIGNAL */
  logic sign_prod;
  logic sign_add;
  sexp_t prod_exp;
  sexp_t shift_raw;

  always_comb begin
    is_fma_group = func_i inside {PK_FMADD, PK_FMSUB, PK_FNMSUB, PK_FNMADD};
    is_add_group = func_i inside {PK_FADD, PK_FSUB};
    negate_product = func_i inside {PK_FNMSUB, PK_FNMADD};
    negate_addend = func_i inside {PK_FMSUB, PK_FNMADD, PK_FSUB};
    one = bf16_i ? BF16_ONE : FP16_ONE;
    canonical_nan = bf16_i ? BF16_NAN : FP16_NAN;

    mul_b = b_i;
    add_c = c_i;
    if (is_add_group) begin
      mul_b = one;
      add_c = b_i;
    end else if (!is_fma_group) begin
      add_c = '0;
    end
  end

  assign op_a = unpack(a_i, bf16_i);
  assign op_b = unpack(b_i, bf16_i);
  assign op_mb = unpack(mul_b, bf16_i);
  assign op_ac = unpack(add_c, bf16_i);
  assign class_wide = classify(wide_i);

  assign sign_prod = op_a.sign ^ op_mb.sign ^ negate_product;
  // A product alone keeps its own sign when it is an exact zero.
  assign sign_add = (func_i == PK_FMUL) ? sign_prod : (op_ac.sign ^ negate_addend);
  assign prod_exp = op_a.exp + op_mb.exp;
  assign shift_raw = prod_exp - op_ac.exp + sexp_t'(ALIGN_OFFSET);

  // Special operands of the arithmetic group
  logic prod_zero;
  logic prod_inf;
  logic prod_nan;
  logic nan_in;
  logic snan_in;
  logic invalid_fma;
  logic [15:0] special_fma;
  logic special_fma_valid;

  always_comb begin
    prod_zero = op_a.cls.zero || op_mb.cls.zero;
    prod_inf = op_a.cls.infinity || op_mb.cls.infinity;
    prod_nan = op_a.cls.snan || op_a.cls.qnan || op_mb.cls.snan || op_mb.cls.qnan;
    nan_in = prod_nan || op_ac.cls.snan || op_ac.cls.qnan;
    snan_in = op_a.cls.snan || op_mb.cls.snan || op_ac.cls.snan;
    invalid_fma = snan_in || (prod_inf && prod_zero) ||
        (prod_inf && !prod_nan && op_ac.cls.infinity && (sign_prod != sign_add));
    special_fma_valid = 1'b1;
    if (invalid_fma || nan_in) special_fma = canonical_nan;
    else if (prod_inf) special_fma = {sign_prod, bf16_i ? BF16_INF[14:0] : FP16_INF[14:0]};
    else if (op_ac.cls.infinity) special_fma = {sign_add, bf16_i ? BF16_INF[14:0] : FP16_INF[14:0]};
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
  logic less_ordered;  // a < b with -0 below +0
  logic flt_result;
  logic feq_result;
  logic [15:0] minmax_result;

  always_comb begin
    a_nan = op_a.cls.snan || op_a.cls.qnan;
    b_nan = op_b.cls.snan || op_b.cls.qnan;
    both_zero = op_a.cls.zero && op_b.cls.zero;
    mag_less = a_i[14:0] < b_i[14:0];
    if (a_i[15] != b_i[15]) less_ordered = a_i[15];
    else if (a_i[15]) less_ordered = !mag_less && (a_i[14:0] != b_i[14:0]);
    else less_ordered = mag_less;
    feq_result = !a_nan && !b_nan && ((a_i == b_i) || both_zero);
    flt_result = !a_nan && !b_nan && less_ordered && !both_zero;

    if (a_nan && b_nan) minmax_result = canonical_nan;
    else if (a_nan) minmax_result = b_i;
    else if (b_nan) minmax_result = a_i;
    else if ((func_i == PK_FMIN) == less_ordered) minmax_result = a_i;
    else minmax_result = b_i;
  end

  // First-stage result selection
  kind_e kind;
  logic [15:0] fixed_result;
  logic [4:0] fixed_flags;

  always_comb begin
    kind = KIND_FIXED;
    fixed_result = '0;
    fixed_flags = '0;
    unique case (func_i)
      PK_FMADD, PK_FMSUB, PK_FNMSUB, PK_FNMADD, PK_FADD, PK_FSUB, PK_FMUL: begin
        kind = special_fma_valid ? KIND_FIXED : KIND_FMA;
        fixed_result = special_fma;
        fixed_flags[FLAG_NV] = invalid_fma;
      end
      PK_FSGNJ: fixed_result = {b_i[15], a_i[14:0]};
      PK_FSGNJN: fixed_result = {!b_i[15], a_i[14:0]};
      PK_FSGNJX: fixed_result = {a_i[15] ^ b_i[15], a_i[14:0]};
      PK_FMIN, PK_FMAX: begin
        fixed_result = minmax_result;
        fixed_flags[FLAG_NV] = op_a.cls.snan || op_b.cls.snan;
      end
      PK_FCVT_PS: begin
        kind = KIND_CVT;
        if (class_wide.snan || class_wide.qnan) begin
          kind = KIND_FIXED;
          fixed_result = canonical_nan;
          fixed_flags[FLAG_NV] = class_wide.snan;
        end else if (class_wide.infinity) begin
          kind = KIND_FIXED;
          fixed_result = {wide_i[31], bf16_i ? BF16_INF[14:0] : FP16_INF[14:0]};
        end
      end
      PK_FCVT_SP: begin
        kind = KIND_WIDEN;
        fixed_result = a_i;
        fixed_flags[FLAG_NV] = op_a.cls.snan;
      end
      PK_FEQ: begin
        fixed_result = {15'd0, feq_result};
        fixed_flags[FLAG_NV] = op_a.cls.snan || op_b.cls.snan;
      end
      PK_FLT: begin
        fixed_result = {15'd0, flt_result};
        fixed_flags[FLAG_NV] = a_nan || b_nan;
      end
      PK_FLE: begin
        fixed_result = {15'd0, flt_result || feq_result};
        fixed_flags[FLAG_NV] = a_nan || b_nan;
      end
      default: ;
    endcase
  end

  // Alignment amount and exponent of the field
  logic [SHIFT_W-1:0] align_shift;
  sexp_t field_exp;
  logic [WIDE_SIG_W-1:0] prod_field;  // field bits [24:1]

  always_comb begin
    align_shift = '0;
    field_exp = prod_exp;
    prod_field = {PROD_W'(op_a.sig) * PROD_W'(op_mb.sig), 2'b00};
    if (kind == KIND_CVT) begin
      field_exp = sexp_t'(exponent(wide_i)) - sexp_t'(BIAS + 1);
      prod_field = mantissa(wide_i);
    end else if (prod_zero || (!op_ac.cls.zero && shift_raw < 0)) begin
      // The product is below the addend's last guard bit or absent.
      field_exp = op_ac.exp - sexp_t'(ALIGN_OFFSET);
    end else if (!op_ac.cls.zero) begin
      align_shift = (shift_raw > sexp_t'(SHIFT_MAX)) ? SHIFT_W'(SHIFT_MAX) : SHIFT_W'(shift_raw);
    end
  end

  logic [WIDE_SIG_W-1:0] s1_prod_q;
  logic [HALF_SIG_W-1:0] s1_sig_c_q;
  logic [SHIFT_W-1:0] s1_shift_q;
  sexp_t s1_field_exp_q;
  logic s1_sign_prod_q;
  logic s1_sign_add_q;
  kind_e s1_kind_q;
  logic s1_bf16_q;
  logic [2:0] s1_rm_q;
  logic [15:0] s1_fixed_q;
  logic [4:0] s1_fixed_flags_q;

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      s1_prod_q <= prod_field;
      s1_sig_c_q <= (kind == KIND_CVT) ? '0 : op_ac.sig;
      s1_shift_q <= align_shift;
      s1_field_exp_q <= field_exp;
      s1_sign_prod_q <= (kind == KIND_CVT) ? wide_i[31] : sign_prod;
      s1_sign_add_q <= (kind == KIND_CVT) ? wide_i[31] : sign_add;
      s1_kind_q <= kind;
      s1_bf16_q <= bf16_i;
      s1_rm_q <= rm_i;
      s1_fixed_q <= fixed_result;
      s1_fixed_flags_q <= fixed_flags;
    end
  end

  // STAGE 2: ALIGN THE ADDEND AND ADD
  // A subtraction forms both differences and keeps the one that does not borrow, so the sign
  // follows the larger operand and no complement step is needed afterwards.
  logic [ALIGN_W-1:0] aligned_wide;
  logic [FIELD_W-1:0] addend_field;
  logic [FIELD_W-1:0] prod_row;
  logic subtract;
  logic [FIELD_W:0] prod_minus_addend;
  logic [FIELD_W-1:0] addend_minus_prod;
  logic [FIELD_W-1:0] magnitude;
  logic sign_result;

  always_comb begin
    aligned_wide = {s1_sig_c_q, (ALIGN_W - HALF_SIG_W)'(0)} >> s1_shift_q;
    addend_field = '0;
    addend_field[ADD_LSB+HALF_SIG_W-1:1] = aligned_wide[ALIGN_W-1-:(ADD_LSB+HALF_SIG_W-1)];
    addend_field[0] = |aligned_wide[ALIGN_W-ADD_LSB-HALF_SIG_W:0];
    prod_row = FIELD_W'({s1_prod_q, 1'b0});

    subtract = s1_sign_prod_q != s1_sign_add_q;
    prod_minus_addend = {1'b0, prod_row} - {1'b0, addend_field};
    addend_minus_prod = addend_field - prod_row;
    if (!subtract) begin
      magnitude   = prod_row + addend_field;
      sign_result = s1_sign_prod_q;
    end else if (!prod_minus_addend[FIELD_W]) begin
      magnitude   = prod_minus_addend[FIELD_W-1:0];
      sign_result = s1_sign_prod_q;
    end else begin
      magnitude   = addend_minus_prod;
      sign_result = s1_sign_add_q;
    end
  end

  logic [FIELD_W-1:0] s2_magnitude_q;
  sexp_t s2_field_exp_q;
  logic s2_sign_q;
  logic s2_zero_sign_q;
  kind_e s2_kind_q;
  logic s2_bf16_q;
  logic [2:0] s2_rm_q;
  logic [15:0] s2_fixed_q;
  logic [4:0] s2_fixed_flags_q;

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      s2_magnitude_q <= magnitude;
      s2_field_exp_q <= s1_field_exp_q;
      s2_sign_q <= sign_result;
      s2_zero_sign_q <= subtract ? (s1_rm_q == RM_RDN) : s1_sign_prod_q;
      s2_kind_q <= s1_kind_q;
      s2_bf16_q <= s1_bf16_q;
      s2_rm_q <= s1_rm_q;
      s2_fixed_q <= s1_fixed_q;
      s2_fixed_flags_q <= s1_fixed_flags_q;
    end
  end

  // STAGE 3: LEADING ZEROS, LIMITED AT THE MINIMUM EXPONENT
  logic [LZC_W-1:0] zeros;
  sexp_t top_exp;  // exponent of field bit 38
  sexp_t norm_limit;
  logic underflow_deep;
  logic [LZC_W-1:0] norm_shift;
  logic normalized_top;
  /* verilator lint_off UNUSEDSIGNAL */
  // A normal result has a positive exponent below 2^10.
  sexp_t biased_exp;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    zeros = lead_zeros(s2_magnitude_q);
    top_exp = s2_field_exp_q + sexp_t'(TOP_OFFSET);
    norm_limit = top_exp - (s2_bf16_q ? sexp_t'(BF16_EMIN) : sexp_t'(FP16_EMIN));
    // Below the minimum exponent the whole field is less than half the smallest subnormal.
    underflow_deep = norm_limit < 0;
    if (underflow_deep) norm_shift = '0;
    else if (norm_limit < sexp_t'(zeros)) norm_shift = LZC_W'(norm_limit);
    else norm_shift = zeros;
    normalized_top = !underflow_deep && (s2_magnitude_q != '0) && (norm_limit >= sexp_t'(zeros));
    biased_exp = top_exp - sexp_t'(zeros) + (s2_bf16_q ? sexp_t'(BF16_BIAS) : sexp_t'(FP16_BIAS));
  end

  logic [FIELD_W-1:0] s3_magnitude_q;
  logic [LZC_W-1:0] s3_shift_q;
  logic [REXP_W-1:0] s3_exp_q;
  logic s3_deep_q;
  logic s3_zero_q;
  logic s3_sign_q;
  kind_e s3_kind_q;
  logic s3_bf16_q;
  logic [2:0] s3_rm_q;
  logic [15:0] s3_fixed_q;
  logic [4:0] s3_fixed_flags_q;

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      s3_magnitude_q <= s2_magnitude_q;
      s3_shift_q <= norm_shift;
      s3_exp_q <= normalized_top ? REXP_W'(biased_exp) : '0;
      s3_deep_q <= underflow_deep;
      s3_zero_q <= s2_magnitude_q == '0;
      s3_sign_q <= (s2_magnitude_q == '0) ? s2_zero_sign_q : s2_sign_q;
      s3_kind_q <= s2_kind_q;
      s3_bf16_q <= s2_bf16_q;
      s3_rm_q <= s2_rm_q;
      s3_fixed_q <= s2_fixed_q;
      s3_fixed_flags_q <= s2_fixed_flags_q;
    end
  end

  // STAGE 4: NORMALIZE, ROUNDING DECISION
  localparam int unsigned FP16_LSB = FIELD_W - HALF_SIG_W;  // 28
  localparam int unsigned BF16_LSB = FP16_LSB + 3;  // 31

  logic [FIELD_W-1:0] normalized;
  logic [FRAC_H_W-1:0] frac;
  logic lsb;
  logic guard;
  logic sticky;
  logic below_all_ones;  // the bits under the leading position fill the precision
  logic below_up;  // and rounding one place lower would carry out of them
  logic up;
  logic tiny;

  always_comb begin
    normalized = s3_magnitude_q << s3_shift_q;
    if (s3_bf16_q) begin
      frac = {normalized[FIELD_W-2-:7], 3'b000};
      lsb = normalized[BF16_LSB];
      guard = normalized[BF16_LSB-1];
      sticky = |normalized[BF16_LSB-2:0];
      below_all_ones = &normalized[FIELD_W-2-:8];
      below_up = round_up(
        s3_rm_q,
        s3_sign_q,
        normalized[BF16_LSB-1],
        normalized[BF16_LSB-2],
        |normalized[BF16_LSB-3:0]
      );
    end else begin
      frac = normalized[FIELD_W-2-:FRAC_H_W];
      lsb = normalized[FP16_LSB];
      guard = normalized[FP16_LSB-1];
      sticky = |normalized[FP16_LSB-2:0];
      below_all_ones = &normalized[FIELD_W-2-:HALF_SIG_W];
      below_up = round_up(
        s3_rm_q,
        s3_sign_q,
        normalized[FP16_LSB-1],
        normalized[FP16_LSB-2],
        |normalized[FP16_LSB-3:0]
      );
    end
    if (s3_deep_q) begin
      frac = '0;
      lsb = 1'b0;
      guard = 1'b0;
      sticky = 1'b1;
    end
    up = round_up(s3_rm_q, s3_sign_q, lsb, guard, sticky);
    // Tininess after rounding: a subnormal that would round to the smallest normal at full
    // precision is not tiny.
    tiny = (s3_exp_q == '0) && !(!s3_deep_q && below_all_ones && below_up);
  end

  logic [REXP_W-1:0] s4_exp_q;
  logic [FRAC_H_W-1:0] s4_frac_q;
  logic s4_up_q;
  logic s4_inexact_q;
  logic s4_tiny_q;
  logic s4_zero_q;
  logic s4_sign_q;
  kind_e s4_kind_q;
  logic s4_bf16_q;
  logic [2:0] s4_rm_q;
  logic [15:0] s4_fixed_q;
  logic [4:0] s4_fixed_flags_q;

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      s4_exp_q <= s3_exp_q;
      s4_frac_q <= frac;
      s4_up_q <= up;
      s4_inexact_q <= guard || sticky;
      s4_tiny_q <= tiny;
      s4_zero_q <= s3_zero_q;
      s4_sign_q <= s3_sign_q;
      s4_kind_q <= s3_kind_q;
      s4_bf16_q <= s3_bf16_q;
      s4_rm_q <= s3_rm_q;
      s4_fixed_q <= s3_fixed_q;
      s4_fixed_flags_q <= s3_fixed_flags_q;
    end
  end

  // STAGE 5: ROUND, WIDEN, SELECT
  logic [REXP_W+FRAC_H_W-1:0] rounded;
  logic overflow;
  logic to_inf;
  logic [15:0] round_result;
  logic [4:0] round_flags;

  always_comb begin
    rounded = {s4_exp_q, s4_frac_q} + ((REXP_W + FRAC_H_W)'(s4_up_q) << (s4_bf16_q ? 3 : 0));
    overflow = rounded[REXP_W+FRAC_H_W-1:FRAC_H_W] >= (s4_bf16_q ? BF16_EXP_INF : FP16_EXP_INF);
    unique case (s4_rm_q)
      RM_RTZ:  to_inf = 1'b0;
      RM_RDN:  to_inf = s4_sign_q;
      RM_RUP:  to_inf = !s4_sign_q;
      default: to_inf = 1'b1;
    endcase

    round_flags = '0;
    if (overflow) begin
      if (s4_bf16_q) round_result = {s4_sign_q, to_inf ? BF16_INF[14:0] : BF16_MAX[14:0]};
      else round_result = {s4_sign_q, to_inf ? FP16_INF[14:0] : FP16_MAX[14:0]};
      round_flags[FLAG_OF] = 1'b1;
      round_flags[FLAG_NX] = 1'b1;
    end else begin
      if (s4_bf16_q) round_result = {s4_sign_q, rounded[FRAC_H_W+:8], rounded[FRAC_H_W-1-:7]};
      else round_result = {s4_sign_q, rounded[FRAC_H_W+:5], rounded[FRAC_H_W-1:0]};
      round_flags[FLAG_NX] = s4_inexact_q;
      round_flags[FLAG_UF] = s4_inexact_q && s4_tiny_q;
    end

    if (s4_zero_q) begin
      round_result = {s4_sign_q, 15'd0};
      round_flags  = '0;
    end
  end

  // An FP16 subnormal becomes a normal binary32 number, so its leading one is found here.
  logic [3:0] sub_zeros;
  logic [FRAC_H_W-1:0] sub_frac;
  word_t widened;

  always_comb begin
    sub_zeros = 4'(FRAC_H_W);
    for (int i = 0; i < FRAC_H_W; i++) begin
      if (s4_fixed_q[i]) sub_zeros = 4'(FRAC_H_W - 1 - i);
    end
    sub_frac = s4_fixed_q[FRAC_H_W-1:0] << (sub_zeros + 4'd1);

    if (s4_bf16_q) begin
      widened = {s4_fixed_q, 16'h0000};
      if ((&s4_fixed_q[14:7]) && (s4_fixed_q[6:0] != '0)) widened = CANONICAL_NAN;
    end else if (&s4_fixed_q[14:10]) begin
      widened = (s4_fixed_q[9:0] != '0) ? CANONICAL_NAN : {s4_fixed_q[15], INF_BITS[30:0]};
    end else if (s4_fixed_q[14:10] == '0) begin
      if (s4_fixed_q[9:0] == '0) widened = {s4_fixed_q[15], 31'd0};
      else widened = {s4_fixed_q[15], 8'(8'd112 - 8'(sub_zeros)), sub_frac, 13'd0};
    end else begin
      widened = {s4_fixed_q[15], 8'(s4_fixed_q[14:10]) + 8'd112, s4_fixed_q[9:0], 13'd0};
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      unique case (s4_kind_q)
        KIND_WIDEN: result_o <= widened;
        KIND_FIXED: result_o <= {16'd0, s4_fixed_q};
        default:    result_o <= {16'd0, round_result};
      endcase
      flags_o <= (s4_kind_q inside {KIND_FIXED, KIND_WIDEN}) ? s4_fixed_flags_q : round_flags;
    end
  end

endmodule
