// Replay queue of one partition: one refused memory instruction per warp and its wake-up.
module sct_sched_replay
  import sct_cfg_pkg::*;
  import sct_pkg::*;
#(
    parameter int unsigned WARPS = WARPS_PER_PARTITION
) (
    input logic clk_i,
    input logic rst_ni,
    input logic refuse_valid_i,
    input lwarp_id_t refuse_warp_i,
    input lane_mask_t refuse_mask_i,
    input wait_res_e refuse_res_i,
    input logic [7:0] refuse_seq_i,
    input logic [5:0] wake_count_i[NUM_WAIT_RES],
    input logic [WARPS-1:0] abort_i,
    input logic [WARPS-1:0] init_i,
    input logic allow_i,  // a collector unit can take a replay
    input logic take_valid_i,  // the picked entry issues
    output logic pick_valid_o,
    output lwarp_id_t pick_warp_o,
    output lane_mask_t pick_mask_o,
    output logic [WARPS-1:0] pending_o,
    output logic [WARPS-1:0] drop_o  // entry retired by an abort
);

  localparam int unsigned SEQ_W = 8;
  localparam int unsigned RANK_W = $clog2(WARPS + 1);
  localparam int unsigned COUNT_W = 6;
  localparam int unsigned RES_SLOTS = 1 << $bits(wait_res_e);  // every encoding, no overrun

  logic       [    WARPS-1:0]            valid_q;
  logic       [    WARPS-1:0]            woken_q;
  wait_res_e                             res_q        [    WARPS];
  lane_mask_t                            mask_q       [    WARPS];
  logic       [    SEQ_W-1:0]            wake_sum_q   [RES_SLOTS];
  logic       [  COUNT_W-1:0]            wake         [RES_SLOTS];

  logic       [    WARPS-1:0]            waiting;
  logic       [    WARPS-1:0][WARPS-1:0] older;
  logic       [    WARPS-1:0]            request;
  logic       [    WARPS-1:0]            grant;
  logic       [    WARPS-1:0]            arrive;
  logic       [    WARPS-1:0]            woken_now;
  logic       [   RANK_W-1:0]            arrive_rank;
  logic                                  arrive_woken;
  logic       [RES_SLOTS-1:0][WARPS-1:0] waiting_on;

  // WAKE SUMS
  always_comb begin
    for (int r = 0; r < RES_SLOTS; r++) wake[r] = (r < NUM_WAIT_RES) ? wake_count_i[r] : '0;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int r = 0; r < RES_SLOTS; r++) wake_sum_q[r] <= '0;
    end else begin
      for (int r = 0; r < RES_SLOTS; r++) wake_sum_q[r] <= wake_sum_q[r] + SEQ_W'(wake[r]);
    end
  end

  // WAITERS PER RESOURCE
  assign waiting = valid_q & ~woken_q;

  always_comb begin
    for (int r = 0; r < RES_SLOTS; r++) begin
      for (int i = 0; i < WARPS; i++) begin
        waiting_on[r][i] = waiting[i] && (res_q[i] == wait_res_e'(r));
      end
    end
  end

  // ARRIVING REFUSAL
  // A refusal that arrives with this cycle's frees of its resource joins the waiters as the
  // youngest, so a free in the arrival cycle is never lost.
  always_comb begin
    arrive_rank = '0;
    for (int i = 0; i < WARPS; i++) begin
      arrive_rank = arrive_rank + RANK_W'(waiting_on[refuse_res_i][i]);
    end
  end

  assign arrive_woken = (refuse_seq_i != wake_sum_q[refuse_res_i]) ||
      (COUNT_W'(arrive_rank) < wake[refuse_res_i]);

  // WAKE OLDEST WAITERS
  for (genvar i = 0; i < WARPS; i++) begin : g_rank
    logic [RANK_W-1:0] rank;

    always_comb begin
      rank = '0;
      for (int j = 0; j < WARPS; j++) begin
        rank = rank + RANK_W'(waiting_on[res_q[i]][j] && older[i][j]);
      end
    end

    assign woken_now[i] = waiting[i] && (COUNT_W'(rank) < wake[res_q[i]]);
    assign arrive[i] = refuse_valid_i && (refuse_warp_i == lwarp_id_t'(i));
  end

  // ENTRIES
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_q <= '0;
      woken_q <= '0;
    end else begin
      for (int i = 0; i < WARPS; i++) begin
        if (init_i[i] || abort_i[i] || (take_valid_i && grant[i])) begin
          valid_q[i] <= 1'b0;
          woken_q[i] <= 1'b0;
        end else if (arrive[i]) begin
          valid_q[i] <= 1'b1;
          woken_q[i] <= arrive_woken;
        end else if (woken_now[i]) begin
          woken_q[i] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < WARPS; i++) begin
      if (arrive[i]) begin
        res_q[i]  <= refuse_res_i;
        mask_q[i] <= refuse_mask_i;
      end
    end
  end

  assign drop_o = abort_i & (valid_q | arrive);

  // REPLAY PICK
  sct_sched_age #(
      .SLOTS(WARPS)
  ) u_age (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .young_valid_i(refuse_valid_i),
      .young_slot_i (refuse_warp_i),
      .request_i    (request),
      .grant_o      (grant),
      .older_o      (older)
  );

  assign request = (allow_i ? (valid_q & woken_q) : '0) & ~abort_i & ~init_i;

  always_comb begin
    pick_warp_o = '0;
    pick_mask_o = '0;
    for (int i = 0; i < WARPS; i++) begin
      if (grant[i]) begin
        pick_warp_o = lwarp_id_t'(i);
        pick_mask_o = mask_q[i];
      end
    end
  end

  assign pick_valid_o = |grant;
  assign pending_o = valid_q;

endmodule
