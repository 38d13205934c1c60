// Gather slots of global atomics: one lane per request, one writeback per instruction.
module sct_lsu_atom
  import sct_cfg_pkg::*;
  import sct_pkg::*;
  import sct_mem_pkg::*;
#(
    parameter  int unsigned SLOTS  = 4,
    localparam int unsigned SLOT_W = $clog2(SLOTS),
    localparam int unsigned FREE_W = $clog2(SLOTS + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input gen_t gen_i [NUM_WARPS],

    // INSTRUCTION ENTRY
    input  logic                    alloc_i,
    // The slot keeps only the fields a writeback needs.
    /* verilator lint_off UNUSEDSIGNAL */
    input  lsu_inst_t               alloc_inst_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  gen_t                    alloc_gen_i,
    input  lane_mask_t              alloc_mis_i,   // misaligned lanes of the first pass
    output logic       [FREE_W-1:0] free_o,        // free slots
    output logic       [SLOT_W-1:0] slot_idx_o,

    // LANE ACCEPTED BY THE L1D
    input logic              lane_done_i,
    input logic [SLOT_W-1:0] lane_slot_i,
    input logic [       4:0] lane_i,
    input logic              lane_final_i,

    // REPLAY ENTRIES DROPPED BY AN ABORT
    input logic [SLOTS-1:0] drop_acc_i,

    // RESPONSES
    input logic            at_valid_i,
    // The upper tag bits are zero for atomics.
    /* verilator lint_off UNUSEDSIGNAL */
    input dmem_tag_t       at_tag_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      [4:0] at_lane_i,
    input word_t           at_data_i,
    input logic            at_err_i,

    // ACQUIRE FENCE
    output logic              fence_req_o,
    output logic [SLOT_W-1:0] fence_slot_o,
    input  logic              fence_gnt_i,
    input  logic              fence_done_i,
    input  logic [SLOT_W-1:0] fence_done_slot_i,

    // WRITEBACK
    output logic                   wb_valid_o,
    output logic      [PART_W-1:0] wb_part_o,
    output lsu_wb_t                wb_o,
    output lsu_trap_t              wb_trap_o,
    input  logic                   wb_gnt_i
);

  typedef enum logic [1:0] {
    AQ_NONE   = 2'd0,
    AQ_QUEUED = 2'd1,
    AQ_DONE   = 2'd2
  } aq_state_e;

  logic       [ SLOTS-1:0] valid_q;
  logic       [ SLOTS-1:0] acc_q;
  lane_mask_t              expect_q                                      [SLOTS];
  lane_mask_t              done_q                                        [SLOTS];
  lane_mask_t              err_q                                         [SLOTS];
  lane_mask_t              mis_q                                         [SLOTS];
  warp_data_t              data_q                                        [SLOTS];
  warp_id_t                warp_q                                        [SLOTS];
  lwarp_id_t               lwarp_q                                       [SLOTS];
  logic       [PART_W-1:0] part_q                                        [SLOTS];
  gen_t                    gen_q                                         [SLOTS];
  reg_t                    rd_q                                          [SLOTS];
  logic       [ SLOTS-1:0] rd_we_q;
  word_t                   pc_q                                          [SLOTS];
  logic       [ SLOTS-1:0] aq_q;
  aq_state_e               aq_state_q                                    [SLOTS];

  logic       [ SLOTS-1:0] stale;
  logic       [ SLOTS-1:0] back;  // every accepted lane has its response
  logic       [ SLOTS-1:0] want_fence;
  logic       [ SLOTS-1:0] ready;
  logic       [SLOT_W-1:0] wb_slot;

  always_comb begin
    free_o = FREE_W'($countones(~valid_q));
    slot_idx_o = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (!valid_q[s]) slot_idx_o = SLOT_W'(s);
    end
    for (int s = 0; s < SLOTS; s++) begin
      stale[s] = valid_q[s] && (gen_q[s] != gen_i[warp_q[s]]);
      back[s] = valid_q[s] && (done_q[s] == expect_q[s]);
      want_fence[s] = back[s] && acc_q[s] && !stale[s] && aq_q[s] && (aq_state_q[s] == AQ_NONE);
      ready[s] = back[s] && acc_q[s] && !stale[s] && (!aq_q[s] || (aq_state_q[s] == AQ_DONE));
    end
    fence_slot_o = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (want_fence[s]) fence_slot_o = SLOT_W'(s);
    end
    wb_slot = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (ready[s]) wb_slot = SLOT_W'(s);
    end
  end

  assign fence_req_o = |want_fence;
  assign wb_valid_o  = |ready;
  assign wb_part_o   = part_q[wb_slot];

  always_comb begin
    wb_o           = '0;
    wb_o.warp      = lwarp_q[wb_slot];
    wb_o.rd        = rd_q[wb_slot];
    wb_o.rd_we     = rd_we_q[wb_slot];
    wb_o.mask      = expect_q[wb_slot] & ~err_q[wb_slot];
    wb_o.whole     = 1'b1;
    wb_o.data      = data_q[wb_slot];
    wb_o.last      = 1'b1;
    wb_o.rclass    = RETIRE_ATOMIC;
    wb_trap_o.warp = warp_q[wb_slot];
    wb_trap_o.pc   = pc_q[wb_slot];
    // Misaligned lanes come first and leave the atomic faults unreported.
    if (mis_q[wb_slot] != '0) begin
      wb_trap_o.mask  = mis_q[wb_slot];
      wb_trap_o.cause = CAUSE_STORE_MISALIGNED;
    end else begin
      wb_trap_o.mask  = err_q[wb_slot];
      wb_trap_o.cause = CAUSE_ATOMIC_FAULT;
    end
  end

  logic [SLOT_W-1:0] at_slot;

  assign at_slot = SLOT_W'(at_tag_i);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_q <= '0;
      acc_q   <= '0;
      for (int s = 0; s < SLOTS; s++) aq_state_q[s] <= AQ_NONE;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (stale[s] && back[s]) valid_q[s] <= 1'b0;
      end
      acc_q <= acc_q | drop_acc_i;
      if (lane_done_i && lane_final_i) acc_q[lane_slot_i] <= 1'b1;
      if (fence_req_o && fence_gnt_i) aq_state_q[fence_slot_o] <= AQ_QUEUED;
      if (fence_done_i) aq_state_q[fence_done_slot_i] <= AQ_DONE;
      if (wb_valid_o && wb_gnt_i) valid_q[wb_slot] <= 1'b0;
      if (alloc_i) begin
        valid_q[slot_idx_o]    <= 1'b1;
        acc_q[slot_idx_o]      <= 1'b0;
        aq_state_q[slot_idx_o] <= AQ_NONE;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      expect_q[slot_idx_o] <= '0;
      done_q[slot_idx_o]   <= '0;
      err_q[slot_idx_o]    <= '0;
      mis_q[slot_idx_o]    <= alloc_mis_i;
      warp_q[slot_idx_o]   <= alloc_inst_i.warp;
      lwarp_q[slot_idx_o]  <= alloc_inst_i.lwarp;
      part_q[slot_idx_o]   <= alloc_inst_i.part;
      gen_q[slot_idx_o]    <= alloc_gen_i;
      rd_q[slot_idx_o]     <= alloc_inst_i.rd;
      rd_we_q[slot_idx_o]  <= alloc_inst_i.rd_we;
      pc_q[slot_idx_o]     <= alloc_inst_i.pc;
      aq_q[slot_idx_o]     <= alloc_inst_i.mem.aq;
    end
    if (lane_done_i) expect_q[lane_slot_i][lane_i] <= 1'b1;
    if (at_valid_i) begin
      done_q[at_slot][at_lane_i] <= 1'b1;
      err_q[at_slot][at_lane_i]  <= at_err_i;
      data_q[at_slot][at_lane_i] <= at_data_i;
    end
  end

endmodule
