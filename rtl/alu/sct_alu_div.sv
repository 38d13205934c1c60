// Divide queue and radix-2 divider for whole warps, beside the main integer pipe.
module sct_alu_div
  import sct_cfg_pkg::*;
  import sct_pkg::*;
  import sct_alu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // BEATS IN
    input  logic       in_valid_i,
    input  logic       in_beat_i,
    input  alu_func_e  in_func_i,
    input  lwarp_id_t  in_warp_i,
    input  lane_mask_t in_mask_i,
    input  reg_t       in_rd_i,
    input  logic       in_rd_we_i,
    input  half_data_t in_a_i,
    input  half_data_t in_b_i,
    output logic       in_ready_o,
    output logic       start_o,

    // RESULT OUT
    output logic       out_valid_o,
    output lwarp_id_t  out_warp_o,
    output lane_mask_t out_mask_o,
    output reg_t       out_rd_o,
    output logic       out_rd_we_o,
    output warp_data_t out_data_o,
    input  logic       out_take_i
);

  localparam int unsigned DEPTH = 2;  // queued divides, besides the one in the divider
  localparam int unsigned SLOT_W = $clog2(DEPTH);
  localparam int unsigned STEPS = 32;
  localparam int unsigned COUNT_W = $clog2(STEPS);

  typedef enum logic [1:0] {
    DIV_IDLE,
    DIV_RUN,
    DIV_FIX,
    DIV_DONE
  } div_state_e;

  typedef struct packed {
    alu_func_e  func;
    lwarp_id_t  warp;
    lane_mask_t mask;
    reg_t       rd;
    logic       rd_we;
  } div_head_t;

  // QUEUE
  // An entry is claimed by beat 0 and complete after beat 1, which always follows it.
  logic       [ DEPTH-1:0] used_q;
  logic       [ DEPTH-1:0] full_q;
  logic       [SLOT_W-1:0] write_q;
  logic       [SLOT_W-1:0] read_q;
  div_head_t  [ DEPTH-1:0] queue_head_q;

  div_state_e              state_q;
  logic                    accept;
  logic                    start;

  assign in_ready_o = in_beat_i || !used_q[write_q];
  assign accept = in_valid_i && in_ready_o;
  // The next queued divide starts in the cycle the finished one leaves, so a full queue
  // never refuses a divide while the divider is free.
  assign start = (state_q == DIV_IDLE || (state_q == DIV_DONE && out_take_i)) && full_q[read_q];
  assign start_o = start;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      used_q  <= '0;
      full_q  <= '0;
      write_q <= '0;
      read_q  <= '0;
    end else begin
      if (accept && !in_beat_i) used_q[write_q] <= 1'b1;
      if (accept && in_beat_i) begin
        full_q[write_q] <= 1'b1;
        write_q         <= write_q + 1'b1;
      end
      if (start) begin
        used_q[read_q] <= 1'b0;
        full_q[read_q] <= 1'b0;
        read_q         <= read_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept && !in_beat_i) begin
      queue_head_q[write_q].func  <= in_func_i;
      queue_head_q[write_q].warp  <= in_warp_i;
      queue_head_q[write_q].mask  <= in_mask_i;
      queue_head_q[write_q].rd    <= in_rd_i;
      queue_head_q[write_q].rd_we <= in_rd_we_i;
    end
  end

  // SEQUENCE
  logic       [  COUNT_W-1:0] count_q;
  div_head_t                  head_q;
  word_t      [WARP_SIZE-1:0] quo_q;  // dividend shifting out, quotient shifting in
  word_t      [WARP_SIZE-1:0] rem_q;
  word_t      [WARP_SIZE-1:0] divisor_q;
  lane_mask_t                 quo_neg_q;
  lane_mask_t                 rem_neg_q;
  lane_mask_t                 by_zero_q;
  div_head_t                  next_head;
  logic                       signed_op;
  logic                       take_rem;

  assign next_head = queue_head_q[read_q];
  assign signed_op = next_head.func inside {ALU_DIV, ALU_REM};
  assign take_rem  = head_q.func inside {ALU_REM, ALU_REMU};

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= DIV_IDLE;
      count_q <= '0;
    end else begin
      case (state_q)
        DIV_IDLE: begin
          if (start) state_q <= DIV_RUN;
          count_q <= '0;
        end
        DIV_RUN: begin
          count_q <= count_q + 1'b1;
          if (count_q == COUNT_W'(STEPS - 1)) state_q <= DIV_FIX;
        end
        DIV_FIX: state_q <= DIV_DONE;
        DIV_DONE: begin
          if (start) state_q <= DIV_RUN;
          else if (out_take_i) state_q <= DIV_IDLE;
          count_q <= '0;
        end
        default: state_q <= DIV_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) head_q <= next_head;
  end

  // LANES
  // Operands are loaded as magnitudes with their signs kept aside; the last step restores
  // the signs and the RISC-V results for a zero divisor.
  for (genvar i = 0; i < WARP_SIZE; i++) begin : g_lane
    localparam int unsigned HALF = i / HALF_LANES;
    localparam int unsigned SLOT = i % HALF_LANES;

    word_t [DEPTH-1:0] queue_a_q;
    word_t [DEPTH-1:0] queue_b_q;
    word_t             dividend;
    word_t             divisor;
    logic              dividend_neg;
    logic              divisor_neg;
    logic  [     32:0] shifted;
    logic  [     32:0] trial;
    word_t             chosen;
    logic              negate;

    assign dividend = queue_a_q[read_q];
    assign divisor = queue_b_q[read_q];
    assign dividend_neg = signed_op && dividend[31];
    assign divisor_neg = signed_op && divisor[31];

    assign shifted = {rem_q[i], quo_q[i][31]};
    assign trial = shifted - {1'b0, divisor_q[i]};

    assign chosen = take_rem ? rem_q[i] : quo_q[i];
    assign negate = take_rem ? rem_neg_q[i] : quo_neg_q[i];

    always_ff @(posedge clk_i) begin
      if (accept && in_beat_i == 1'(HALF)) begin
        queue_a_q[write_q] <= in_a_i[SLOT];
        queue_b_q[write_q] <= in_b_i[SLOT];
      end
    end

    always_ff @(posedge clk_i) begin
      if (start) begin
        quo_q[i]     <= dividend_neg ? -dividend : dividend;
        divisor_q[i] <= divisor_neg ? -divisor : divisor;
        rem_q[i]     <= '0;
        quo_neg_q[i] <= dividend_neg != divisor_neg;
        rem_neg_q[i] <= dividend_neg;
        by_zero_q[i] <= divisor == '0;
      end else if (state_q == DIV_RUN) begin
        if (!trial[32]) begin
          rem_q[i] <= trial[31:0];
          quo_q[i] <= {quo_q[i][30:0], 1'b1};
        end else begin
          rem_q[i] <= shifted[31:0];
          quo_q[i] <= {quo_q[i][30:0], 1'b0};
        end
      end else if (state_q == DIV_FIX) begin
        if (by_zero_q[i] && !take_rem) quo_q[i] <= '1;
        else quo_q[i] <= negate ? -chosen : chosen;
      end
    end
  end

  assign out_valid_o = state_q == DIV_DONE;
  assign out_warp_o  = head_q.warp;
  assign out_mask_o  = head_q.mask;
  assign out_rd_o    = head_q.rd;
  assign out_rd_we_o = head_q.rd_we;
  assign out_data_o  = quo_q;

endmodule
