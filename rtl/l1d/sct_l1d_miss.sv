// Miss handling of the L1D: MSHRs, miss queue, read channel and allocation counts.
module sct_l1d_miss
  import sct_cfg_pkg::*;
  import sct_pkg::*;
  import sct_mem_pkg::*;
#(
    parameter int unsigned MSHRS = NUM_MSHR,
    parameter int unsigned SLOTS = NUM_MSHR + 8,
    parameter int unsigned PRT_ENTRIES = 64,
    parameter int unsigned MQ_ENTRIES = 16
) (
    input logic clk_i,
    input logic rst_ni,
    input logic active_i,

    // LOOKUP OF THE REQUEST LINE
    input  line_addr_t            req_line_i,
    output logic                  line_busy_o,  // a fill slot or a queued miss holds the line
    output logic                  miss_ok_o,    // a load miss to the line can be taken
    input  logic                  held_i,       // the request may take an allocation held for it
    output logic                  merge_o,      // a miss to the line would merge into a fill slot
    input  logic       [HELD_W:0] reserved_i,   // allocations held or freed in the previous cycle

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
    output logic unit_freed_o,  // a free gives an allocation unit back
    output logic slot_freed_o,

    sct_refill_if.l1d refill,
    sct_axi_if.master axi
);

  localparam int unsigned MSHR_W = $clog2(MSHRS);
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned PRT_W = $clog2(PRT_ENTRIES);
  localparam int unsigned MQ_W = $clog2(MQ_ENTRIES);
  localparam int unsigned BEAT_IDX_W = $clog2(BEATS);

  typedef logic [MSHR_W-1:0] mshr_idx_t;
  typedef logic [SLOT_W-1:0] slot_idx_t;
  typedef logic [PRT_W-1:0] prt_idx_t;
  typedef logic [MQ_W-1:0] mq_idx_t;

  typedef enum logic [1:0] {
    MSHR_FREE = 2'd0,
    MSHR_WAIT = 2'd1,  // AR not yet sent
    MSHR_READ = 2'd2   // AR sent, beats arriving
  } mshr_state_e;

  // MSHR TABLE
  mshr_state_e                  state_q           [     MSHRS];
  line_addr_t                   mline_q           [     MSHRS];
  slot_idx_t                    slot_q            [     MSHRS];
  logic        [     MSHRS-1:0] stale_q;
  logic        [     MSHRS-1:0] hold_wr_q;
  logic        [           7:0] wr_target_q       [     MSHRS];
  logic        [     MSHRS-1:0] hold_at_q;
  logic        [           7:0] at_target_q       [     MSHRS];
  logic        [BEAT_IDX_W-1:0] beat_q            [     MSHRS];
  logic        [     MSHRS-1:0] hold_stale_q;
  mshr_idx_t                    stale_pred_q      [     MSHRS];

  // MISS QUEUE
  line_addr_t                   mq_line_q         [MQ_ENTRIES];
  prt_idx_t                     mq_prt_q          [MQ_ENTRIES];
  logic        [MQ_ENTRIES-1:0] mq_valid_q;
  logic        [MQ_ENTRIES-1:0] mq_fence_q;
  logic        [MQ_ENTRIES-1:0] mq_hold_q;
  mshr_idx_t                    mq_pred_q         [MQ_ENTRIES];
  mq_idx_t                      mq_head_q;
  mq_idx_t                      mq_tail_q;
  logic        [        MQ_W:0] mq_count_q;

  // FILL SLOTS
  logic                         slot_line_busy;
  logic                         slot_merge;
  logic                         prt_full;
  prt_idx_t                     prt_free_idx;
  logic                         slot_any_free;
  slot_idx_t                    slot_free_idx;
  logic                         slot_freed;
  logic                         slot_answered;
  logic                         slot_answer_merge;
  logic                         fence_slots_done;
  logic                         beat_valid;
  slot_idx_t                    beat_slot;
  logic        [BEAT_IDX_W-1:0] beat_idx;

  // LOOKUPS
  logic        [     MSHRS-1:0] mshr_busy;
  logic        [     MSHRS-1:0] mshr_match;
  logic                         mq_match;
  logic                         any_free;
  mshr_idx_t                    free_idx;
  logic        [     MSHRS-1:0] stale_nodata;
  logic                         stale_hit;
  mshr_idx_t                    stale_idx;

  always_comb begin
    for (int m = 0; m < MSHRS; m++) begin
      mshr_busy[m]  = (state_q[m] != MSHR_FREE);
      mshr_match[m] = mshr_busy[m] && (mline_q[m] == req_line_i);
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
  end

  // STALE MSHR OF THE REQUEST LINE
  // A line has at most one stale MSHR, because the fence that marks an MSHR stale waits for the
  // older stale slots to free, so the matches need no priority. An MSHR frees at its last beat,
  // so a busy stale MSHR is one that lacks data.
  always_comb begin
    stale_nodata = stale_q & mshr_busy;
    stale_hit = |(mshr_match & stale_nodata);
    stale_idx = '0;
    for (int m = 0; m < MSHRS; m++) begin
      if (mshr_match[m] && stale_nodata[m]) stale_idx = mshr_idx_t'(m);
    end
  end

  logic mq_empty;
  logic mq_pop;
  logic alloc_room;
  logic new_alloc;
  logic new_queue;
  logic alloc;
  line_addr_t alloc_line;
  logic alloc_hold_stale;
  mshr_idx_t alloc_stale_idx;

  assign mq_empty = (mq_count_q == '0);
  assign line_busy_o = slot_line_busy || mq_match;

  // ALLOCATION UNITS
  // A new miss takes a free MSHR and fill slot while the queue is empty and a queue slot
  // otherwise. Held and just freed units are kept for woken replays, so a fresh miss needs one
  // beyond them.
  logic [  MSHR_W:0] free_count_q;
  logic [  SLOT_W:0] slot_count_q;
  logic [MSHR_W+1:0] units_q;
  logic              unit_room;

  assign unit_room = held_i ? (units_q != '0) : (32'(units_q) > 32'(reserved_i));

  // The queue head takes the first allocation, so a new miss queues behind it.
  assign alloc_room = any_free && slot_any_free;
  assign mq_pop = !mq_empty && alloc_room;
  assign miss_ok_o = !prt_full && (slot_merge || (!mq_match && unit_room));
  assign merge_o = slot_merge;
  assign new_alloc = miss_i && !slot_merge && mq_empty && alloc_room;
  assign new_queue = miss_i && !slot_merge && !new_alloc;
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
  mshr_idx_t                  r_mshr;
  logic                       r_free;
  mshr_idx_t                  r_free_idx;

  assign axi.r_ready = active_i;

  // The MSHR frees as its last beat is accepted, ahead of the R register, so that it can be
  // allocated in the next cycle. The beat itself reaches its slot a cycle later.
  assign r_free = axi.r_valid && axi.r_ready && axi.r_last && (axi.r_id < AXI_ID_REFILL_BASE);
  assign r_free_idx = mshr_idx_t'(axi.r_id);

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

  // The slot and beat index are read before an allocation in this cycle can overwrite them.
  assign beat_valid = r_valid_q && (r_id_q < AXI_ID_REFILL_BASE);
  assign r_mshr = mshr_idx_t'(r_id_q);
  assign beat_slot = slot_q[r_mshr];
  assign beat_idx = beat_q[r_mshr];

  // FILL SLOTS
  sct_l1d_fill #(
      .SLOTS      (SLOTS),
      .PRT_ENTRIES(PRT_ENTRIES)
  ) u_fill (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .req_line_i        (req_line_i),
      .line_busy_o       (slot_line_busy),
      .merge_o           (slot_merge),
      .prt_full_o        (prt_full),
      .prt_free_idx_o    (prt_free_idx),
      .any_free_o        (slot_any_free),
      .free_idx_o        (slot_free_idx),
      .alloc_i           (alloc),
      .alloc_line_i      (alloc_line),
      .alloc_fence_i     (mq_pop && mq_fence_q[mq_head_q]),
      .miss_i            (miss_i),
      .miss_tag_i        (miss_tag_i),
      .miss_queued_i     (new_queue),
      .link_i            (mq_pop),
      .link_prt_i        (mq_prt_q[mq_head_q]),
      .beat_valid_i      (beat_valid),
      .beat_slot_i       (beat_slot),
      .beat_idx_i        (beat_idx),
      .beat_data_i       (r_data_q),
      .beat_err_i        (r_err_q),
      .fence_start_i     (fence_start_i),
      .fence_stale_i     (fence_stale_i),
      .fence_slots_done_o(fence_slots_done),
      .install_valid_o   (install_valid_o),
      .install_line_o    (install_line_o),
      .install_data_o    (install_data_o),
      .ans_valid_o       (ans_valid_o),
      .ans_ready_i       (ans_ready_i),
      .ans_tag_o         (ans_tag_o),
      .ans_data_o        (ans_data_o),
      .ans_err_o         (ans_err_o),
      .freed_o           (slot_freed),
      .answered_o        (slot_answered),
      .answer_merge_o    (slot_answer_merge)
  );

  assign slot_freed_o = slot_freed;
  assign fence_misses_done_o = fence_slots_done && ((mq_valid_q & mq_fence_q) == '0);

  // MSHR STATE
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int m = 0; m < MSHRS; m++) state_q[m] <= MSHR_FREE;
      stale_q      <= '0;
      hold_wr_q    <= '0;
      hold_at_q    <= '0;
      hold_stale_q <= '0;
    end else begin
      for (int m = 0; m < MSHRS; m++) begin
        if (hold_wr_q[m] && (wr_done_count_i == wr_target_q[m])) hold_wr_q[m] <= 1'b0;
        if (hold_at_q[m] && (at_done_count_i == at_target_q[m])) hold_at_q[m] <= 1'b0;
        if (!stale_nodata[stale_pred_q[m]]) hold_stale_q[m] <= 1'b0;
        if (fence_stale_i && mshr_busy[m]) stale_q[m] <= 1'b1;
      end
      if (ar_fire && !ar_use_refill) state_q[ar_idx] <= MSHR_READ;
      if (r_free) state_q[r_free_idx] <= MSHR_FREE;
      if (alloc) begin
        state_q[free_idx]      <= MSHR_WAIT;
        stale_q[free_idx]      <= 1'b0;
        hold_wr_q[free_idx]    <= wr_hit_i;
        hold_at_q[free_idx]    <= at_hit_i;
        hold_stale_q[free_idx] <= alloc_hold_stale;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc) begin
      mline_q[free_idx]      <= alloc_line;
      slot_q[free_idx]       <= slot_free_idx;
      wr_target_q[free_idx]  <= wr_alloc_count_i;
      at_target_q[free_idx]  <= at_alloc_count_i;
      beat_q[free_idx]       <= '0;
      stale_pred_q[free_idx] <= alloc_stale_idx;
    end
    if (beat_valid && !(alloc && (free_idx == r_mshr))) begin
      beat_q[r_mshr] <= beat_idx + BEAT_IDX_W'(1);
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

  always_ff @(posedge clk_i) begin
    if (new_queue) begin
      mq_line_q[mq_tail_q] <= req_line_i;
      mq_prt_q[mq_tail_q]  <= prt_free_idx;
      mq_pred_q[mq_tail_q] <= stale_idx;
    end
  end

  // UNIT COUNTS
  // The counts of the next cycle are worked out both without and with a load miss in this one,
  // and each for every combination of an MSHR and a slot that free. The miss and the frees come
  // late in the cycle, so they only select among the sums.
  logic [    MQ_W:0] mq_count_idle;
  logic [    MQ_W:0] mq_count_miss;
  logic [  MSHR_W:0] free_idle;
  logic [  MSHR_W:0] free_miss;
  logic [  SLOT_W:0] slots_idle;
  logic [  SLOT_W:0] slots_miss;
  logic              slot_freed_miss;
  logic [  MSHR_W:0] free_next;
  logic [  SLOT_W:0] slots_next;
  logic [MSHR_W+1:0] units_idle                                      [2][2];
  logic [MSHR_W+1:0] units_miss                                      [2][2];
  logic [MSHR_W+1:0] units_next;
  logic              mshr_short;  // fewer free MSHRs than free slots
  logic              slot_short;  // fewer free slots than free MSHRs

  function automatic logic [MSHR_W+1:0] units_of(
      input logic [MQ_W:0] queued, input logic [MSHR_W:0] free, input logic [SLOT_W:0] slots);
    logic [MSHR_W+1:0] pairs;

    pairs = (32'(free) < 32'(slots)) ? (MSHR_W + 2)'(free) : (MSHR_W + 2)'(slots);
    return (MSHR_W + 2)'(MQ_ENTRIES) - (MSHR_W + 2)'(queued) + ((queued == '0) ? pairs : '0);
  endfunction

  always_comb begin
    mq_count_idle   = mq_count_q - (MQ_W + 1)'(mq_pop);
    free_idle       = free_count_q - (MSHR_W + 1)'(mq_pop);
    slots_idle      = slot_count_q - (SLOT_W + 1)'(mq_pop);
    slot_freed_miss = slot_answered;
    if (slot_merge) begin
      mq_count_miss   = mq_count_idle;
      free_miss       = free_idle;
      slots_miss      = slots_idle;
      slot_freed_miss = slot_answered && !slot_answer_merge;
    end else if (mq_empty && alloc_room) begin
      mq_count_miss = mq_count_idle;
      free_miss     = free_count_q - (MSHR_W + 1)'(1);
      slots_miss    = slot_count_q - (SLOT_W + 1)'(1);
    end else begin
      mq_count_miss = mq_count_idle + (MQ_W + 1)'(1);
      free_miss     = free_idle;
      slots_miss    = slots_idle;
    end

    for (int fm = 0; fm < 2; fm++) begin
      for (int fs = 0; fs < 2; fs++) begin
        units_idle[fm][fs] =
            units_of(mq_count_idle, free_idle + (MSHR_W + 1)'(fm), slots_idle + (SLOT_W + 1)'(fs));
        units_miss[fm][fs] =
            units_of(mq_count_miss, free_miss + (MSHR_W + 1)'(fm), slots_miss + (SLOT_W + 1)'(fs));
      end
    end

    if (miss_i) begin
      free_next  = free_miss + (MSHR_W + 1)'(r_free);
      slots_next = slots_miss + (SLOT_W + 1)'(slot_freed_miss);
      units_next = units_miss[r_free][slot_freed_miss];
    end else begin
      free_next  = free_idle + (MSHR_W + 1)'(r_free);
      slots_next = slots_idle + (SLOT_W + 1)'(slot_answered);
      units_next = units_idle[r_free][slot_answered];
    end
  end

  // An allocation takes an MSHR and a slot together and leaves their order as it was, so a
  // unit comes back only when a free raises the lesser of the two free counts.
  assign mshr_short = 32'(free_count_q) < 32'(slot_count_q);
  assign slot_short = 32'(slot_count_q) < 32'(free_count_q);
  assign unit_freed_o = (r_free && slot_freed) || (r_free && mshr_short) ||
      (slot_freed && slot_short);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      free_count_q <= (MSHR_W + 1)'(MSHRS);
      slot_count_q <= (SLOT_W + 1)'(SLOTS);
      units_q      <= (MSHR_W + 2)'(MQ_ENTRIES + ((MSHRS < SLOTS) ? MSHRS : SLOTS));
    end else begin
      free_count_q <= free_next;
      slot_count_q <= slots_next;
      units_q      <= units_next;
    end
  end

endmodule
