// Miss handling of the L1D: MSHRs, pending requests, miss queue, read channel and line fills.
module sct_l1d_miss
  import sct_cfg_pkg::*;
  import sct_pkg::*;
  import sct_mem_pkg::*;
#(
    parameter int unsigned MSHRS = NUM_MSHR,
    parameter int unsigned PRT_ENTRIES = 64,
    parameter int unsigned MQ_ENTRIES = 16
) (
    input logic clk_i,
    input logic rst_ni,
    input logic active_i,

    // LOOKUP OF THE REQUEST LINE
    input  line_addr_t req_line_i,
    output logic       line_busy_o,  // an MSHR or a queued miss holds the line
    output logic       miss_ok_o,    // a load miss to the line can be taken
    input  logic       held_i,       // the request may take an allocation held for it
    output logic       merge_o,      // a miss to the line would merge into an MSHR
    input  logic [HELD_W:0] reserved_i,  // allocations held or freed in the previous cycle

    // LOAD MISS TAKEN
    input logic      miss_i,
    input dmem_tag_t miss_tag_i,

    // ORDERING HOLDS
    output line_addr_t       hold_line_o,
    input  logic             wr_hit_i,
    input  logic       [7:0] wr_alloc_count_i,
    input  logic       [7:0] wr_done_count_i,
    input  logic             at_hit_i,
    input  logic       [7:0] at_alloc_count_i,
    input  logic       [7:0] at_done_count_i,

    // FENCE
    input  logic fence_start_i,
    input  logic fence_stale_i,
    output logic fence_misses_done_o,

    // INSTALL
    output logic                       install_valid_o,
    output line_addr_t                 install_line_o,
    output logic       [LINE_BITS-1:0] install_data_o,

    // ANSWERS OF MERGED REQUESTS
    output logic                      ans_valid_o,
    input  logic                      ans_ready_i,
    output dmem_tag_t                 ans_tag_o,
    output logic      [LINE_BITS-1:0] ans_data_o,
    output logic      [    BEATS-1:0] ans_err_o,

    // FREES
    output logic mshr_freed_o,

    sct_refill_if.l1d refill,
    sct_axi_if.master axi
);

  localparam int unsigned MSHR_W = $clog2(MSHRS);
  localparam int unsigned PRT_W = $clog2(PRT_ENTRIES);
  localparam int unsigned MQ_W = $clog2(MQ_ENTRIES);
  localparam int unsigned BEAT_IDX_W = $clog2(BEATS);

  typedef logic [MSHR_W-1:0] mshr_idx_t;
  typedef logic [PRT_W-1:0] prt_idx_t;
  typedef logic [MQ_W-1:0] mq_idx_t;

  typedef enum logic [2:0] {
    MSHR_FREE = 3'd0,
    MSHR_WAIT = 3'd1,  // AR not yet sent
    MSHR_READ = 3'd2,  // AR sent, beats arriving
    MSHR_FULL = 3'd3,  // every beat written to the fill RAM
    MSHR_FILL = 3'd4   // in the fill engine
  } mshr_state_e;

  // MSHR TABLE
  mshr_state_e                   state_q      [      MSHRS];
  line_addr_t                    mline_q      [      MSHRS];
  logic        [      MSHRS-1:0] stale_q;
  logic        [      MSHRS-1:0] hold_wr_q;
  logic        [            7:0] wr_target_q  [      MSHRS];
  logic        [      MSHRS-1:0] hold_at_q;
  logic        [            7:0] at_target_q  [      MSHRS];
  logic        [      BEATS-1:0] err_q        [      MSHRS];
  logic        [ BEAT_IDX_W-1:0] beat_q       [      MSHRS];
  logic        [      MSHRS-1:0] fence_wait_q;
  logic        [      MSHRS-1:0] hold_stale_q;
  mshr_idx_t                     stale_pred_q [      MSHRS];

  // PENDING-REQUEST TABLE
  logic        [PRT_ENTRIES-1:0] prt_valid_q;
  logic        [PRT_ENTRIES-1:0] prt_linked_q;
  mshr_idx_t                     prt_mshr_q   [PRT_ENTRIES];
  dmem_tag_t                     prt_tag_q    [PRT_ENTRIES];

  // MISS QUEUE
  line_addr_t                    mq_line_q    [ MQ_ENTRIES];
  prt_idx_t                      mq_prt_q     [ MQ_ENTRIES];
  logic        [ MQ_ENTRIES-1:0] mq_valid_q;
  logic        [ MQ_ENTRIES-1:0] mq_fence_q;
  logic        [ MQ_ENTRIES-1:0] mq_hold_q;
  mshr_idx_t                     mq_pred_q    [ MQ_ENTRIES];
  mq_idx_t                       mq_head_q;
  mq_idx_t                       mq_tail_q;
  logic        [         MQ_W:0] mq_count_q;

  // LOOKUPS
  logic        [      MSHRS-1:0] mshr_busy;
  logic        [      MSHRS-1:0] mshr_match;
  logic        [      MSHRS-1:0] mshr_merge;
  logic                          mq_match;
  logic                          any_free;
  mshr_idx_t                     free_idx;
  mshr_idx_t                     merge_idx;
  logic                          prt_full;
  prt_idx_t                      prt_free_idx;
  logic        [      MSHRS-1:0] stale_nodata;
  logic                          stale_hit;
  mshr_idx_t                     stale_idx;

  always_comb begin
    for (int m = 0; m < MSHRS; m++) begin
      mshr_busy[m]  = (state_q[m] != MSHR_FREE);
      mshr_match[m] = mshr_busy[m] && (mline_q[m] == req_line_i);
      mshr_merge[m] = mshr_match[m] && !stale_q[m];
    end
    mq_match = 1'b0;
    for (int q = 0; q < MQ_ENTRIES; q++) begin
      if (mq_valid_q[q] && (mq_line_q[q] == req_line_i)) mq_match = 1'b1;
    end
    any_free = 1'b0;
    free_idx = '0;
    for (int m = MSHRS - 1; m >= 0; m--) begin
      if (!mshr_busy[m]) begin
        any_free = 1'b1;
        free_idx = mshr_idx_t'(m);
      end
    end
    merge_idx = '0;
    for (int m = 0; m < MSHRS; m++) begin
      if (mshr_merge[m]) merge_idx = mshr_idx_t'(m);
    end
    prt_full = &prt_valid_q;
    prt_free_idx = '0;
    for (int e = PRT_ENTRIES - 1; e >= 0; e--) begin
      if (!prt_valid_q[e]) prt_free_idx = prt_idx_t'(e);
    end
  end

  // STALE MSHR OF THE REQUEST LINE
  // A line has at most one stale MSHR, because the fence that marks an MSHR stale waits for the
  // older stale MSHRs to free, so the matches need no priority.
  always_comb begin
    for (int m = 0; m < MSHRS; m++) begin
      stale_nodata[m] = stale_q[m] && ((state_q[m] == MSHR_WAIT) || (state_q[m] == MSHR_READ));
    end
    stale_hit = |(mshr_match & stale_nodata);
    stale_idx = '0;
    for (int m = 0; m < MSHRS; m++) begin
      if (mshr_match[m] && stale_nodata[m]) stale_idx = mshr_idx_t'(m);
    end
  end

  logic mq_empty;
  logic mq_pop;
  logic new_alloc;
  logic new_merge;
  logic new_queue;
  logic alloc;
  line_addr_t alloc_line;
  logic alloc_hold_stale;
  mshr_idx_t alloc_stale_idx;

  assign mq_empty = (mq_count_q == '0);
  assign line_busy_o = (|mshr_match) || mq_match;

  // ALLOCATION UNITS
  // A new miss takes a free MSHR while the queue is empty and a queue slot otherwise. Held and
  // just freed units are kept for woken replays, so a fresh miss needs one beyond them.
  logic [  MSHR_W:0] free_count_q;
  logic [MSHR_W+1:0] units_q;
  logic              unit_room;

  assign unit_room = held_i ? (units_q != '0) : (32'(units_q) > 32'(reserved_i));

  // The queue head takes the first free MSHR, so a new miss queues behind it.
  assign mq_pop = !mq_empty && any_free;
  assign miss_ok_o = !prt_full && ((|mshr_merge) || (!mq_match && unit_room));
  assign merge_o = |mshr_merge;
  assign new_merge = miss_i && (|mshr_merge);
  assign new_alloc = miss_i && !(|mshr_merge) && mq_empty && any_free;
  assign new_queue = miss_i && !(|mshr_merge) && !new_alloc;
  assign alloc = mq_pop || new_alloc;
  assign alloc_line = mq_pop ? mq_line_q[mq_head_q] : req_line_i;
  assign hold_line_o = alloc_line;
  assign alloc_hold_stale = mq_pop ? (mq_hold_q[mq_head_q] && stale_nodata[mq_pred_q[mq_head_q]]) :
      stale_hit;
  assign alloc_stale_idx = mq_pop ? mq_pred_q[mq_head_q] : stale_idx;

  // READ ADDRESS
  logic      [MSHRS-1:0] ar_cand;
  logic                  ar_data_req;
  mshr_idx_t             ar_pick;
  mshr_idx_t             ar_idx;
  logic                  ar_use_refill;
  logic                  ar_lock_q;
  logic                  ar_lock_refill_q;
  mshr_idx_t             ar_lock_idx_q;
  logic                  ar_turn_refill_q;
  logic                  ar_fire;

  always_comb begin
    for (int m = 0; m < MSHRS; m++) begin
      ar_cand[m] = (state_q[m] == MSHR_WAIT) && !hold_wr_q[m] && !hold_at_q[m] && !hold_stale_q[m];
    end
    ar_pick = '0;
    for (int m = MSHRS - 1; m >= 0; m--) begin
      if (ar_cand[m]) ar_pick = mshr_idx_t'(m);
    end
  end

  // A presented address stays locked until taken, so a newly ready MSHR cannot change it.
  always_comb begin
    if (ar_lock_q) begin
      ar_use_refill = ar_lock_refill_q;
      ar_idx        = ar_lock_idx_q;
      ar_data_req   = !ar_lock_refill_q;
    end else begin
      ar_data_req   = |ar_cand;
      ar_idx        = ar_pick;
      ar_use_refill = refill.req_valid && (!ar_data_req || ar_turn_refill_q);
    end
  end

  assign axi.ar_valid = active_i && (ar_use_refill ? refill.req_valid : ar_data_req);
  assign axi.ar_id = ar_use_refill ? (AXI_ID_REFILL_BASE | AXI_ID_W'(refill.req_id)) :
      AXI_ID_W'(ar_idx);
  assign axi.ar_addr = ar_use_refill ? {refill.req_addr[31:LINE_OFF_W], LINE_OFF_W'(0)} :
      {mline_q[ar_idx], LINE_OFF_W'(0)};
  assign axi.ar_len = AXI_LEN_LINE;
  assign axi.ar_size = AXI_SIZE_32B;
  assign axi.ar_burst = AXI_BURST_INCR;
  assign ar_fire = axi.ar_valid && axi.ar_ready;
  assign refill.req_ready = active_i && ar_use_refill && axi.ar_ready;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ar_lock_q        <= 1'b0;
      ar_lock_refill_q <= 1'b0;
      ar_lock_idx_q    <= '0;
      ar_turn_refill_q <= 1'b0;
    end else begin
      ar_lock_q <= axi.ar_valid && !axi.ar_ready;
      if (axi.ar_valid && !ar_lock_q) begin
        ar_lock_refill_q <= ar_use_refill;
        ar_lock_idx_q    <= ar_idx;
      end
      if (ar_fire) ar_turn_refill_q <= !ar_use_refill;
    end
  end

  // READ DATA
  logic                       r_valid_q;
  logic      [  AXI_ID_W-1:0] r_id_q;
  logic      [AXI_DATA_W-1:0] r_data_q;
  logic                       r_err_q;
  logic                       r_last_q;
  logic                       r_data_beat;
  mshr_idx_t                  r_mshr;
  logic      [BEAT_IDX_W-1:0] r_beat;

  assign axi.r_ready = active_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) r_valid_q <= 1'b0;
    else r_valid_q <= axi.r_valid && axi.r_ready;
  end

  always_ff @(posedge clk_i) begin
    if (axi.r_valid && axi.r_ready) begin
      r_id_q   <= axi.r_id;
      r_data_q <= axi.r_data;
      r_err_q  <= axi.r_resp[1];
      r_last_q <= axi.r_last;
    end
  end

  assign refill.rsp_valid = r_valid_q && (r_id_q >= AXI_ID_REFILL_BASE);
  assign refill.rsp_id = r_id_q[1:0];
  assign refill.rsp_data = r_data_q;
  assign refill.rsp_last = r_last_q;
  assign refill.rsp_err = r_err_q;

  assign r_data_beat = r_valid_q && (r_id_q < AXI_ID_REFILL_BASE);
  assign r_mshr = mshr_idx_t'(r_id_q);
  assign r_beat = beat_q[r_mshr];

  // FILL RAM
  localparam int unsigned FILL_DEPTH = MSHRS;

  logic      [     BEATS-1:0] fill_ce;
  logic      [     BEATS-1:0] fill_we;
  mshr_idx_t                  fill_addr [BEATS];
  logic      [AXI_DATA_W-1:0] fill_rdata[BEATS];

  // FILL ENGINE
  typedef enum logic [1:0] {
    FE_IDLE   = 2'd0,
    FE_LOAD   = 2'd1,
    FE_ANSWER = 2'd2
  } fe_state_e;

  fe_state_e                   fe_state_q;
  mshr_idx_t                   fe_mshr_q;
  logic      [      BEATS-1:0] fe_need_q;
  logic      [      BEATS-1:0] fe_pend_q;
  logic                        fe_install_q;
  logic      [  LINE_BITS-1:0] fill_buf_q;
  logic      [      MSHRS-1:0] full_vec;
  logic                        fe_any_full;
  mshr_idx_t                   fe_pick;
  logic      [      BEATS-1:0] fe_read;
  logic      [PRT_ENTRIES-1:0] ans_match;
  prt_idx_t                    ans_idx;
  logic                        ans_fire;
  logic                        fe_done;
  logic                        fe_start;
  logic      [  LINE_BITS-1:0] fill_line;

  always_comb begin
    for (int m = 0; m < MSHRS; m++) full_vec[m] = (state_q[m] == MSHR_FULL);
    fe_any_full = |full_vec;
    fe_pick = '0;
    for (int m = MSHRS - 1; m >= 0; m--) begin
      if (full_vec[m]) fe_pick = mshr_idx_t'(m);
    end
  end

  for (genvar b = 0; b < BEATS; b++) begin : g_fill
    logic r_write;

    assign r_write = r_data_beat && (r_beat == BEAT_IDX_W'(b));
    assign fe_read[b] = (fe_state_q == FE_LOAD) && fe_need_q[b] && !r_write;
    assign fill_ce[b] = r_write || fe_read[b];
    assign fill_we[b] = r_write;
    assign fill_addr[b] = r_write ? r_mshr : fe_mshr_q;

    sct_ram_sp #(
        .DEPTH(FILL_DEPTH),
        .WIDTH(AXI_DATA_W)
    ) u_fill_ram (
        .clk_i  (clk_i),
        .ce_i   (fill_ce[b]),
        .we_i   (fill_we[b]),
        .addr_i (fill_addr[b]),
        .wdata_i(r_data_q),
        .rdata_o(fill_rdata[b])
    );
  end

  always_comb begin
    for (int e = 0; e < PRT_ENTRIES; e++) begin
      ans_match[e] = prt_valid_q[e] && prt_linked_q[e] && (prt_mshr_q[e] == fe_mshr_q);
    end
    ans_idx = '0;
    for (int e = PRT_ENTRIES - 1; e >= 0; e--) begin
      if (ans_match[e]) ans_idx = prt_idx_t'(e);
    end
  end

  assign ans_valid_o = (fe_state_q == FE_ANSWER) && (|ans_match);
  assign ans_tag_o = prt_tag_q[ans_idx];
  assign ans_data_o = fill_line;
  assign ans_err_o = err_q[fe_mshr_q];
  assign ans_fire = ans_valid_o && ans_ready_i;

  assign install_valid_o = (fe_state_q == FE_ANSWER) && fe_install_q;
  assign install_line_o = mline_q[fe_mshr_q];
  assign install_data_o = fill_line;

  // The MSHR frees once nothing is left to answer and no request merges into it this cycle.
  logic fe_answered;
  logic fe_merge;  // a miss of this cycle would merge into the answering MSHR

  assign fe_answered = (fe_state_q == FE_ANSWER) && !(|(ans_match &
      ~(PRT_ENTRIES'(ans_fire) << ans_idx)));
  assign fe_merge = (|mshr_merge) && (merge_idx == fe_mshr_q);
  assign fe_done = fe_answered && !(miss_i && fe_merge);
  assign fe_start = fe_any_full && ((fe_state_q == FE_IDLE) || fe_done);
  assign mshr_freed_o = fe_done;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fe_state_q   <= FE_IDLE;
      fe_mshr_q    <= '0;
      fe_need_q    <= '0;
      fe_pend_q    <= '0;
      fe_install_q <= 1'b0;
    end else begin
      fe_pend_q <= fe_read;
      case (fe_state_q)
        FE_LOAD: begin
          fe_need_q <= fe_need_q & ~fe_read;
          if ((fe_need_q & ~fe_read) == '0) begin
            fe_state_q   <= FE_ANSWER;
            fe_install_q <= (err_q[fe_mshr_q] == '0) && !stale_q[fe_mshr_q] && !fence_stale_i;
          end
        end
        FE_ANSWER: begin
          fe_install_q <= 1'b0;
          if (fe_done) fe_state_q <= FE_IDLE;
        end
        default: fe_state_q <= FE_IDLE;
      endcase
      // The next full MSHR starts in the cycle the previous one frees.
      if (fe_start) begin
        fe_state_q <= FE_LOAD;
        fe_mshr_q  <= fe_pick;
        fe_need_q  <= '1;
      end
    end
  end

  // Banks read in the previous cycle are used straight from the RAM and kept for later answers.
  always_comb begin
    for (int b = 0; b < BEATS; b++) begin
      fill_line[b*AXI_DATA_W+:AXI_DATA_W] = fe_pend_q[b] ? fill_rdata[b] :
          fill_buf_q[b*AXI_DATA_W+:AXI_DATA_W];
    end
  end

  always_ff @(posedge clk_i) begin
    fill_buf_q <= fill_line;
  end

  // MSHR STATE
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int m = 0; m < MSHRS; m++) state_q[m] <= MSHR_FREE;
      stale_q      <= '0;
      hold_wr_q    <= '0;
      hold_at_q    <= '0;
      hold_stale_q <= '0;
      fence_wait_q <= '0;
    end else begin
      for (int m = 0; m < MSHRS; m++) begin
        if (hold_wr_q[m] && (wr_done_count_i == wr_target_q[m])) hold_wr_q[m] <= 1'b0;
        if (hold_at_q[m] && (at_done_count_i == at_target_q[m])) hold_at_q[m] <= 1'b0;
        if (!stale_nodata[stale_pred_q[m]]) hold_stale_q[m] <= 1'b0;
        if (fence_stale_i && mshr_busy[m]) stale_q[m] <= 1'b1;
        if (fence_start_i && mshr_busy[m]) fence_wait_q[m] <= 1'b1;
      end
      if (ar_fire && !ar_use_refill) state_q[ar_idx] <= MSHR_READ;
      if (r_data_beat && (r_beat == BEAT_IDX_W'(BEATS - 1))) state_q[r_mshr] <= MSHR_FULL;
      if (fe_start) state_q[fe_pick] <= MSHR_FILL;
      if (fe_done) begin
        state_q[fe_mshr_q]      <= MSHR_FREE;
        stale_q[fe_mshr_q]      <= 1'b0;
        fence_wait_q[fe_mshr_q] <= 1'b0;
      end
      if (alloc) begin
        state_q[free_idx]      <= MSHR_WAIT;
        stale_q[free_idx]      <= 1'b0;
        hold_wr_q[free_idx]    <= wr_hit_i;
        hold_at_q[free_idx]    <= at_hit_i;
        hold_stale_q[free_idx] <= alloc_hold_stale;
        fence_wait_q[free_idx] <= fence_start_i || (mq_pop && mq_fence_q[mq_head_q]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc) begin
      mline_q[free_idx]      <= alloc_line;
      wr_target_q[free_idx]  <= wr_alloc_count_i;
      at_target_q[free_idx]  <= at_alloc_count_i;
      err_q[free_idx]        <= '0;
      beat_q[free_idx]       <= '0;
      stale_pred_q[free_idx] <= alloc_stale_idx;
    end
    if (r_data_beat) begin
      err_q[r_mshr][r_beat] <= err_q[r_mshr][r_beat] | r_err_q;
      beat_q[r_mshr]        <= r_beat + BEAT_IDX_W'(1);
    end
  end

  assign fence_misses_done_o = (fence_wait_q == '0) && ((mq_valid_q & mq_fence_q) == '0);

  // PENDING-REQUEST TABLE STATE
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      prt_valid_q  <= '0;
      prt_linked_q <= '0;
    end else begin
      if (ans_fire) prt_valid_q[ans_idx] <= 1'b0;
      if (mq_pop) prt_linked_q[mq_prt_q[mq_head_q]] <= 1'b1;
      if (miss_i) begin
        prt_valid_q[prt_free_idx]  <= 1'b1;
        prt_linked_q[prt_free_idx] <= new_merge || new_alloc;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (mq_pop) prt_mshr_q[mq_prt_q[mq_head_q]] <= free_idx;
    if (miss_i) begin
      prt_tag_q[prt_free_idx]  <= miss_tag_i;
      prt_mshr_q[prt_free_idx] <= new_merge ? merge_idx : free_idx;
    end
  end

  // MISS QUEUE STATE
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      mq_valid_q <= '0;
      mq_fence_q <= '0;
      mq_hold_q  <= '0;
      mq_head_q  <= '0;
      mq_tail_q  <= '0;
      mq_count_q <= '0;
    end else begin
      if (fence_start_i) mq_fence_q <= mq_valid_q;
      for (int q = 0; q < MQ_ENTRIES; q++) begin
        if (!stale_nodata[mq_pred_q[q]]) mq_hold_q[q] <= 1'b0;
      end
      if (mq_pop) begin
        mq_valid_q[mq_head_q] <= 1'b0;
        mq_fence_q[mq_head_q] <= 1'b0;
        mq_head_q             <= mq_head_q + mq_idx_t'(1);
      end
      if (new_queue) begin
        mq_valid_q[mq_tail_q] <= 1'b1;
        mq_fence_q[mq_tail_q] <= 1'b0;
        mq_hold_q[mq_tail_q]  <= stale_hit;
        mq_tail_q             <= mq_tail_q + mq_idx_t'(1);
      end
      mq_count_q <= mq_count_q + (MQ_W + 1)'(new_queue) - (MQ_W + 1)'(mq_pop);
    end
  end

  // UNIT COUNTS
  // The counts of the next cycle are worked out both without and with a load miss in this one,
  // and each both without and with an MSHR that frees. The miss and the free come late in the
  // cycle, so they only select among the sums.
  logic [    MQ_W:0] mq_count_idle;
  logic [    MQ_W:0] mq_count_miss;
  logic [  MSHR_W:0] free_idle;
  logic [  MSHR_W:0] free_miss;
  logic              freed_idle;
  logic              freed_miss;
  logic [  MSHR_W:0] free_next;
  logic [MSHR_W+1:0] units_next;

  function automatic logic [MSHR_W+1:0] units_of(input logic [MQ_W:0] queued,
                                                 input logic [MSHR_W:0] free);
    return (MSHR_W + 2)'(MQ_ENTRIES) - (MSHR_W + 2)'(queued) +
        ((queued == '0) ? (MSHR_W + 2)'(free) : '0);
  endfunction

  always_comb begin
    mq_count_idle = mq_count_q - (MQ_W + 1)'(mq_pop);
    free_idle     = free_count_q - (MSHR_W + 1)'(mq_pop);
    freed_idle    = fe_answered;
    freed_miss    = fe_answered;
    if (|mshr_merge) begin
      mq_count_miss = mq_count_idle;
      free_miss     = free_idle;
      freed_miss    = fe_answered && !fe_merge;
    end else if (mq_empty && any_free) begin
      mq_count_miss = mq_count_idle;
      free_miss     = free_count_q - (MSHR_W + 1)'(1);
    end else begin
      mq_count_miss = mq_count_idle + (MQ_W + 1)'(1);
      free_miss     = free_idle;
    end

    if (miss_i) begin
      free_next  = freed_miss ? free_miss + (MSHR_W + 1)'(1) : free_miss;
      units_next = freed_miss ? units_of(mq_count_miss, free_miss + (MSHR_W + 1)'(1)) :
          units_of(mq_count_miss, free_miss);
    end else begin
      free_next  = freed_idle ? free_idle + (MSHR_W + 1)'(1) : free_idle;
      units_next = freed_idle ? units_of(mq_count_idle, free_idle + (MSHR_W + 1)'(1)) :
          units_of(mq_count_idle, free_idle);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      free_count_q <= (MSHR_W + 1)'(MSHRS);
      units_q      <= (MSHR_W + 2)'(MQ_ENTRIES + MSHRS);
    end else begin
      free_count_q <= free_next;
      units_q      <= units_next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (new_queue) begin
      mq_line_q[mq_tail_q] <= req_line_i;
      mq_prt_q[mq_tail_q]  <= prt_free_idx;
      mq_pred_q[mq_tail_q] <= stale_idx;
    end
  end

endmodule
