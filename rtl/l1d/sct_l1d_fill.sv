// Fill slots of the L1D: refill lines, the answers they owe and their install.
module sct_l1d_fill
  import sct_cfg_pkg::*;
  import sct_pkg::*;
  import sct_mem_pkg::*;
#(
    parameter int unsigned SLOTS = NUM_MSHR + 8,
    parameter int unsigned PRT_ENTRIES = 64,
    localparam int unsigned SLOT_W = $clog2(SLOTS),
    localparam int unsigned PRT_W = $clog2(PRT_ENTRIES),
    localparam int unsigned BEAT_IDX_W = $clog2(BEATS)
) (
    input logic clk_i,
    input logic rst_ni,

    // LOOKUP OF THE REQUEST LINE
    input  line_addr_t             req_line_i,
    output logic                   line_busy_o,    // a slot holds the line
    output logic                   merge_o,        // a miss to the line would merge into a slot
    output logic                   prt_full_o,
    output logic       [PRT_W-1:0] prt_free_idx_o,

    // ALLOCATION
    output logic                    any_free_o,
    output logic       [SLOT_W-1:0] free_idx_o,
    input  logic                    alloc_i,
    input  line_addr_t              alloc_line_i,
    input  logic                    alloc_fence_i, // the running fence waits for the slot

    // PENDING REQUESTS
    input logic                  miss_i,
    input dmem_tag_t             miss_tag_i,
    input logic                  miss_queued_i,  // the miss waits in the miss queue
    input logic                  link_i,         // the queue head takes its slot
    input logic      [PRT_W-1:0] link_prt_i,

    // READ DATA
    input logic                  beat_valid_i,
    input logic [    SLOT_W-1:0] beat_slot_i,
    input logic [BEAT_IDX_W-1:0] beat_idx_i,
    input logic [AXI_DATA_W-1:0] beat_data_i,
    input logic                  beat_err_i,

    // FENCE
    input  logic fence_start_i,
    input  logic fence_stale_i,
    output logic fence_slots_done_o,

    // INSTALL
    output logic                       install_valid_o,
    output line_addr_t                 install_line_o,
    output logic       [LINE_BITS-1:0] install_data_o,

    // ANSWERS
    output logic                      ans_valid_o,
    input  logic                      ans_ready_i,
    output dmem_tag_t                 ans_tag_o,
    output logic      [LINE_BITS-1:0] ans_data_o,
    output logic      [    BEATS-1:0] ans_err_o,

    // FREES
    output logic freed_o,
    output logic answered_o,     // a slot frees unless a miss merges into it
    output logic answer_merge_o  // the request line would merge into the answering slot
);

  typedef logic [SLOT_W-1:0] slot_idx_t;
  typedef logic [PRT_W-1:0] prt_idx_t;

  typedef enum logic [1:0] {
    SLOT_FREE  = 2'd0,
    SLOT_FILL  = 2'd1,  // beats arriving
    SLOT_FULL  = 2'd2,  // every beat in, waiting for the fill engine
    SLOT_TAKEN = 2'd3   // in the fill engine
  } slot_state_e;

  // SLOT TABLE
  slot_state_e state_q[SLOTS];
  line_addr_t line_q[SLOTS];
  logic [SLOTS-1:0] stale_q;
  logic [SLOTS-1:0] closed_q;  // installed, or past the cycle it would have installed
  logic [SLOTS-1:0] fence_q;
  logic [BEATS-1:0] err_q[SLOTS];

  // PENDING-REQUEST TABLE
  logic [PRT_ENTRIES-1:0] prt_valid_q;
  logic [PRT_ENTRIES-1:0] prt_linked_q;
  slot_idx_t prt_slot_q[PRT_ENTRIES];
  dmem_tag_t prt_tag_q[PRT_ENTRIES];

  // LOOKUPS
  logic [SLOTS-1:0] slot_busy;
  logic [SLOTS-1:0] slot_match;
  logic [SLOTS-1:0] slot_merge;
  slot_idx_t merge_idx;
  prt_idx_t prt_free_idx;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      slot_busy[s]  = (state_q[s] != SLOT_FREE);
      slot_match[s] = slot_busy[s] && (line_q[s] == req_line_i);
      slot_merge[s] = slot_match[s] && !stale_q[s] && !closed_q[s];
    end
    any_free_o = 1'b0;
    free_idx_o = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (!slot_busy[s]) begin
        any_free_o = 1'b1;
        free_idx_o = slot_idx_t'(s);
      end
    end
    merge_idx = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_merge[s]) merge_idx = slot_idx_t'(s);
    end
    prt_free_idx = '0;
    for (int e = PRT_ENTRIES - 1; e >= 0; e--) begin
      if (!prt_valid_q[e]) prt_free_idx = prt_idx_t'(e);
    end
  end

  assign line_busy_o = |slot_match;
  assign merge_o = |slot_merge;
  assign prt_full_o = &prt_valid_q;
  assign prt_free_idx_o = prt_free_idx;

  // BEAT BANKS
  logic      [     BEATS-1:0] bank_write;
  logic      [     BEATS-1:0] bank_ce;
  slot_idx_t                  bank_addr  [BEATS];
  logic      [AXI_DATA_W-1:0] bank_rdata [BEATS];
  logic                       beat_last;

  assign beat_last = beat_valid_i && (beat_idx_i == BEAT_IDX_W'(BEATS - 1));

  // FILL ENGINE
  typedef enum logic [1:0] {
    FE_IDLE   = 2'd0,
    FE_LOAD   = 2'd1,
    FE_ANSWER = 2'd2
  } fe_state_e;

  fe_state_e                   fe_state_q;
  slot_idx_t                   fe_slot_q;
  logic      [      BEATS-1:0] fe_need_q;
  logic      [      BEATS-1:0] fe_pend_q;
  logic                        fe_first_q;  // the first answer cycle, in which the line installs
  logic                        fe_install_q;
  logic      [  LINE_BITS-1:0] fill_buf_q;
  logic                        fe_any_full;
  slot_idx_t                   fe_pick;
  slot_idx_t                   wait_slot_q    [SLOTS];  // full slots in completion order
  slot_idx_t                   wait_head_q;
  slot_idx_t                   wait_tail_q;
  logic      [     SLOT_W:0]   wait_count_q;
  logic                        wait_push;
  logic                        fe_start;
  logic                        fe_fast;
  logic                        fe_go;  // the engine is free for a slot this cycle
  logic      [     SLOT_W:0]   wait_count_go;
  logic      [     SLOT_W:0]   wait_count_stay;
  logic      [      BEATS-1:0] fe_read;
  logic      [      BEATS-1:0] fe_forward;
  logic      [      BEATS-1:0] fe_need_next;
  logic      [PRT_ENTRIES-1:0] ans_match;
  logic                        ans_several;  // more than one entry matches
  prt_idx_t                    ans_idx;
  logic                        ans_fire;
  logic                        fe_answered;
  logic                        fe_merge;
  logic                        fe_done;
  logic      [  LINE_BITS-1:0] fill_line;
  logic                        install_ok;

  // WAITING SLOTS
  // Full slots are taken in the order their last beats arrived. Taking the slot in the R
  // register ahead of them would let a stream of lines with several answers each keep a
  // waiting slot out of the engine for good.
  assign fe_any_full = (wait_count_q != '0);
  assign fe_pick = (wait_head_q < slot_idx_t'(SLOTS)) ? wait_slot_q[wait_head_q] : '0;

  // A line whose last beat is in the R register is taken at once when no slot waits, with that
  // beat forwarded and the other banks read in the same cycle.
  assign fe_go = (fe_state_q == FE_IDLE) || fe_done;
  assign fe_fast = beat_last && !fe_any_full && fe_go;
  assign fe_start = fe_any_full && ((fe_state_q == FE_IDLE) || fe_done);
  assign wait_push = beat_last && !fe_fast;

  // The count is formed for both values of fe_go, which settles late in the cycle, so that
  // fe_go only selects. With no slot waiting, a go takes the line in the R register at once.
  assign wait_count_go = fe_any_full ?
      wait_count_q + (SLOT_W + 1)'(beat_last) - (SLOT_W + 1)'(1) : '0;
  assign wait_count_stay = wait_count_q + (SLOT_W + 1)'(beat_last);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wait_head_q  <= '0;
      wait_tail_q  <= '0;
      wait_count_q <= '0;
    end else begin
      if (wait_push) begin
        wait_tail_q <= (wait_tail_q == slot_idx_t'(SLOTS - 1)) ? '0 : wait_tail_q + slot_idx_t'(1);
      end
      if (fe_start) begin
        wait_head_q <= (wait_head_q == slot_idx_t'(SLOTS - 1)) ? '0 : wait_head_q + slot_idx_t'(1);
      end
      wait_count_q <= fe_go ? wait_count_go : wait_count_stay;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wait_push) wait_slot_q[wait_tail_q] <= beat_slot_i;
  end

  assign fe_forward = fe_fast ? BEATS'(1) << (BEATS - 1) : '0;

  for (genvar b = 0; b < BEATS; b++) begin : g_bank
    assign bank_write[b] = beat_valid_i && (beat_idx_i == BEAT_IDX_W'(b));
    assign fe_read[b] = fe_fast ? !bank_write[b] :
        ((fe_state_q == FE_LOAD) && fe_need_q[b] && !bank_write[b]);
    assign bank_ce[b] = bank_write[b] || fe_read[b];
    assign bank_addr[b] = (bank_write[b] || fe_fast) ? beat_slot_i : fe_slot_q;

    sct_ram_sp #(
        .DEPTH(SLOTS),
        .WIDTH(AXI_DATA_W)
    ) u_bank (
        .clk_i  (clk_i),
        .ce_i   (bank_ce[b]),
        .we_i   (bank_write[b]),
        .addr_i (bank_addr[b]),
        .wdata_i(beat_data_i),
        .rdata_o(bank_rdata[b])
    );
  end

  assign fe_need_next = fe_need_q & ~fe_read;

  // Banks read in the previous cycle come straight from the RAM, and the line register keeps
  // them for the later answers.
  always_comb begin
    for (int b = 0; b < BEATS; b++) begin
      fill_line[b*AXI_DATA_W+:AXI_DATA_W] = fe_pend_q[b] ? bank_rdata[b] :
          fill_buf_q[b*AXI_DATA_W+:AXI_DATA_W];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int b = 0; b < BEATS; b++) begin
      fill_buf_q[b*AXI_DATA_W+:AXI_DATA_W] <= fe_forward[b] ? beat_data_i :
          fill_line[b*AXI_DATA_W+:AXI_DATA_W];
    end
  end

  // More than one bit set, by a balanced tree of pairs that carry "any" and "several". A prefix
  // OR over the entries was built as a ripple chain on the path into the next slot choice.
  localparam int unsigned TREE_LEVELS = $clog2(PRT_ENTRIES);
  localparam int unsigned TREE_W = 1 << TREE_LEVELS;

  function automatic logic several(input logic [PRT_ENTRIES-1:0] bits);
    logic [TREE_W-1:0] any_set;
    logic [TREE_W-1:0] several_set;
    logic              pair_both;
    any_set = TREE_W'(bits);
    several_set = '0;
    for (int level = 1; level <= TREE_LEVELS; level++) begin
      for (int i = 0; i < TREE_W / 2; i++) begin
        if (i < (TREE_W >> level)) begin
          pair_both = any_set[2*i] && any_set[2*i+1];
          several_set[i] = several_set[2*i] || several_set[2*i+1] || pair_both;
          any_set[i] = any_set[2*i] || any_set[2*i+1];
        end
      end
    end
    return several_set[0];
  endfunction

  always_comb begin
    for (int e = 0; e < PRT_ENTRIES; e++) begin
      ans_match[e] = prt_valid_q[e] && prt_linked_q[e] && (prt_slot_q[e] == fe_slot_q);
    end
    ans_idx = '0;
    for (int e = PRT_ENTRIES - 1; e >= 0; e--) begin
      if (ans_match[e]) ans_idx = prt_idx_t'(e);
    end
    ans_several = several(ans_match);
  end

  // Slot indices never pass SLOTS - 1, but the table is not a power of two deep, so the reads
  // are guarded to keep synthesis from choosing a value for the rows that do not exist.
  assign ans_valid_o = (fe_state_q == FE_ANSWER) && (|ans_match);
  assign ans_tag_o = prt_tag_q[ans_idx];
  assign ans_data_o = fill_line;
  assign ans_err_o = (fe_slot_q < slot_idx_t'(SLOTS)) ? err_q[fe_slot_q] : '0;
  assign ans_fire = ans_valid_o && ans_ready_i;

  assign install_valid_o = (fe_state_q == FE_ANSWER) && fe_first_q && fe_install_q;
  assign install_line_o = (fe_slot_q < slot_idx_t'(SLOTS)) ? line_q[fe_slot_q] : '0;
  assign install_data_o = fill_line;

  // A slot frees once nothing is left to answer and no request merges into it this cycle.
  // The last answer is told apart by a second match rather than by the answered index, which
  // keeps the picked entry off the path into the next slot choice.
  assign fe_answered = (fe_state_q == FE_ANSWER) && (!(|ans_match) ||
      (ans_ready_i && !ans_several));
  assign fe_merge = (fe_slot_q < slot_idx_t'(SLOTS)) ? slot_merge[fe_slot_q] : 1'b0;
  assign fe_done = fe_answered && !(miss_i && fe_merge);
  assign freed_o = fe_done;
  assign answered_o = fe_answered;
  assign answer_merge_o = fe_merge;

  // The install is decided a cycle ahead, from the error beats and the stale mark as they stand
  // after this cycle. An invalidation in the install cycle itself removes the line again.
  always_comb begin
    if (fe_fast) begin
      install_ok = !beat_err_i && !fence_stale_i && ((beat_slot_i < slot_idx_t'(SLOTS)) ?
          ((err_q[beat_slot_i] == '0) && !stale_q[beat_slot_i]) : 1'b0);
    end else begin
      install_ok = !fence_stale_i && ((fe_slot_q < slot_idx_t'(SLOTS)) ?
          ((err_q[fe_slot_q] == '0) && !stale_q[fe_slot_q]) : 1'b0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fe_state_q   <= FE_IDLE;
      fe_slot_q    <= '0;
      fe_need_q    <= '0;
      fe_pend_q    <= '0;
      fe_first_q   <= 1'b0;
      fe_install_q <= 1'b0;
    end else begin
      fe_pend_q  <= fe_read;
      fe_first_q <= 1'b0;
      case (fe_state_q)
        FE_LOAD: begin
          fe_need_q <= fe_need_next;
          if (fe_need_next == '0) begin
            fe_state_q   <= FE_ANSWER;
            fe_first_q   <= 1'b1;
            fe_install_q <= install_ok;
          end
        end
        FE_ANSWER: begin
          if (fe_done) fe_state_q <= FE_IDLE;
        end
        default: fe_state_q <= FE_IDLE;
      endcase
      if (fe_fast) begin
        fe_state_q   <= FE_ANSWER;
        fe_slot_q    <= beat_slot_i;
        fe_need_q    <= '0;
        fe_first_q   <= 1'b1;
        fe_install_q <= install_ok;
      end else if (fe_start) begin
        fe_state_q <= FE_LOAD;
        fe_slot_q  <= fe_pick;
        fe_need_q  <= '1;
      end
    end
  end

  // SLOT STATE
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int s = 0; s < SLOTS; s++) state_q[s] <= SLOT_FREE;
      stale_q  <= '0;
      closed_q <= '0;
      fence_q  <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (fence_stale_i && slot_busy[s]) stale_q[s] <= 1'b1;
        if (fence_start_i && slot_busy[s]) fence_q[s] <= 1'b1;
      end
      if (beat_last) state_q[beat_slot_i] <= SLOT_FULL;
      if (fe_fast) state_q[beat_slot_i] <= SLOT_TAKEN;
      else if (fe_start) state_q[fe_pick] <= SLOT_TAKEN;
      if ((fe_state_q == FE_ANSWER) && fe_first_q) closed_q[fe_slot_q] <= 1'b1;
      if (fe_done) begin
        state_q[fe_slot_q] <= SLOT_FREE;
        stale_q[fe_slot_q] <= 1'b0;
        fence_q[fe_slot_q] <= 1'b0;
      end
      if (alloc_i) begin
        state_q[free_idx_o]  <= SLOT_FILL;
        stale_q[free_idx_o]  <= 1'b0;
        closed_q[free_idx_o] <= 1'b0;
        fence_q[free_idx_o]  <= fence_start_i || alloc_fence_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      line_q[free_idx_o] <= alloc_line_i;
      err_q[free_idx_o]  <= '0;
    end
    if (beat_valid_i) err_q[beat_slot_i][beat_idx_i] <= beat_err_i;
  end

  assign fence_slots_done_o = (fence_q == '0);

  // PENDING-REQUEST TABLE STATE
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      prt_valid_q  <= '0;
      prt_linked_q <= '0;
    end else begin
      if (ans_fire) prt_valid_q[ans_idx] <= 1'b0;
      if (link_i) prt_linked_q[link_prt_i] <= 1'b1;
      if (miss_i) begin
        prt_valid_q[prt_free_idx]  <= 1'b1;
        prt_linked_q[prt_free_idx] <= !miss_queued_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (link_i) prt_slot_q[link_prt_i] <= free_idx_o;
    if (miss_i) begin
      prt_tag_q[prt_free_idx]  <= miss_tag_i;
      prt_slot_q[prt_free_idx] <= merge_o ? merge_idx : free_idx_o;
    end
  end

endmodule
