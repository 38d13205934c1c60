// Binary32 field helpers shared by the FMA and SFU pipes.
package sct_fp_pkg;

  // FORMAT
  localparam int unsigned EXP_W = 8;
  localparam int unsigned FRAC_W = 23;
  localparam int unsigned MANT_W = FRAC_W + 1;
  localparam int unsigned BIAS = 127;
  localparam logic [EXP_W-1:0] EXP_MAX = 8'hFF;
  localparam logic [31:0] CANONICAL_NAN = 32'h7FC0_0000;
  localparam logic [31:0] INF_BITS = 32'h7F80_0000;
  localparam logic [31:0] MAX_FINITE_BITS = 32'h7F7F_FFFF;
  localparam logic [31:0] ONE_BITS = 32'h3F80_0000;

  // ROUNDING MODES
  localparam logic [2:0] RM_RNE = 3'd0;
  localparam logic [2:0] RM_RTZ = 3'd1;
  localparam logic [2:0] RM_RDN = 3'd2;
  localparam logic [2:0] RM_RUP = 3'd3;
  localparam logic [2:0] RM_RMM = 3'd4;
  localparam logic [2:0] RM_DYN = 3'd7;

  // FFLAGS BITS
  localparam int unsigned FLAG_NX = 0;
  localparam int unsigned FLAG_UF = 1;
  localparam int unsigned FLAG_OF = 2;
  localparam int unsigned FLAG_DZ = 3;
  localparam int unsigned FLAG_NV = 4;

  typedef struct packed {
    logic zero;
    logic subnormal;
    logic normal;
    logic infinity;
    logic snan;
    logic qnan;
  } fp_class_t;

  /* verilator lint_off UNUSEDSIGNAL */
  // The helpers below look at some fields of a whole word only.
  function automatic fp_class_t classify(input logic [31:0] x);
    fp_class_t c;
    logic exp_zero;
    logic exp_ones;
    logic frac_zero;
    exp_zero = (x[30:23] == '0);
    exp_ones = (x[30:23] == EXP_MAX);
    frac_zero = (x[22:0] == '0);
    c.zero = exp_zero && frac_zero;
    c.subnormal = exp_zero && !frac_zero;
    c.normal = !exp_zero && !exp_ones;
    c.infinity = exp_ones && frac_zero;
    c.snan = exp_ones && !frac_zero && !x[22];
    c.qnan = exp_ones && x[22];
    return c;
  endfunction

  // Significand with the hidden bit, and the exponent a subnormal really has.
  function automatic logic [MANT_W-1:0] mantissa(input logic [31:0] x);
    return {x[30:23] != '0, x[22:0]};
  endfunction

  function automatic logic [EXP_W-1:0] exponent(input logic [31:0] x);
    return (x[30:23] == '0) ? 8'd1 : x[30:23];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [4:0] lead_zeros24(input logic [MANT_W-1:0] value);
    logic [4:0] count;
    logic found;
    count = 5'(MANT_W);
    found = 1'b0;
    for (int i = MANT_W - 1; i >= 0; i--) begin
      if (!found && value[i]) begin
        count = 5'(MANT_W - 1 - i);
        found = 1'b1;
      end
    end
    return count;
  endfunction

  // Whether the magnitude moves up by one unit in the last place.
  function automatic logic round_up(input logic [2:0] rm, input logic sign, input logic lsb,
                                    input logic guard, input logic sticky);
    logic up;
    unique case (rm)
      RM_RNE:  up = guard && (sticky || lsb);
      RM_RTZ:  up = 1'b0;
      RM_RDN:  up = sign && (guard || sticky);
      RM_RUP:  up = !sign && (guard || sticky);
      RM_RMM:  up = guard;
      default: up = guard && (sticky || lsb);
    endcase
    return up;
  endfunction

  // Infinity or the largest finite value, as the rounding direction allows.
  function automatic logic [31:0] overflow_value(input logic [2:0] rm, input logic sign);
    logic to_inf;
    unique case (rm)
      RM_RTZ:  to_inf = 1'b0;
      RM_RDN:  to_inf = sign;
      RM_RUP:  to_inf = !sign;
      default: to_inf = 1'b1;
    endcase
    return {sign, to_inf ? INF_BITS[30:0] : MAX_FINITE_BITS[30:0]};
  endfunction

  // Normalized significand for rounding, with bit 31 the integer bit
  localparam int unsigned SIG_W = 32;
  localparam int unsigned SIG_LSB = SIG_W - MANT_W;  // 8

  // DENORMALIZE
  // Shifts a significand below the normal range and gathers its sticky bit, for pipes that
  // register the rounding decision before the increment. The biased exponent is the one a
  // normalized significand would take.
  localparam int unsigned BIASED_W = 12;
  localparam int unsigned EXP_FIELD_W = EXP_W + 2;  // exponent field with carry and overflow room

  typedef struct packed {
    logic [EXP_FIELD_W-1:0] exp_field;
    logic [SIG_W-1:0]       sig;
    logic                   sticky;     // every bit below the guard bit, and the sticky input
  } denorm_t;

  function automatic denorm_t denormalize(input logic signed [BIASED_W-1:0] biased,
                                          input logic [SIG_W-1:0] sig, input logic sticky_in);
    denorm_t out;
    logic [BIASED_W-1:0] denorm;
    logic [SIG_W-1:0] lost;

    denorm = BIASED_W'(BIASED_W'(1) - biased);
    out.sig = sig;
    lost = '0;
    out.exp_field = biased[EXP_FIELD_W-1:0];
    if (biased < BIASED_W'(1)) begin
      out.exp_field = '0;
      if (denorm >= BIASED_W'(SIG_W)) begin
        out.sig = '0;
        lost = sig;
      end else begin
        out.sig = sig >> denorm;
        lost = sig << (BIASED_W'(SIG_W) - denorm);
      end
    end
    out.sticky = sticky_in || (lost != '0) || (out.sig[SIG_LSB-2:0] != '0);
    return out;
  endfunction

endpackage
