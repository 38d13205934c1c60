// Radix-4 divide and square root unit, two SRT radix-2 steps per cycle on a carry-save remainder.
module sct_sfu_divsqrt
  import sct_pkg::*;
  import sct_fp_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        start_i,
    input  logic        sqrt_i,
    input  logic  [2:0] rm_i,
    input  word_t       a_i,
    input  word_t       b_i,
    output logic        idle_o,
    output logic        done_o,
    input  logic        ack_i,
    output word_t       result_o,
    output logic  [4:0] flags_o
);

  localparam int unsigned ROOT_W = 26;  // integer bit, 23 fraction bits, guard and one more
  localparam int unsigned PARTIAL_W = ROOT_W + 1;  // partial root, with room for 1.0
  localparam int unsigned REM_W = 30;  // sign, three integer bits, 26 fraction bits
  localparam int unsigned ESTIMATE_W = 5;  // remainder estimate down to half units
  localparam int unsigned SEXP_W = 12;

  // Square root starts from a root of 1.0 and a remainder of x - 1, so the carry word holds -1.
  localparam logic [REM_W-1:0] MINUS_ONE = {{(REM_W - ROOT_W) {1'b1}}, ROOT_W'(0)};
  localparam logic [PARTIAL_W-1:0] ONE = {1'b1, ROOT_W'(0)};

  typedef logic signed [SEXP_W-1:0] sexp_t;

  typedef enum logic [2:0] {
    STATE_IDLE,
    STATE_NORM,
    STATE_ITER,
    STATE_RESOLVE,
    STATE_ROUND,
    STATE_DONE
  } state_e;

  state_e state_q;
  logic sqrt_q;
  logic [2:0] rm_q;
  logic sign_q;
  word_t special_q;
  logic special_valid_q;
  logic [4:0] special_flags_q;
  logic [MANT_W-1:0] mant_a_q;
  logic [MANT_W-1:0] mant_b_q;
  sexp_t exp_a_q;
  sexp_t exp_b_q;
  sexp_t biased_q;  // result exponent with the bias added
  logic [REM_W-1:0] rem_sum_q;
  logic [REM_W-1:0] rem_carry_q;
  logic [PARTIAL_W-1:0] root_q;
  logic [PARTIAL_W-1:0] root_minus_q;  // root_q less one unit of the last digit taken
  logic [ROOT_W-1:0] position_q;  // weight of the next digit, one-hot
  logic sticky_q;

  // SPECIAL OPERANDS
  /* verilator lint_off UNUSEDSIGNAL */
  // Normal and subnormal operands take the same path.
  fp_class_t class_a;
  fp_class_t class_b;
  /* verilator lint_on UNUSEDSIGNAL */
  logic nan_a;
  logic nan_b;
  word_t special;
  logic special_valid;
  logic [4:0] special_flags;

  always_comb begin
    class_a = classify(a_i);
    class_b = classify(b_i);
    nan_a = class_a.snan || class_a.qnan;
    nan_b = class_b.snan || class_b.qnan;
    special = CANONICAL_NAN;
    special_valid = 1'b1;
    special_flags = '0;
    if (sqrt_i) begin
      special_flags[FLAG_NV] = class_a.snan || (a_i[31] && !nan_a && !class_a.zero);
      if (nan_a || special_flags[FLAG_NV]) special = CANONICAL_NAN;
      else if (class_a.zero || class_a.infinity) special = a_i;
      else special_valid = 1'b0;
    end else begin
      special_flags[FLAG_NV] = class_a.snan || class_b.snan || (class_a.zero && class_b.zero) ||
          (class_a.infinity && class_b.infinity);
      special_flags[FLAG_DZ] = class_b.zero && !class_a.zero && !class_a.infinity && !nan_a;
      if (nan_a || nan_b || special_flags[FLAG_NV]) special = CANONICAL_NAN;
      else if (class_a.infinity || class_b.zero) special = {a_i[31] ^ b_i[31], INF_BITS[30:0]};
      else if (class_a.zero || class_b.infinity) special = {a_i[31] ^ b_i[31], 31'd0};
      else special_valid = 1'b0;
    end
  end

  // SRT STEPS
  // Each step doubles the carry-save remainder and picks a digit of 1, 0 or -1 from the sum of
  // its five top bits: 1 at an estimate of 0 or more, 0 at -1/2 and -1 below. Division then
  // subtracts the digit times d, and square root subtracts 2S + 2^-(j+1) or adds 2S - 2^-(j+1),
  // both built from the partial roots S and S - 2^-j by placing bits below them, so no carry
  // chain lies in the loop. Remainders and roots are in units of 2^-26.
  typedef struct packed {
    logic [REM_W-1:0]     sum;
    logic [REM_W-1:0]     carry;
    logic [PARTIAL_W-1:0] root;
    logic [PARTIAL_W-1:0] root_minus;
  } step_t;

  function automatic step_t srt_step(input step_t in, input logic [ROOT_W-1:0] position,
                                     input logic is_sqrt, input logic [REM_W-1:0] divisor);
    step_t out;
    logic [REM_W-1:0] sum;
    logic [REM_W-1:0] carry;
    logic [ESTIMATE_W-1:0] estimate;
    logic plus;
    logic minus;
    logic [REM_W-1:0] term_plus;
    logic [REM_W-1:0] term_minus;
    logic [REM_W-1:0] addend;
    logic [REM_W-2:0] majority;
    logic [PARTIAL_W-1:0] digit;

    sum = in.sum << 1;
    carry = in.carry << 1;
    estimate = sum[REM_W-1-:ESTIMATE_W] + carry[REM_W-1-:ESTIMATE_W];
    plus = !estimate[ESTIMATE_W-1];
    minus = estimate[ESTIMATE_W-1] && (estimate != '1);

    digit = PARTIAL_W'(position);
    if (is_sqrt) begin
      term_plus = REM_W'({in.root, 1'b0}) | REM_W'(digit);
      term_minus = REM_W'({in.root_minus, 1'b0}) | REM_W'({digit, 1'b0}) | REM_W'(digit);
    end else begin
      term_plus = divisor;
      term_minus = divisor;
    end

    // Subtracting takes the complement here and its +1 in the free carry bit.
    if (plus) addend = ~term_plus;
    else if (minus) addend = term_minus;
    else addend = '0;
    majority = (sum[REM_W-2:0] & carry[REM_W-2:0]) | (sum[REM_W-2:0] & addend[REM_W-2:0]) |
        (carry[REM_W-2:0] & addend[REM_W-2:0]);
    out.sum = sum ^ carry ^ addend;
    out.carry = {majority, plus};

    if (plus) begin
      out.root = in.root | digit;
      out.root_minus = in.root;
    end else if (minus) begin
      out.root = in.root_minus | digit;
      out.root_minus = in.root_minus;
    end else begin
      out.root = in.root;
      out.root_minus = in.root_minus | digit;
    end
    return out;
  endfunction

  // Whether a + b is zero, without a carry chain: every carry must equal a ^ b, and the carry
  // out of a bit whose sum is zero is a | b.
  function automatic logic sum_is_zero(input logic [REM_W-1:0] a, input logic [REM_W-1:0] b);
    return (a ^ b) == {(a | b) << 1};
  endfunction

  logic [REM_W-1:0] divisor;
  step_t step_in;
  step_t step_mid;
  step_t step_out;

  assign divisor = REM_W'({mant_b_q, 2'b00});
  assign step_in = '{sum: rem_sum_q, carry: rem_carry_q, root: root_q, root_minus: root_minus_q};
  assign step_mid = srt_step(step_in, position_q, sqrt_q, divisor);
  assign step_out = srt_step(step_mid, position_q >> 1, sqrt_q, divisor);

  // REMAINDER SIGN
  // A negative final remainder takes the root one unit down and the remainder back up by the
  // divisor, or by 2S - 2^-26 for square root. Only the sign needs a carry chain.
  logic [REM_W-1:0] remainder;
  logic [REM_W-1:0] correction;
  logic [REM_W-1:0] corrected_sum;
  logic [REM_W-1:0] corrected_carry;
  logic negative;
  logic exact;
  logic exact_corrected;

  always_comb begin
    remainder = rem_sum_q + rem_carry_q;
    negative = remainder[REM_W-1];
    correction = sqrt_q ? REM_W'({root_minus_q, 1'b1}) : divisor;
    corrected_sum = rem_sum_q ^ rem_carry_q ^ correction;
    corrected_carry = {(rem_sum_q & rem_carry_q) | (rem_sum_q & correction) |
                       (rem_carry_q & correction)} << 1;
    exact = sum_is_zero(rem_sum_q, rem_carry_q);
    exact_corrected = sum_is_zero(corrected_sum, corrected_carry);
  end

  // SETUP
  logic [4:0] zeros_a;
  logic [4:0] zeros_b;
  logic divisor_larger;
  logic exp_odd;

  assign zeros_a = lead_zeros24(mantissa(a_i));
  assign zeros_b = lead_zeros24(mantissa(b_i));
  assign divisor_larger = mant_a_q < mant_b_q;
  assign exp_odd = exp_a_q[0];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= STATE_IDLE;
      position_q <= '0;
    end else begin
      unique case (state_q)
        STATE_IDLE: if (start_i) state_q <= STATE_NORM;
        STATE_NORM: begin
          state_q <= STATE_ITER;
          position_q <= ROOT_W'(1) << (ROOT_W - 1);
        end
        STATE_ITER: begin
          position_q <= position_q >> 2;
          if (position_q[1]) state_q <= STATE_RESOLVE;
        end
        STATE_RESOLVE: state_q <= STATE_ROUND;
        STATE_ROUND: state_q <= STATE_DONE;
        STATE_DONE: if (ack_i) state_q <= STATE_IDLE;
        default: state_q <= STATE_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == STATE_IDLE && start_i) begin
      sqrt_q <= sqrt_i;
      rm_q <= rm_i;
      sign_q <= sqrt_i ? a_i[31] : (a_i[31] ^ b_i[31]);
      special_q <= special;
      special_valid_q <= special_valid;
      special_flags_q <= special_flags;
      mant_a_q <= mantissa(a_i) << zeros_a;
      mant_b_q <= mantissa(b_i) << zeros_b;
      exp_a_q <= sexp_t'(exponent(a_i)) - sexp_t'(BIAS) - sexp_t'(zeros_a);
      exp_b_q <= sexp_t'(exponent(b_i)) - sexp_t'(BIAS) - sexp_t'(zeros_b);
    end

    // Square root starts from x = m / 4 or m / 2, in [1/4, 1), and division from w = a / 2
    // against d = b, with significands read as fractions in [1/2, 1) and a doubled where it is
    // below b.
    if (state_q == STATE_NORM) begin
      if (sqrt_q) begin
        rem_sum_q <= REM_W'(mant_a_q) << (1 + 32'(exp_odd));
        rem_carry_q <= MINUS_ONE;
        root_q <= ONE;
        root_minus_q <= '0;
        biased_q <= ((exp_a_q - sexp_t'(exp_odd)) >>> 1) + sexp_t'(BIAS);
      end else begin
        rem_sum_q <= divisor_larger ? REM_W'({mant_a_q, 2'b00}) : REM_W'({mant_a_q, 1'b0});
        rem_carry_q <= '0;
        root_q <= '0;
        root_minus_q <= ONE;
        biased_q <= exp_a_q - exp_b_q - sexp_t'(divisor_larger) + sexp_t'(BIAS);
      end
    end

    if (state_q == STATE_ITER) begin
      rem_sum_q <= step_out.sum;
      rem_carry_q <= step_out.carry;
      root_q <= step_out.root;
      root_minus_q <= step_out.root_minus;
    end

    if (state_q == STATE_RESOLVE) begin
      root_q <= negative ? root_minus_q : root_q;
      sticky_q <= negative ? !exact_corrected : !exact;
    end
  end

  // ROUNDING
  // The shift and the rounding decision are registered in the round state, and the increment
  // and the overflow check follow in the done state. The bias is added at setup, to keep the
  // add off the denormalizing shift.
  logic [SIG_W-1:0] sig;
  logic sig_sticky;
  denorm_t denormal;
  logic carry_to_normal;

  always_comb begin
    sig = {root_q[ROOT_W-1:0], (SIG_W - ROOT_W)'(0)};
    sig_sticky = sticky_q;
    denormal = denormalize(biased_q, sig, sig_sticky);
    carry_to_normal = (biased_q == '0) && (&sig[SIG_W-1:SIG_LSB]) && round_up(
        rm_q, sign_q, sig[SIG_LSB], sig[SIG_LSB-1], sig_sticky || (sig[SIG_LSB-2:0] != '0));
  end

  logic [EXP_FIELD_W+FRAC_W-1:0] unrounded_q;
  logic up_q;
  logic inexact_q;
  logic tiny_q;

  always_ff @(posedge clk_i) begin
    if (state_q == STATE_ROUND) begin
      unrounded_q <= {denormal.exp_field, denormal.sig[SIG_W-2:SIG_LSB]};
      up_q <= round_up(
          rm_q, sign_q, denormal.sig[SIG_LSB], denormal.sig[SIG_LSB-1], denormal.sticky
      );
      inexact_q <= denormal.sig[SIG_LSB-1] || denormal.sticky;
      tiny_q <= (biased_q < sexp_t'(1)) && !carry_to_normal;
    end
  end

  logic [EXP_FIELD_W+FRAC_W-1:0] rounded;
  logic overflow;
  logic [4:0] round_flags;

  always_comb begin
    rounded = unrounded_q + (EXP_FIELD_W + FRAC_W)'(up_q);
    overflow = rounded[EXP_FIELD_W+FRAC_W-1:FRAC_W] >= EXP_FIELD_W'(EXP_MAX);
    round_flags = '0;
    round_flags[FLAG_NX] = inexact_q || overflow;
    round_flags[FLAG_OF] = overflow;
    round_flags[FLAG_UF] = !overflow && inexact_q && tiny_q;
    if (special_valid_q) begin
      result_o = special_q;
      flags_o  = special_flags_q;
    end else begin
      result_o = overflow ? overflow_value(rm_q, sign_q) : {sign_q, rounded[EXP_W+FRAC_W-1:0]};
      flags_o  = round_flags;
    end
  end

  assign idle_o = state_q == STATE_IDLE;
  assign done_o = state_q == STATE_DONE;

endmodule
