// Assertions on the L1D, bound into every sct_l1d.
module sct_l1d_chk
  import sct_cfg_pkg::*;
  import sct_pkg::*;
  import sct_mem_pkg::*;
#(
    parameter int unsigned MSHRS = NUM_MSHR,
    parameter int unsigned SLOTS = NUM_MSHR + 8,
    parameter int unsigned WAYS = 4,
    parameter int unsigned SETS = L1D_BYTES / LINE_BYTES / WAYS,
    parameter int unsigned WTRACK_ENTRIES = 48,
    parameter int unsigned ATOMQ_ENTRIES = 16
) (
    input logic clk_i,
    input logic rst_ni,

    // AXI
    input logic                  ar_valid,
    input logic                  ar_ready,
    input logic [  AXI_ID_W-1:0] ar_id,
    input logic [AXI_ADDR_W-1:0] ar_addr,
    input logic                  aw_valid,
    input logic                  aw_ready,
    input logic [AXI_ADDR_W-1:0] aw_addr,
    input logic [           7:0] aw_len,
    input logic                  w_valid,
    input logic                  w_ready,
    input logic [AXI_DATA_W-1:0] w_data,
    input logic [AXI_STRB_W-1:0] w_strb,
    input logic                  w_last,
    input logic                  b_valid,
    input logic                  b_ready,
    input logic [           1:0] b_resp,
    input logic                  r_valid,
    input logic                  r_ready,
    input logic [  AXI_ID_W-1:0] r_id,
    input logic                  r_last,
    input logic [           1:0] r_resp,

    // ATOMIC PORT
    input logic    atom_req_valid,
    input logic    atom_req_ready,
    input amo_op_e atom_req_op,
    input word_t   atom_req_addr,
    input word_t   atom_req_data,

    // LINE REQUESTS
    input logic       req_valid,
    input logic       req_ready,
    input logic       req_refuse,
    input dmem_kind_e req_kind,
    input dmem_tag_t  req_tag,
    input logic       ld_valid,
    input logic       ld_ready,
    input dmem_tag_t  ld_tag,

    // MSHRS
    input logic                     mshr_alloc,
    input logic [$clog2(MSHRS)-1:0] mshr_alloc_idx,
    input logic [        MSHRS-1:0] mshr_busy,
    input logic                     mshr_free,
    input logic [$clog2(MSHRS)-1:0] mshr_free_idx,
    input logic                     miss_take,
    input logic                     prt_full,
    input logic                     mq_full,
    input logic                     req_held,
    input logic                     fresh_alloc,     // a load miss takes an MSHR or queue slot
    input int unsigned              mq_free,         // free miss-queue slots
    input logic                     mq_empty,
    input int unsigned              units_kept,      // the unit count the decision reads
    input int unsigned              free_kept,       // the free MSHR count kept with it
    input int unsigned              slots_kept,      // the free slot count kept with it
    input int unsigned              alloc_reserved,  // held or just freed for woken replays
    input logic                     slot_merge_last, // a miss merges into a slot as it answers last
    input logic                     mq_pop,          // the queue head allocates
    input logic                     mshr_merge,
    input logic [        MSHRS-1:0] mshr_stale,
    input logic [        MSHRS-1:0] hold_stale,
    input logic [       LINE_W-1:0] mshr_line     [MSHRS],
    input logic [$clog2(SLOTS)-1:0] mshr_slot     [MSHRS],
    input logic                     mq_held,

    // FILL SLOTS
    input logic [        SLOTS-1:0] slot_busy,
    input logic [        SLOTS-1:0] slot_stale,
    input logic [        SLOTS-1:0] slot_closed,
    input logic [       LINE_W-1:0] slot_line     [SLOTS],
    input logic                     slot_alloc,
    input logic [$clog2(SLOTS)-1:0] slot_alloc_idx,
    input logic                     slot_free,
    input logic [$clog2(SLOTS)-1:0] slot_free_idx,
    input logic                     install_valid,
    input logic [$clog2(SLOTS)-1:0] install_slot,
    input logic [       LINE_W-1:0] req_line,
    input logic                     engine_fast,     // the slot in the R register is taken
    input logic                     engine_start,    // the oldest waiting slot is taken
    input logic [$clog2(SLOTS)-1:0] engine_pick,
    input logic                     wait_push,       // a last beat leaves its slot waiting
    input logic [$clog2(SLOTS)-1:0] beat_slot,
    input logic [         WAYS-1:0] line_valid    [SETS],

    // WRITE TRACKER AND ATOMIC QUEUE
    input logic                    wt_alloc,
    input logic                    wt_full,
    input logic                    wt_freed,
    input logic                    wt_refuse,       // a store refused for the tracker
    input logic                    req_wt_held,
    input logic       [HELD_W-1:0] wt_held_count,
    input logic       [WAKE_W-1:0] wt_wake_count,
    input logic                    aq_alloc,
    input int unsigned             aq_free,          // the free entry count the decision reads
    input logic                    aq_freed,
    input logic                    port_refuse,      // a request refused for the atomic queue
    input logic                    req_port_held,
    input logic       [HELD_W-1:0] port_held_count,
    input logic       [WAKE_W-1:0] port_wake_count,

    // FENCE
    input logic fence_start,
    input logic fence_stale,  // the fence invalidates the cache and marks busy slots
    input logic fence_done
);

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // HANDSHAKES HELD UNTIL TAKEN
  a_ar_stable :
  assert property (ar_valid && !ar_ready |=> ar_valid && $stable(ar_id) && $stable(ar_addr));
  a_aw_stable :
  assert property (aw_valid && !aw_ready |=> aw_valid && $stable(aw_addr) && $stable(aw_len));
  a_w_stable :
  assert property (w_valid && !w_ready |=> w_valid && $stable(
      w_data
  ) && $stable(
      w_strb
  ) && $stable(
      w_last
  ));
  a_atom_stable :
  assert property (atom_req_valid && !atom_req_ready |=> atom_req_valid && $stable(
      atom_req_op
  ) && $stable(
      atom_req_addr
  ) && $stable(
      atom_req_data
  ));
  a_b_ready :
  assert property (b_valid |-> b_ready);

  // MSHRS
  a_mshr_alloc_free :
  assert property (mshr_alloc |-> !mshr_busy[mshr_alloc_idx]);
  a_mshr_free_busy :
  assert property (mshr_free |-> mshr_busy[mshr_free_idx]);
  a_mshr_one_event :
  assert property (mshr_alloc && mshr_free |-> mshr_alloc_idx != mshr_free_idx);
  a_prt_room :
  assert property (miss_take |-> !prt_full);
  // Every entry keeps one of the LSU's line tags in use until it is answered, and the table has
  // as many entries as there are tags, so a load never meets a full table.
  a_prt_room_for_load :
  assert property (req_valid && (req_kind == DMEM_LOAD) |-> !prt_full);

  // HELD ALLOCATIONS
  // The units are the free queue slots, plus the pairs of a free MSHR and a free fill slot
  // while the queue is empty. The L1D keeps them in registers, which must agree with the MSHR
  // and slot states and the queue.
  int unsigned mshr_free_count;
  int unsigned slot_free_count;
  int unsigned alloc_units;

  assign mshr_free_count = $countones(~mshr_busy);
  assign slot_free_count = $countones(~slot_busy);
  assign alloc_units = mq_free + (mq_empty ? ((mshr_free_count < slot_free_count) ?
      mshr_free_count : slot_free_count) : 0);

  a_free_count :
  assert property (free_kept == mshr_free_count)
  else $error("free MSHR count %0d with %0d MSHRs free", free_kept, mshr_free_count);
  a_slot_count :
  assert property (slots_kept == slot_free_count)
  else $error("free slot count %0d with %0d slots free", slots_kept, slot_free_count);
  a_unit_count :
  assert property (units_kept == alloc_units)
  else $error("unit count %0d with %0d units", units_kept, alloc_units);

  // A miss without a hold may take an allocation only beyond those kept for woken replays.
  a_hold_for_its_replay :
  assert property (fresh_alloc && !req_held |-> alloc_units > alloc_reserved)
  else $error("a fresh miss took an allocation held for a woken replay");

  // A wake is given only for an allocation that exists, so the held and woken replays never
  // outnumber the units. An MSHR freed behind a queued miss wakes a waiter a cycle before the
  // queue head takes it and gives its queue slot back.
  a_reserved_within_units :
  assert property (alloc_reserved <= alloc_units + 32'(mq_pop))
  else $error("%0d allocations held or woken with %0d units", alloc_reserved, alloc_units);

  // FILL SLOTS
  a_slot_alloc_free :
  assert property (slot_alloc |-> !slot_busy[slot_alloc_idx]);
  a_slot_free_busy :
  assert property (slot_free |-> slot_busy[slot_free_idx]);
  a_alloc_pair :
  assert property (mshr_alloc == slot_alloc);

  // Every busy MSHR owns a slot of its own that holds the same line and has not installed.
  logic mshr_slot_bad;
  logic shared_slot;

  always_comb begin
    mshr_slot_bad = 1'b0;
    shared_slot   = 1'b0;
    for (int m = 0; m < MSHRS; m++) begin
      if (mshr_busy[m] && (!slot_busy[mshr_slot[m]] || slot_closed[mshr_slot[m]] ||
                           (slot_line[mshr_slot[m]] != mshr_line[m]) ||
                           (slot_stale[mshr_slot[m]] != mshr_stale[m])))
        mshr_slot_bad = 1'b1;
      for (int n = m + 1; n < MSHRS; n++) begin
        if (mshr_busy[m] && mshr_busy[n] && (mshr_slot[m] == mshr_slot[n])) shared_slot = 1'b1;
      end
    end
  end

  a_mshr_owns_slot :
  assert property (!mshr_slot_bad);
  a_slot_one_mshr :
  assert property (!shared_slot);

  // A line is in at most one fresh slot that has not reached its install, so no line is read
  // twice while a refill can still be merged into, and no two slots install one line.
  logic two_open;

  always_comb begin
    two_open = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      for (int t = s + 1; t < SLOTS; t++) begin
        if (slot_busy[s] && !slot_stale[s] && !slot_closed[s] && slot_busy[t] &&
            !slot_stale[t] && !slot_closed[t] && (slot_line[s] == slot_line[t]))
          two_open = 1'b1;
      end
    end
  end

  a_one_open_slot_per_line :
  assert property (!two_open);

  // A store or atomic is accepted only on a line clear of slots, and a slot whose line took one
  // since its allocation never installs.
  logic             write_take;
  logic [SLOTS-1:0] write_hit;
  logic [SLOTS-1:0] written_q;

  assign write_take = req_valid && req_ready && !req_refuse && (req_kind != DMEM_LOAD);

  always_comb begin
    for (int s = 0; s < SLOTS; s++) write_hit[s] = slot_busy[s] && (slot_line[s] == req_line);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      written_q <= '0;
    end else begin
      if (write_take) written_q <= written_q | write_hit;
      if (slot_alloc) written_q[slot_alloc_idx] <= 1'b0;
    end
  end

  a_write_clear_of_slots :
  assert property (write_take |-> write_hit == '0);
  a_no_install_after_write :
  assert property (install_valid |-> !written_q[install_slot]);

  // TRACKER AND QUEUE
  a_wt_room :
  assert property (wt_alloc |-> !wt_full);

  // Busy tracker entries, counted apart from the tracker
  int unsigned wt_busy_q;
  int unsigned wt_spare;  // free entries beyond those held for woken stores

  always_ff @(posedge clk_i) begin
    if (!rst_ni) wt_busy_q <= 0;
    else wt_busy_q <= wt_busy_q + 32'(wt_alloc) - 32'(wt_freed);
  end

  assign wt_spare = WTRACK_ENTRIES - wt_busy_q;

  a_wt_fresh_room :
  assert property (wt_refuse |-> (req_wt_held ? (wt_spare == 0) :
      (wt_spare <= 32'(wt_held_count) + 32'(wt_wake_count))))
  else $error("a store was refused for the tracker with %0d entries free", wt_spare);

  // Busy atomic queue entries, counted apart from the queue
  int unsigned aq_busy_q;
  int unsigned aq_spare;
  int unsigned port_reserved;  // entries held for woken atomics or just freed
  logic        aq_freed_q;
  logic        out_of_reset_q;
  logic        atomic_req;
  logic        atomic_take;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      aq_busy_q      <= 0;
      aq_freed_q     <= 1'b0;
      out_of_reset_q <= 1'b0;
    end else begin
      aq_busy_q      <= aq_busy_q + 32'(aq_alloc) - 32'(aq_freed);
      aq_freed_q     <= aq_freed;
      out_of_reset_q <= 1'b1;
    end
  end

  assign aq_spare = ATOMQ_ENTRIES - aq_busy_q;
  assign port_reserved = 32'(port_held_count) + 32'(port_wake_count);
  assign atomic_req = req_valid && (req_kind == DMEM_ATOMIC);
  assign atomic_take = atomic_req && req_ready && !req_refuse;

  a_aq_room :
  assert property (aq_alloc |-> aq_spare != 0);
  a_aq_count :
  assert property (aq_free == aq_spare)
  else $error("free queue count %0d with %0d entries free", aq_free, aq_spare);
  a_aq_wake_count :
  assert property (32'(port_wake_count) == 32'(aq_freed_q))
  else $error("port wake count %0d after %0d entries freed", port_wake_count, aq_freed_q);
  a_aq_fresh_room :
  assert property (port_refuse |-> (req_port_held ? (aq_spare == 0) :
      (aq_spare <= port_reserved)))
  else $error("an atomic lane was refused for the queue with %0d entries free", aq_spare);
  a_aq_refuse_atomic :
  assert property (port_refuse |-> atomic_req);
  // A lane without a hold leaves the held and just freed entries to the woken atomics.
  a_aq_hold_for_its_replay :
  assert property (atomic_take && !req_port_held |-> aq_spare > port_reserved)
  else $error("a fresh atomic lane took a queue entry held for a woken replay");
  // Atomic lanes are refused, never held off, so the LSU does not stall behind a full queue.
  a_atomic_not_held :
  assert property (out_of_reset_q && atomic_req |-> req_ready);

  // REFILLS BEHIND STALE MSHRS
  // An MSHR lacks data from its allocation to its last R beat. No read of a line may leave
  // while another MSHR of that line is stale and lacks data.
  logic [MSHRS-1:0] unfilled_q;
  logic [MSHRS-1:0] behind_stale;
  logic             data_ar;
  logic             data_r_last;

  assign data_ar = ar_valid && ar_ready && (ar_id < AXI_ID_REFILL_BASE);
  assign data_r_last = r_valid && r_ready && r_last && (r_id < AXI_ID_REFILL_BASE);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      unfilled_q <= '0;
    end else begin
      if (data_r_last) unfilled_q[r_id[$clog2(MSHRS)-1:0]] <= 1'b0;
      if (mshr_alloc) unfilled_q[mshr_alloc_idx] <= 1'b1;
    end
  end

  always_comb begin
    for (int m = 0; m < MSHRS; m++) begin
      behind_stale[m] = mshr_busy[m] && mshr_stale[m] && unfilled_q[m] && (m != int'(ar_id)) &&
          (mshr_line[m] == ar_addr[AXI_ADDR_W-1:LINE_OFF_W]);
    end
  end

  a_ar_behind_stale :
  assert property (data_ar |-> behind_stale == '0);

  // The L1D keeps one stale MSHR per held AR, which needs at most one stale MSHR per line.
  logic two_stale;

  always_comb begin
    two_stale = 1'b0;
    for (int m = 0; m < MSHRS; m++) begin
      for (int n = m + 1; n < MSHRS; n++) begin
        if (mshr_busy[m] && mshr_stale[m] && mshr_busy[n] && mshr_stale[n] &&
            (mshr_line[m] == mshr_line[n]))
          two_stale = 1'b1;
      end
    end
  end

  a_one_stale_per_line :
  assert property (!two_stale);

  // EVERY LOAD LINE ANSWERED ONCE
  logic [2**DMEM_TAG_W-1:0] open_q;
  logic                     load_take;

  assign load_take = req_valid && req_ready && !req_refuse && (req_kind == DMEM_LOAD);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else begin
      if (ld_valid && ld_ready) open_q[ld_tag] <= 1'b0;
      if (load_take) open_q[req_tag] <= 1'b1;
    end
  end

  a_tag_unique :
  assert property (load_take |-> !open_q[req_tag]);
  a_answer_once :
  assert property (ld_valid && ld_ready |-> open_q[ld_tag]);

  // FENCE
  logic fence_open_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) fence_open_q <= 1'b0;
    else if (fence_start) fence_open_q <= 1'b1;
    else if (fence_done) fence_open_q <= 1'b0;
  end

  a_fence_done :
  assert property (fence_done |-> fence_open_q);
  a_fence_one :
  assert property (fence_start |-> !fence_open_q);

  // A slot busy at an invalidation holds data read before it, so it must never install
  // afterwards. An install in the invalidation cycle itself is written and removed again.
  logic [SLOTS-1:0] before_inval_q;
  logic             any_line_valid;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      before_inval_q <= '0;
    end else begin
      if (fence_stale) before_inval_q <= slot_busy;
      else if (slot_alloc) before_inval_q[slot_alloc_idx] <= 1'b0;
    end
  end

  always_comb begin
    any_line_valid = 1'b0;
    for (int set = 0; set < SETS; set++) any_line_valid = any_line_valid || (line_valid[set] != '0);
  end

  a_no_install_from_before_inval :
  assert property (install_valid && !fence_stale |-> !before_inval_q[install_slot]);
  a_inval_clears_lines :
  assert property (fence_stale |=> !any_line_valid);

  // ENGINE TAKE ORDER
  // A slot whose last beat found the engine busy or other slots waiting is taken within SLOTS
  // takes of the engine, its own included.
  logic [SLOTS-1:0] waiting_q;
  int unsigned      passed_q     [SLOTS];
  logic             engine_take;
  logic [SLOTS-1:0] passed_over;

  assign engine_take = engine_fast || engine_start;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      waiting_q <= '0;
      for (int s = 0; s < SLOTS; s++) passed_q[s] <= 0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (!waiting_q[s]) passed_q[s] <= 0;
        else if (engine_take) passed_q[s] <= passed_q[s] + 1;
      end
      if (engine_start) waiting_q[engine_pick] <= 1'b0;
      if (wait_push) waiting_q[beat_slot] <= 1'b1;
    end
  end

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      passed_over[s] = waiting_q[s] && (passed_q[s] >= SLOTS - 1) &&
          !(engine_start && (engine_pick == s));
    end
  end

  a_engine_takes_waiting :
  assert property (engine_start |-> waiting_q[engine_pick]);
  a_engine_fast_only_idle :
  assert property (engine_fast |-> waiting_q == '0);
  a_waiting_slot_bound :
  assert property (engine_take |-> passed_over == '0)
  else $error("a waiting slot was passed over by %0d takes", SLOTS - 1);

  // COVER POINTS
  logic r_data_beat;
  logic b_beat;

  assign r_data_beat = r_valid && r_ready && (r_id < AXI_ID_REFILL_BASE);
  assign b_beat = b_valid && b_ready;

  c_mshr_all_busy :
  cover property (&mshr_busy);
  c_miss_queue_full :
  cover property (mq_full);
  c_merge_open_slot :
  cover property (mshr_merge);
  c_wtrack_full :
  cover property (wt_full);
  c_port_refuse :
  cover property (port_refuse);
  c_port_held_take :
  cover property (atomic_take && req_port_held && (aq_spare <= port_reserved));
  c_load_slverr :
  cover property (r_data_beat && (r_resp == AXI_RESP_SLVERR));
  c_load_decerr :
  cover property (r_data_beat && (r_resp == AXI_RESP_DECERR));
  c_store_slverr :
  cover property (b_beat && (b_resp == AXI_RESP_SLVERR));
  c_store_decerr :
  cover property (b_beat && (b_resp == AXI_RESP_DECERR));
  c_fence_behind_misses :
  cover property (fence_start && (mshr_busy != '0));
  c_ar_held_behind_stale :
  cover property ((hold_stale & mshr_busy) != '0);
  c_queued_behind_stale :
  cover property (mq_held);

  // An MSHR taken again in the cycle after its last beat, while its previous line still waits
  // in its slot for answers or the install.
  logic                     free_seen_q;
  logic [$clog2(MSHRS)-1:0] free_seen_idx_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) free_seen_q <= 1'b0;
    else free_seen_q <= mshr_free;
    free_seen_idx_q <= mshr_free_idx;
  end

  c_mshr_reuse_while_answering :
  cover property (free_seen_q && mshr_alloc && (mshr_alloc_idx == free_seen_idx_q) &&
                  slot_busy[mshr_slot[mshr_alloc_idx]]);
  c_slots_all_busy :
  cover property (&slot_busy);
  c_install_in_inval :
  cover property (install_valid && fence_stale);
  c_merge_into_last_answer :
  cover property (slot_merge_last && install_valid && (slots_kept == 0));

endmodule

bind sct_l1d sct_l1d_chk #(
    .WTRACK_ENTRIES(WTRACK_ENTRIES),
    .ATOMQ_ENTRIES (ATOMQ_ENTRIES)
) u_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .ar_valid      (axi.ar_valid),
    .ar_ready      (axi.ar_ready),
    .ar_id         (axi.ar_id),
    .ar_addr       (axi.ar_addr),
    .aw_valid      (axi.aw_valid),
    .aw_ready      (axi.aw_ready),
    .aw_addr       (axi.aw_addr),
    .aw_len        (axi.aw_len),
    .w_valid       (axi.w_valid),
    .w_ready       (axi.w_ready),
    .w_data        (axi.w_data),
    .w_strb        (axi.w_strb),
    .w_last        (axi.w_last),
    .b_valid       (axi.b_valid),
    .b_ready       (axi.b_ready),
    .b_resp        (axi.b_resp),
    .r_valid       (axi.r_valid),
    .r_ready       (axi.r_ready),
    .r_id          (axi.r_id),
    .r_last        (axi.r_last),
    .r_resp        (axi.r_resp),
    .atom_req_valid(atom.req_valid),
    .atom_req_ready(atom.req_ready),
    .atom_req_op   (atom.req_op),
    .atom_req_addr (atom.req_addr),
    .atom_req_data (atom.req_data),
    .req_valid     (dmem.req_valid),
    .req_ready     (dmem.req_ready),
    .req_refuse    (dmem.req_refuse),
    .req_kind      (dmem.req_kind),
    .req_tag       (dmem.req_tag),
    .ld_valid      (dmem.ld_valid),
    .ld_ready      (dmem.ld_ready),
    .ld_tag        (dmem.ld_tag),
    .mshr_alloc    (u_miss.alloc),
    .mshr_alloc_idx(u_miss.free_idx),
    .mshr_busy     (u_miss.mshr_busy),
    .mshr_free     (u_miss.r_free),
    .mshr_free_idx (u_miss.r_free_idx),
    .miss_take     (miss_take),
    .prt_full      (u_miss.prt_full),
    .mq_full       (32'(u_miss.mq_count_q) == u_miss.MQ_ENTRIES),
    .req_held      (dmem.req_held),
    .fresh_alloc   (miss_take && !u_miss.slot_merge),
    .mq_free       (u_miss.MQ_ENTRIES - 32'(u_miss.mq_count_q)),
    .mq_empty      (u_miss.mq_empty),
    .units_kept    (32'(u_miss.units_q)),
    .free_kept     (32'(u_miss.free_count_q)),
    .slots_kept    (32'(u_miss.slot_count_q)),
    .alloc_reserved(32'(reserved)),
    .slot_merge_last(miss_take && u_miss.slot_answered && u_miss.slot_answer_merge),
    .mq_pop        (u_miss.mq_pop),
    .mshr_merge    (miss_take && u_miss.slot_merge),
    .mshr_stale    (u_miss.stale_q),
    .hold_stale    (u_miss.hold_stale_q),
    .mshr_line     (u_miss.mline_q),
    .mshr_slot     (u_miss.slot_q),
    .mq_held       (|(u_miss.mq_valid_q & u_miss.mq_hold_q)),
    .slot_busy     (u_miss.u_fill.slot_busy),
    .slot_stale    (u_miss.u_fill.stale_q),
    .slot_closed   (u_miss.u_fill.closed_q),
    .slot_line     (u_miss.u_fill.line_q),
    .slot_alloc    (u_miss.u_fill.alloc_i),
    .slot_alloc_idx(u_miss.u_fill.free_idx_o),
    .slot_free     (u_miss.u_fill.freed_o),
    .slot_free_idx (u_miss.u_fill.fe_slot_q),
    .install_valid (install_valid),
    .install_slot  (u_miss.u_fill.fe_slot_q),
    .req_line      (dmem.req_line),
    .engine_fast   (u_miss.u_fill.fe_fast),
    .engine_start  (u_miss.u_fill.fe_start && !u_miss.u_fill.fe_fast),
    .engine_pick   (u_miss.u_fill.fe_pick),
    .wait_push     (u_miss.u_fill.wait_push),
    .beat_slot     (u_miss.u_fill.beat_slot_i),
    .line_valid    (valid_q),
    .wt_alloc      (wt_alloc),
    .wt_full       (wt_free == '0),
    .wt_freed      (wt_freed),
    .wt_refuse     (dmem.req_valid && dmem.req_ready && dmem.req_refuse &&
        (dmem.req_res == WAIT_WTRACK)),
    .req_wt_held   (dmem.req_wt_held),
    .wt_held_count (dmem.wt_held_count),
    .wt_wake_count (dmem.wake_count[WAIT_WTRACK]),
    .aq_alloc      (aq_alloc),
    .aq_free       (32'(aq_free)),
    .aq_freed      (aq_freed),
    .port_refuse   (dmem.req_valid && dmem.req_ready && dmem.req_refuse &&
        (dmem.req_res == WAIT_PORT)),
    .req_port_held (dmem.req_port_held),
    .port_held_count(dmem.port_held_count),
    .port_wake_count(dmem.wake_count[WAIT_PORT]),
    .fence_start   (fence_start),
    .fence_stale   (fence_stale),
    .fence_done    (dmem.fence_done)
);
