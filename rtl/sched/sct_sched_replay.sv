// Replay queue of one partition: four refused memory instructions per warp in sequence order.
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
    input mem_seq_t refuse_seq_i,
    input logic [WARPS-1:0] wake_i,  // the LSU wakes the warp's entry waiting on a resource
    input logic [WARPS-1:0] abort_i,
    input logic [WARPS-1:0] init_i,
    input mem_seq_t oldest_i[WARPS],  // oldest unaccepted number, this cycle's acceptance included
    input logic allow_i,  // a collector unit can take a replay
    input logic take_valid_i,  // the picked entry issues
    output logic pick_valid_o,
    output lwarp_id_t pick_warp_o,
    output lane_mask_t pick_mask_o,
    output mem_seq_t pick_seq_o,
    output logic [WARPS-1:0] pending_o,
    output logic [WARPS-1:0][MEM_SLOTS-1:0] drop_o  // entries retired by an abort
);

  typedef logic [MEM_SLOTS-1:0] slots_t;

  slots_t                             valid_q [WARPS];
  slots_t                             woken_q [WARPS];
  slots_t                             behind_q[WARPS];
  lane_mask_t                         mask_q  [WARPS][MEM_SLOTS];
  mem_seq_t                           seq_q   [WARPS][MEM_SLOTS];

  logic       [     WARPS-1:0]        ready;
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [     WARPS-1:0][WARPS-1:0] older;  // the pick needs only the grant
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [     WARPS-1:0]        request;
  logic       [     WARPS-1:0]        grant;
  logic       [     WARPS-1:0]        arrive;
  logic                               arrive_woken;
  logic                               arrive_behind;
  logic       [MEM_SLOT_W-1:0]        arrive_slot;

  assign arrive_slot   = refuse_seq_i[MEM_SLOT_W-1:0];
  assign arrive_behind = (refuse_res_i == WAIT_BEHIND);

  // ARRIVING REFUSAL
  // The LSU sends the wake-up of a refusal at the earliest with the refusal itself. One refused
  // behind an older instruction is woken once that instruction is accepted.
  assign arrive_woken = arrive_behind ? (refuse_seq_i == oldest_i[refuse_warp_i]) :
      wake_i[refuse_warp_i];

  for (genvar i = 0; i < WARPS; i++) begin : g_arrive
    assign ready[i]  = |(valid_q[i] & woken_q[i]);
    assign arrive[i] = refuse_valid_i && (refuse_warp_i == lwarp_id_t'(i));
  end

  // ENTRIES
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int i = 0; i < WARPS; i++) begin
        valid_q[i] <= '0;
        woken_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < WARPS; i++) begin
        for (int s = 0; s < MEM_SLOTS; s++) begin
          if (init_i[i] || abort_i[i] || (take_valid_i && grant[i] && woken_q[i][s])) begin
            valid_q[i][s] <= 1'b0;
            woken_q[i][s] <= 1'b0;
          end else if (arrive[i] && (arrive_slot == MEM_SLOT_W'(s))) begin
            valid_q[i][s] <= 1'b1;
            woken_q[i][s] <= arrive_woken;
          end else if (valid_q[i][s] && !woken_q[i][s]) begin
            if (behind_q[i][s]) begin
              if (seq_q[i][s] == oldest_i[i]) woken_q[i][s] <= 1'b1;
            end else if (wake_i[i]) begin
              woken_q[i][s] <= 1'b1;
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < WARPS; i++) begin
      if (arrive[i]) begin
        mask_q[i][arrive_slot]   <= refuse_mask_i;
        seq_q[i][arrive_slot]    <= refuse_seq_i;
        behind_q[i][arrive_slot] <= arrive_behind;
      end
    end
  end

  for (genvar i = 0; i < WARPS; i++) begin : g_drop
    for (genvar s = 0; s < MEM_SLOTS; s++) begin : g_slot
      assign drop_o[i][s] = abort_i[i] &&
          (valid_q[i][s] || (arrive[i] && (arrive_slot == MEM_SLOT_W'(s))));
    end
  end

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

  assign request = (allow_i ? ready : '0) & ~abort_i & ~init_i;

  // A warp has at most one woken entry, its oldest.
  always_comb begin
    pick_warp_o = '0;
    pick_mask_o = '0;
    pick_seq_o  = '0;
    for (int i = 0; i < WARPS; i++) begin
      for (int s = 0; s < MEM_SLOTS; s++) begin
        if (grant[i] && woken_q[i][s]) begin
          pick_warp_o = lwarp_id_t'(i);
          pick_mask_o = mask_q[i][s];
          pick_seq_o  = seq_q[i][s];
        end
      end
    end
  end

  assign pick_valid_o = |grant;

  for (genvar i = 0; i < WARPS; i++) begin : g_pending
    assign pending_o[i] = |valid_q[i];
  end

endmodule
