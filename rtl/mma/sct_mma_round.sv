// Final add, normalization and binary32 rounding of one dot product.
module sct_mma_round
  import sct_fp_pkg::*;
(
    input  logic        clk_i,
    input  logic        advance_i,
    input  logic [32:0] sum_i,
    input  logic [32:0] carry_i,
    input  logic        truncated_i,     // an addend lost bits on the grid
    input  logic [ 8:0] max_exp_i,       // E with a bias of 256
    input  logic        special_i,
    input  logic        special_nv_i,
    input  logic [31:0] special_word_i,
    input  logic [ 2:0] rm_i,
    output logic [31:0] result_o,
    output logic [ 4:0] flags_o
);

  localparam int unsigned MAG_W = 32;
  localparam int unsigned LIMIT_W = 10;
  localparam int unsigned COUNT_W = 6;
  // The binary32 LSB of a subnormal (2^-149) reaches bit 8 of the window after a left shift of
  // E + 130, which is the biased E less 126.
  localparam int unsigned LIMIT_OFFSET = 126;

  function automatic logic [COUNT_W-1:0] lead_zeros(input logic [MAG_W-1:0] value);
    logic [COUNT_W-1:0] count;
    logic found;
    count = COUNT_W'(MAG_W);
    found = 1'b0;
    for (int i = MAG_W - 1; i >= 0; i--) begin
      if (!found && value[i]) begin
        count = COUNT_W'(MAG_W - 1 - i);
        found = 1'b1;
      end
    end
    return count;
  endfunction

  // STAGE 4: CARRY-PROPAGATE ADD, MAGNITUDE
  logic [32:0] total;
  logic [MAG_W-1:0] magnitude;
  logic signed [LIMIT_W-1:0] limit;

  assign total = sum_i + carry_i;
  assign magnitude = total[32] ? MAG_W'(-total) : total[MAG_W-1:0];
  assign limit = $signed({1'b0, max_exp_i}) - LIMIT_W'(LIMIT_OFFSET);

  logic [MAG_W-1:0] s4_magnitude_q;
  logic s4_sign_q;
  logic signed [LIMIT_W-1:0] s4_limit_q;
  logic s4_truncated_q;
  logic s4_special_q;
  logic s4_special_nv_q;
  logic [31:0] s4_special_word_q;
  logic [2:0] s4_rm_q;

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      s4_magnitude_q    <= magnitude;
      s4_sign_q         <= total[32];
      s4_limit_q        <= limit;
      s4_truncated_q    <= truncated_i;
      s4_special_q      <= special_i;
      s4_special_nv_q   <= special_nv_i;
      s4_special_word_q <= special_word_i;
      s4_rm_q           <= rm_i;
    end
  end

  // STAGE 5: NORMALIZE OR DENORMALIZE
  logic [COUNT_W-1:0] zeros;
  logic right;
  logic [LIMIT_W-1:0] right_amount;
  logic [COUNT_W-1:0] left_limit;
  logic [COUNT_W-1:0] left_amount;
  logic [MAG_W-1:0] window;
  logic [MAG_W-1:0] lost;
  logic [LIMIT_W-1:0] exp_base;

  assign zeros = lead_zeros(s4_magnitude_q);
  assign right = s4_limit_q < 0;
  assign right_amount = LIMIT_W'(-s4_limit_q);
  assign left_limit = (s4_limit_q > LIMIT_W'(MAG_W)) ? COUNT_W'(MAG_W) : COUNT_W'(s4_limit_q);
  assign left_amount = (left_limit < zeros) ? left_limit : zeros;

  always_comb begin
    if (right) begin
      if (right_amount >= LIMIT_W'(MAG_W)) begin
        window = '0;
        lost   = s4_magnitude_q;
      end else begin
        window = s4_magnitude_q >> right_amount;
        lost   = s4_magnitude_q & ~({MAG_W{1'b1}} << right_amount);
      end
      exp_base = '0;
    end else begin
      window   = s4_magnitude_q << left_amount;
      lost     = '0;
      exp_base = LIMIT_W'(s4_limit_q) - LIMIT_W'(left_amount);
    end
  end

  logic [MAG_W-1:0] s5_window_q;
  logic s5_lost_q;
  logic [LIMIT_W-1:0] s5_exp_base_q;  // exponent field less one for a normal window, else 0
  logic s5_zero_q;
  logic s5_sign_q;
  logic s5_truncated_q;
  logic s5_special_q;
  logic s5_special_nv_q;
  logic [31:0] s5_special_word_q;
  logic [2:0] s5_rm_q;

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      s5_window_q       <= window;
      s5_lost_q         <= lost != '0;
      s5_exp_base_q     <= exp_base;
      s5_zero_q         <= s4_magnitude_q == '0;
      s5_sign_q         <= s4_sign_q;
      s5_truncated_q    <= s4_truncated_q;
      s5_special_q      <= s4_special_q;
      s5_special_nv_q   <= s4_special_nv_q;
      s5_special_word_q <= s4_special_word_q;
      s5_rm_q           <= s4_rm_q;
    end
  end

  // STAGE 6: ROUND
  logic guard;
  logic sticky;
  logic increment;
  logic [LIMIT_W+FRAC_W-1:0] rounded;
  logic overflow;
  logic inexact;
  logic unbounded_carry;
  logic tiny;
  logic [31:0] result;
  logic [4:0] flags;

  assign guard = s5_window_q[SIG_LSB-1];
  assign sticky = (s5_window_q[SIG_LSB-2:0] != '0) || s5_lost_q;
  assign increment = round_up(s5_rm_q, s5_sign_q, s5_window_q[SIG_LSB], guard, sticky);
  assign rounded = {s5_exp_base_q, FRAC_W'(0)} + (LIMIT_W + FRAC_W)'(s5_window_q[MAG_W-1:SIG_LSB])
      + (LIMIT_W + FRAC_W)'(increment);
  assign overflow = rounded[LIMIT_W+FRAC_W-1:FRAC_W] >= LIMIT_W'(EXP_MAX);
  assign inexact = guard || sticky;

  // A window with its leading one in bit 30 lies in [2^-127, 2^-126). It is not tiny when
  // rounding one bit lower, as an unbounded exponent would, carries it to 2^-126.
  assign unbounded_carry = s5_window_q[MAG_W-2] && (&s5_window_q[MAG_W-2:SIG_LSB-1]) && round_up(
      s5_rm_q,
      s5_sign_q,
      s5_window_q[SIG_LSB-1],
      s5_window_q[SIG_LSB-2],
      (s5_window_q[SIG_LSB-3:0] != '0) || s5_lost_q
  );
  assign tiny = !s5_window_q[MAG_W-1] && !unbounded_carry;

  always_comb begin
    flags = '0;
    if (s5_special_q) begin
      result = s5_special_word_q;
      flags[FLAG_NV] = s5_special_nv_q;
    end else if (s5_zero_q) begin
      result = {s5_rm_q == RM_RDN, 31'd0};
      flags[FLAG_NX] = s5_truncated_q;
    end else if (overflow) begin
      result = overflow_value(s5_rm_q, s5_sign_q);
      flags[FLAG_OF] = 1'b1;
      flags[FLAG_NX] = 1'b1;
    end else begin
      result = {s5_sign_q, rounded[EXP_W+FRAC_W-1:0]};
      flags[FLAG_NX] = inexact || s5_truncated_q;
      flags[FLAG_UF] = tiny && (inexact || s5_truncated_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      result_o <= result;
      flags_o  <= flags;
    end
  end

endmodule
