// Radix-4 divide and square root unit, two restoring radix-2 steps per cycle.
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
  localparam int unsigned REM_W = 30;
  localparam int unsigned RADICAND_W = 2 * ROOT_W;
  localparam int unsigned STEPS_PER_CYCLE = 2;
  localparam int unsigned CYCLES = ROOT_W / STEPS_PER_CYCLE;
  localparam int unsigned COUNT_W = $clog2(CYCLES + 1);
  localparam int unsigned SEXP_W = 12;

  typedef logic signed [SEXP_W-1:0] sexp_t;

  typedef enum logic [2:0] {
    STATE_IDLE,
    STATE_NORM,
    STATE_ITER,
    STATE_ROUND,
    STATE_DONE
  } state_e;

  state_e state_q;
  logic [COUNT_W-1:0] count_q;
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
  logic [REM_W-1:0] rem_q;
  logic [ROOT_W-1:0] root_q;
  logic [RADICAND_W-1:0] radicand_q;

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

  // TWO RESTORING STEPS
  // Division compares the partial remainder with the divisor and doubles it.
  // Square root brings down two radicand bits and compares with 4q + 1.
  // The second step is computed for both outcomes of the first at once, so only one
  // subtraction lies on the path. Its remainder after a successful first step is
  // (P - T) mod 2^REM_W, and its difference P - T - trial is taken as a three-input sum
  // whose bit REM_W is corrected by the borrow of P - T. Both are bit for bit the values
  // of two steps in sequence.
  typedef struct packed {
    logic [REM_W-1:0]      rem;
    logic [ROOT_W-1:0]     root;
    logic [RADICAND_W-1:0] radicand;
  } step_t;

  function automatic step_t recur2(input step_t in, input logic is_sqrt,
                                   input logic [MANT_W-1:0] divisor);
    step_t out;
    logic [REM_W-1:0] partial;  // first step
    logic [REM_W-1:0] trial;
    logic [REM_W:0] diff;
    logic [REM_W-1:0] shifted;  // second step after a failed first step (P)
    logic [REM_W-1:0] taken;  // what a successful first step removes from P (T)
    logic [REM_W-1:0] trial_fail;
    logic [REM_W-1:0] trial_pass;
    logic [REM_W:0] diff_fail;
    logic [REM_W:0] shifted_less;  // P - T
    logic [REM_W+1:0] diff_pass_sum;  // P - T - trial
    logic [REM_W:0] diff_pass;
    logic first;
    logic second;
    logic [REM_W-1:0] rem;

    if (is_sqrt) begin
      partial = {in.rem[REM_W-3:0], in.radicand[RADICAND_W-1-:2]};
      trial = REM_W'({in.root, 2'b01});
      shifted = {partial[REM_W-3:0], in.radicand[RADICAND_W-3-:2]};
      taken = {trial[REM_W-3:0], 2'b00};
      trial_fail = REM_W'({in.root[ROOT_W-2:0], 3'b001});
      trial_pass = REM_W'({in.root[ROOT_W-2:0], 3'b101});
    end else begin
      partial = in.rem;
      trial = REM_W'(divisor);
      shifted = {partial[REM_W-2:0], 1'b0};
      taken = {trial[REM_W-2:0], 1'b0};
      trial_fail = trial;
      trial_pass = trial;
    end

    diff = {1'b0, partial} - {1'b0, trial};
    diff_fail = {1'b0, shifted} - {1'b0, trial_fail};
    shifted_less = {1'b0, shifted} - {1'b0, taken};
    diff_pass_sum = {2'b00, shifted} - {2'b00, taken} - {2'b00, trial_pass};
    diff_pass = {diff_pass_sum[REM_W] ^ shifted_less[REM_W], diff_pass_sum[REM_W-1:0]};

    first = !diff[REM_W];
    second = first ? !diff_pass[REM_W] : !diff_fail[REM_W];
    if (first) rem = second ? diff_pass[REM_W-1:0] : shifted_less[REM_W-1:0];
    else rem = second ? diff_fail[REM_W-1:0] : shifted;

    out.radicand = in.radicand << 4;
    out.root = {in.root[ROOT_W-3:0], first, second};
    out.rem = is_sqrt ? rem : {rem[REM_W-2:0], 1'b0};
    return out;
  endfunction

  step_t step_in;
  step_t step_out;

  assign step_in  = '{rem: rem_q, root: root_q, radicand: radicand_q};
  assign step_out = recur2(step_in, sqrt_q, mant_b_q);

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
      count_q <= '0;
    end else begin
      unique case (state_q)
        STATE_IDLE: if (start_i) state_q <= STATE_NORM;
        STATE_NORM: begin
          state_q <= STATE_ITER;
          count_q <= COUNT_W'(CYCLES - 1);
        end
        STATE_ITER: begin
          count_q <= count_q - 1'b1;
          if (count_q == '0) state_q <= STATE_ROUND;
        end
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
    if (state_q == STATE_NORM) begin
      root_q <= '0;
      if (sqrt_q) begin
        rem_q <= '0;
        radicand_q <= RADICAND_W'(mant_a_q) << (ROOT_W + 1 + 32'(exp_odd));
        biased_q <= ((exp_a_q - sexp_t'(exp_odd)) >>> 1) + sexp_t'(BIAS);
      end else begin
        rem_q <= divisor_larger ? REM_W'({mant_a_q, 1'b0}) : REM_W'(mant_a_q);
        radicand_q <= '0;
        biased_q <= exp_a_q - exp_b_q - sexp_t'(divisor_larger) + sexp_t'(BIAS);
      end
    end
    if (state_q == STATE_ITER) begin
      rem_q <= step_out.rem;
      root_q <= step_out.root;
      radicand_q <= step_out.radicand;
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
    sig = {root_q, (SIG_W - ROOT_W)'(0)};
    sig_sticky = rem_q != '0;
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
