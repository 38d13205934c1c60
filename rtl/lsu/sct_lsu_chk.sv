// Assertions on the LSU, bound into every sct_lsu.
module sct_lsu_chk
  import sct_cfg_pkg::*;
  import sct_pkg::*;
  import sct_mem_pkg::*;
  import sct_lsu_pkg::*;
#(
    parameter int unsigned LIT_ENTRIES = LOAD_ENTRIES,
    parameter int unsigned UNIT_W      = 3
) (
    input logic clk_i,
    input logic rst_ni,

    // LINE REQUESTS
    input logic                        req_valid,
    input logic                        req_ready,
    input dmem_kind_e                  req_kind,
    input line_addr_t                  req_line,
    input lane_mask_t                  req_lanes,
    input dmem_tag_t                   req_tag,
    input logic       [ LINE_BITS-1:0] req_wdata,
    input logic       [LINE_BYTES-1:0] req_wstrb,

    // HELD ALLOCATIONS
    input logic [NUM_WARPS-1:0] hold,
    input logic [   HELD_W-1:0] held_count,

    // WAKE-UP
    input logic      [NUM_WARPS-1:0] waiting,
    input logic      [NUM_WARPS-1:0] woken,
    input wait_res_e                 wait_res       [   NUM_WARPS],
    input logic      [   WAKE_W-1:0] freed          [NUM_WAIT_RES],
    input logic                      wait_arrive,
    input warp_id_t                  wait_warp,
    input wait_res_e                 wait_arrive_res,
    input logic                      wt_holder,
    input logic      [NUM_WARPS-1:0] wt_hold,
    input logic      [NUM_WARPS-1:0] wt_hold_set,
    input logic      [   HELD_W-1:0] wt_held_count,
    input logic                      port_holder,
    input logic      [NUM_WARPS-1:0] port_hold,
    input logic      [NUM_WARPS-1:0] port_hold_set,
    input logic      [   HELD_W-1:0] port_held_count,
    input logic                      req_refuse,
    input wait_res_e                 req_res,
    input logic      [NUM_WARPS-1:0] order_drop,

    // EVENTS AND TRAPS
    input logic       [NUM_PARTITIONS-1:0] refuse_valid,
    input lane_mask_t [NUM_PARTITIONS-1:0] refuse_mask,
    input logic                            trap_valid,
    input lane_mask_t                      trap_mask,
    input logic       [NUM_PARTITIONS-1:0] trap_retire,    // trapping writeback taken
    input logic       [NUM_PARTITIONS-1:0] trap_ask,       // trapping source holds the grant
    input logic       [NUM_PARTITIONS-1:0] trap_gnt,
    input logic       [NUM_PARTITIONS-1:0] trap_wait,

    // WRITEBACKS
    input logic       [NUM_PARTITIONS-1:0] wb_valid,
    input logic       [NUM_PARTITIONS-1:0] wb_ready,
    input lane_mask_t [NUM_PARTITIONS-1:0] wb_mask,
    input logic       [NUM_PARTITIONS-1:0] wb_last,

    // LINE TAGS AND LOAD ENTRIES
    input logic                                lt_take,
    input dmem_tag_t                           lt_idx,
    input logic      [      2**DMEM_TAG_W-1:0] lt_valid,
    input logic                                ld_pop,
    input dmem_tag_t                           ld_tag,
    input logic                                lit_alloc,
    input logic      [$clog2(LIT_ENTRIES)-1:0] lit_idx,
    input logic      [        LIT_ENTRIES-1:0] lit_valid,
    input logic                                lit_final,
    input logic      [$clog2(LIT_ENTRIES)-1:0] lit_final_idx,

    // ADDRESS STAGE
    input logic       addr_valid,
    input logic       addr_replay,
    input logic       addr_atomic,
    input logic       addr_take,
    input logic       check_free,   // the check stage takes an instruction
    input lane_mask_t addr_mis,
    input lane_mask_t addr_range,

    // UNITS OF THE LSU
    input logic [NUM_WARPS-1:0] unit_hold[LSU_UNITS],
    input logic [NUM_WARPS-1:0] unit_hold_set[LSU_UNITS],
    input logic [HELD_W-1:0] unit_held_count[LSU_UNITS],
    input logic [UNIT_W-1:0] unit_free[LSU_UNITS],
    input logic check_shared,  // a shared instruction is due its step
    input logic check_move,  // the check stage moves an instruction
    input logic refuse,  // refused in the request stage
    input wait_res_e refuse_res,

    // SHARED HAND-OVER AND RESULT
    input logic       smem_free,
    input logic       smem_spare,
    input logic       smem_wb_valid,
    input logic       smem_wb_gnt,
    input lane_mask_t smem_wb_mask,
    input warp_data_t smem_wb_data,
    input lsu_trap_t  smem_wb_trap,
    input warp_id_t   smem_start_warp,
    input word_t      smem_start_pc,
    input warp_id_t   smem_out_warp,
    input word_t      smem_out_pc,
    input logic       smem_res_valid,
    input logic       smem_gather_hold,
    input logic       smem_round_load,
    input logic       smem_round_valid,

    // COVERED EVENTS
    input logic       line_split,
    input logic       mis_trap,
    input logic       smem_start,
    input mem_op_t    smem_op,
    input lane_mask_t smem_lanes,
    input warp_data_t smem_addr,
    input logic       smem_issue,
    input logic       smem_load,
    input logic       smem_atomic,
    input lane_mask_t smem_served,

    // SHARED ROUNDS
    input lane_mask_t        smem_pend,
    input lane_mask_t        smem_blocked,
    input logic       [31:2] smem_word   [WARP_SIZE],

    // MEMORY ORDER
    input logic     init_valid,
    input warp_id_t init_warp,
    input logic     req_taken,     // the L1D accepts the request
    input warp_id_t req_warp,
    input mem_seq_t req_seq,
    input logic     accept_valid,  // every lane of an instruction is accepted
    input warp_id_t accept_warp,
    input mem_seq_t accept_seq,
    input logic     local_valid,   // hand-over to shared memory or the fence queue
    input warp_id_t local_warp,
    input mem_seq_t local_seq
);

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // MEMORY ORDER
  // Numbers start at zero at launch and every acceptance takes the next, so the count of a
  // warp's acceptances is its oldest unaccepted number. A dropped instruction ends the count,
  // because nothing younger of its warp is accepted after it.
  mem_seq_t accepted_q[NUM_WARPS];
  mem_seq_t local_oldest;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int w = 0; w < NUM_WARPS; w++) accepted_q[w] <= '0;
    end else begin
      if (accept_valid) accepted_q[accept_warp] <= accepted_q[accept_warp] + 1'b1;
      if (init_valid) accepted_q[init_warp] <= '0;
    end
  end

  assign local_oldest = accepted_q[local_warp] +
      mem_seq_t'(accept_valid && (accept_warp == local_warp));

  a_accept_in_order :
  assert property (accept_valid |-> accept_seq == accepted_q[accept_warp])
  else
    $error("warp %0d accepted number %0d while %0d is the oldest", accept_warp, accept_seq,
           accepted_q[accept_warp]);

  a_request_oldest :
  assert property (req_taken |-> req_seq == accepted_q[req_warp])
  else
    $error("warp %0d request of number %0d taken while %0d is unaccepted", req_warp, req_seq,
           accepted_q[req_warp]);

  a_local_oldest :
  assert property (local_valid |-> local_seq == local_oldest)
  else
    $error("warp %0d hand-over of number %0d while %0d is unaccepted", local_warp, local_seq,
           local_oldest);

  // REQUEST HELD UNTIL TAKEN
  a_req_stable :
  assert property (req_valid && !req_ready |=> req_valid && $stable(
      req_kind
  ) && $stable(
      req_line
  ) && $stable(
      req_lanes
  ) && $stable(
      req_tag
  ) && $stable(
      req_wdata
  ) && $stable(
      req_wstrb
  ));
  a_req_lanes :
  assert property (req_valid |-> req_lanes != '0);

  // HELD ALLOCATIONS
  // The count of held units is summed apart from the hold flags, so it must match them.
  a_held_count :
  assert property (32'(held_count) == $countones(hold))
  else $error("held count %0d with %0d holds", held_count, $countones(hold));
  a_wt_held_count :
  assert property (32'(wt_held_count) == $countones(wt_hold))
  else $error("tracker held count %0d with %0d holds", wt_held_count, $countones(wt_hold));
  a_port_held_count :
  assert property (32'(port_held_count) == $countones(port_hold))
  else $error("atomic queue held count %0d with %0d holds", port_held_count, $countones(port_hold));

  // WAKE-UP BOUND
  // Units freed while a warp waits go to the waiters older than it, at most NUM_WARPS - 1, so a
  // waiter not woken has seen fewer than NUM_WARPS units since its refusal, that cycle included.
  int unsigned units_q   [NUM_WARPS];
  logic        wake_late;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int w = 0; w < NUM_WARPS; w++) units_q[w] <= 0;
    end else begin
      for (int w = 0; w < NUM_WARPS; w++) begin
        if (wait_arrive && (wait_warp == warp_id_t'(w))) units_q[w] <= 32'(freed[wait_arrive_res]);
        else if (waiting[w] && (units_q[w] < NUM_WARPS))
          units_q[w] <= units_q[w] + 32'(freed[wait_res[w]]);
      end
    end
  end

  always_comb begin
    wake_late = 1'b0;
    for (int w = 0; w < NUM_WARPS; w++) begin
      if (waiting[w] && !woken[w] && (units_q[w] + 32'(freed[wait_res[w]]) >= NUM_WARPS))
        wake_late = 1'b1;
    end
  end

  a_wake_within_units :
  assert property (!wake_late)
  else $error("a waiter was not woken within %0d units of its resource", NUM_WARPS);

  // HELD ENTRIES OF THE L1D
  // No fresh request takes the tracker or atomic queue entry that woke a waiter.
  a_wt_wake_kept :
  assert property (!(wt_holder && req_valid && req_ready && req_refuse && (req_res == WAIT_WTRACK)))
  else $error("a woken store was refused again for the write tracker");
  a_port_wake_kept :
  assert property (!(port_holder && req_valid && req_ready && req_refuse && (req_res == WAIT_PORT)))
  else $error("a woken atomic was refused again for the atomic queue");

  // A tracker or atomic queue hold covers the first request of its replay only.
  localparam int unsigned ENTRY_HOLDS = 2;

  logic [ENTRY_HOLDS-1:0] entry_holder;
  logic [NUM_WARPS-1:0] entry_hold_set[ENTRY_HOLDS];
  logic [ENTRY_HOLDS-1:0] entry_second;  // a held request after the first

  assign entry_holder      = {port_holder, wt_holder};
  assign entry_hold_set[0] = wt_hold_set;
  assign entry_hold_set[1] = port_hold_set;

  for (genvar h = 0; h < ENTRY_HOLDS; h++) begin : g_entry
    logic     [NUM_WARPS-1:0] used_q;
    mem_seq_t                 used_seq_q[NUM_WARPS];
    logic                     used;

    assign used = entry_holder[h] && req_valid && req_ready;

    always_ff @(posedge clk_i) begin
      if (!rst_ni) used_q <= '0;
      else used_q <= (used_q | (used ? (NUM_WARPS'(1) << wait_warp) : '0)) & ~entry_hold_set[h];
    end

    always_ff @(posedge clk_i) begin
      if (used) used_seq_q[wait_warp] <= req_seq;
    end

    assign entry_second[h] = entry_holder[h] && req_valid && used_q[wait_warp] &&
        (req_seq == used_seq_q[wait_warp]);
  end

  a_wt_hold_first_line :
  assert property (!entry_second[0])
  else $error("a tracker hold covered a second line of its replay");
  a_port_hold_first_lane :
  assert property (!entry_second[1])
  else $error("an atomic queue hold covered a second lane of its replay");

  c_refuse_port :
  cover property (req_valid && req_ready && req_refuse && (req_res == WAIT_PORT));

  // UNITS OF THE LSU
  // A fresh atomic never waits for a slot in the address stage, and a shared instruction never
  // waits for shared memory in the check stage. Both are refused instead.
  a_atomic_no_wait :
  assert property (addr_valid && addr_atomic && check_free |-> addr_take)
  else $error("an atomic waited in the address stage");
  a_shared_no_wait :
  assert property (check_shared |-> check_move)
  else $error("a shared instruction waited in the check stage");

  for (genvar u = 0; u < LSU_UNITS; u++) begin : g_unit
    localparam wait_res_e RES = (u == UNIT_BANK) ? WAIT_BANK : WAIT_SLOT;

    logic     [NUM_WARPS-1:0] woke_q;
    mem_seq_t                 woke_seq_q[NUM_WARPS];

    a_held_count :
    assert property (32'(unit_held_count[u]) == $countones(unit_hold[u]))
    else $error("unit %0d held count %0d with %0d holds", u, unit_held_count[u],
                $countones(unit_hold[u]));

    // A held unit stays free until the replay it is held for takes it.
    a_held_free :
    assert property (32'(unit_held_count[u]) <= 32'(unit_free[u]))
    else $error("unit %0d has %0d holds and %0d free", u, unit_held_count[u], unit_free[u]);

    // A woken instruction is remembered until its acceptance, its drop or a refusal for
    // another reason, and is never refused again for the unit that woke it.
    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        woke_q <= '0;
      end else begin
        for (int w = 0; w < NUM_WARPS; w++) begin
          if (unit_hold_set[u][w]) begin
            woke_q[w] <= 1'b1;
          end else if ((accept_valid && (accept_warp == warp_id_t'(w))) || order_drop[w] ||
                       (refuse && (req_warp == warp_id_t'(w)) && (req_seq == woke_seq_q[w]))) begin
            woke_q[w] <= 1'b0;
          end
        end
      end
    end

    always_ff @(posedge clk_i) begin
      for (int w = 0; w < NUM_WARPS; w++) begin
        if (unit_hold_set[u][w]) woke_seq_q[w] <= accepted_q[w];
      end
    end

    a_wake_kept :
    assert property (!(refuse && (refuse_res == RES) && woke_q[req_warp] &&
                       (req_seq == woke_seq_q[req_warp])))
    else $error("warp %0d was refused again for unit %0d after its wake", req_warp, u);

    c_refused :
    cover property (refuse && (refuse_res == RES));
    c_held_taken :
    cover property (woke_q != '0 && (accept_valid && woke_q[accept_warp]));
  end

  // LINE HOLDS OF THE L1D
  // A store or atomic refused for order holds its line, and the L1D ends the hold at the next
  // store or atomic of the warp that it accepts. The replay starts at the lowest lane left, so
  // that request must be of the held line.
  logic       [NUM_WARPS-1:0] line_hold_q;
  line_addr_t                 line_hold_addr_q[NUM_WARPS];
  logic                       write_req;

  assign write_req = req_valid && ((req_kind == DMEM_STORE) || (req_kind == DMEM_ATOMIC));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      line_hold_q <= '0;
    end else begin
      line_hold_q <= line_hold_q & ~order_drop;
      if (write_req && req_taken) line_hold_q[req_warp] <= 1'b0;
      if (write_req && req_ready && req_refuse && (req_res == WAIT_ORDER))
        line_hold_q[req_warp] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_req && req_ready && req_refuse && (req_res == WAIT_ORDER))
      line_hold_addr_q[req_warp] <= req_line;
  end

  a_order_hold_line :
  assert property (write_req && req_taken && line_hold_q[req_warp] |->
                   req_line == line_hold_addr_q[req_warp])
  else $error("warp %0d ended its line hold with a request of another line", req_warp);

  // A replay carries only lanes that passed the address checks at the first pass, unless it
  // was refused at a local step before anything of it was recorded.
  a_replay_no_fault :
  assert property (addr_valid && addr_replay |-> (addr_mis == '0) && (addr_range == '0));

  // SHARED HAND-OVER
  a_smem_start_free :
  assert property (smem_start |-> smem_free || smem_spare);
  a_smem_start_lanes :
  assert property (smem_start |-> smem_lanes != '0);

  // The round register takes an instruction only when its own has no lane left, after the lanes
  // that wait on a write of the data stage.
  a_smem_round_load :
  assert property (smem_round_load |-> !smem_round_valid ||
                   (smem_issue && ((smem_pend & ~smem_served) == '0)));

  // SHARED RESULT HELD UNTIL GRANTED
  a_smem_wb_held :
  assert property (smem_wb_valid && !smem_wb_gnt |=> smem_wb_valid && $stable(
      smem_wb_mask
  ) && $stable(
      smem_wb_data
  ) && $stable(
      smem_wb_trap
  ) && $stable(
      smem_out_warp
  ) && $stable(
      smem_out_pc
  ));
  a_smem_gnt_valid :
  assert property (smem_wb_gnt |-> smem_wb_valid);
  // No round starts while the gather register holds a finished instruction.
  a_smem_hold_stall :
  assert property (smem_gather_hold |-> !smem_issue);
  a_smem_hold_behind_result :
  assert property (smem_gather_hold && !$past(
      smem_gather_hold
  ) |-> smem_res_valid || $past(
      smem_res_valid
  ));

  // SHARED RESULTS IN HAND-OVER ORDER
  // Five instructions at most are held: waiting, spare, round, gather or data stage, and result.
  localparam int unsigned SMEM_HELD = 5;

  warp_id_t smem_order_warp_q[SMEM_HELD];
  word_t    smem_order_pc_q  [SMEM_HELD];
  logic [2:0] smem_count_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      smem_count_q <= '0;
    end else begin
      smem_count_q <= smem_count_q + 3'(smem_start) - 3'(smem_wb_gnt);
      for (int i = 0; i < SMEM_HELD; i++) begin
        logic [2:0] slot;

        slot = smem_wb_gnt ? 3'(i + 1) : 3'(i);
        if (smem_start && (slot == smem_count_q)) begin
          smem_order_warp_q[i] <= smem_start_warp;
          smem_order_pc_q[i]   <= smem_start_pc;
        end else if (smem_wb_gnt && (i + 1 < SMEM_HELD)) begin
          smem_order_warp_q[i] <= smem_order_warp_q[i+1];
          smem_order_pc_q[i]   <= smem_order_pc_q[i+1];
        end
      end
    end
  end

  a_smem_held_bound :
  assert property (smem_count_q <= 3'(SMEM_HELD));
  a_smem_wb_held_instruction :
  assert property (smem_wb_valid |-> smem_count_q != '0);
  a_smem_wb_order :
  assert property (smem_wb_valid |-> (smem_out_warp == smem_order_warp_q[0]) &&
                   (smem_out_pc == smem_order_pc_q[0]));

  // EVENTS
  for (genvar p = 0; p < NUM_PARTITIONS; p++) begin : g_part
    a_refuse_lanes :
    assert property (refuse_valid[p] |-> refuse_mask[p] != '0);
    a_wb_stable :
    assert property (wb_valid[p] && !wb_ready[p] |=> wb_valid[p] && $stable(
        wb_mask[p]
    ) && $stable(
        wb_last[p]
    ));
  end

  a_trap_lanes :
  assert property (trap_valid |-> trap_mask != '0);

  // A trap is reported in the cycle its last writeback is taken
  a_trap_at_retire :
  assert property (trap_valid |-> (wb_valid & wb_ready & wb_last) != '0);

  // ONE TRAP REPORT AT A TIME
  // A granted trap is owed until its report, and no second one is granted before it.
  logic trap_owed_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) trap_owed_q <= 1'b0;
    else if (trap_gnt != '0) trap_owed_q <= 1'b1;
    else if (trap_valid) trap_owed_q <= 1'b0;
  end

  a_trap_one_retire :
  assert property ($onehot0(trap_retire));
  a_trap_one_grant :
  assert property ($onehot0(trap_gnt));
  a_trap_report_owed :
  assert property (trap_valid |-> trap_owed_q);
  a_trap_grant_free :
  assert property (trap_gnt != '0 |-> !trap_owed_q || trap_valid);
  a_trap_reported :
  assert property (trap_owed_q && !trap_valid |=> trap_owed_q);

  c_trap_both_asks :
  cover property (!$onehot0(trap_ask));
  c_trap_held_second :
  cover property (trap_ask != '0 && trap_wait != '0);

  // TAGS AND ENTRIES NEVER TAKEN TWICE OR FREED WHEN IDLE
  a_lt_take :
  assert property (lt_take |-> !lt_valid[lt_idx]);
  a_lt_answer :
  assert property (ld_pop |-> lt_valid[ld_tag]);
  a_lit_alloc :
  assert property (lit_alloc |-> !lit_valid[lit_idx]);

  // EVERY LOAD ENTRY RETIRES ONCE
  logic [LIT_ENTRIES-1:0] retired_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      retired_q <= '0;
    end else begin
      if (lit_final) retired_q[lit_final_idx] <= 1'b1;
      if (lit_alloc) retired_q[lit_idx] <= 1'b0;
    end
  end

  a_lit_final_once :
  assert property (lit_final |-> lit_valid[lit_final_idx] && !retired_q[lit_final_idx]);

  // SHARED ROUNDS
  // Word addresses are those of the round register.
  logic lead_missed;
  logic served_idle;
  logic rows_mixed;
  logic word_split;

  always_comb begin
    lead_missed = 1'b0;
    served_idle = (smem_served & ~smem_pend) != '0 || (smem_served & smem_blocked) != '0;
    rows_mixed  = 1'b0;
    word_split  = 1'b0;
    for (int l = 0; l < WARP_SIZE; l++) begin
      logic lowest;

      lowest = smem_pend[l];
      for (int k = 0; k < l; k++) begin
        if (smem_pend[k] && (smem_word[k][6:2] == smem_word[l][6:2])) lowest = 1'b0;
      end
      if (lowest && !smem_blocked[l] && !smem_served[l]) lead_missed = 1'b1;
      for (int k = 0; k < WARP_SIZE; k++) begin
        if ((k != l) && (smem_word[k][6:2] == smem_word[l][6:2]) && smem_served[l]) begin
          if (smem_served[k] && (smem_atomic || (smem_word[k] != smem_word[l]))) begin
            rows_mixed = 1'b1;
          end
          if (!smem_atomic && smem_pend[k] && !smem_served[k] &&
              (smem_word[k] == smem_word[l])) begin
            word_split = 1'b1;
          end
        end
      end
    end
  end

  // The lowest pending lane of a bank is served in every round, unless the bank is written by the
  // data stage and the lane does not read the written word.
  a_smem_lead :
  assert property (smem_issue |-> !lead_missed);
  a_smem_served_pending :
  assert property (smem_issue |-> !served_idle);
  // A bank serves one word per round, and one lane of it for an atomic.
  a_smem_one_word :
  assert property (smem_issue |-> !rows_mixed);
  // Every pending lane of a served word is broadcast in the same round.
  a_smem_broadcast :
  assert property (smem_issue |-> !word_split);

  // COVER POINTS
  // Shared rounds are counted per instruction in the round register.
  logic [5:0] rounds_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || (smem_issue && ((smem_pend & ~smem_served) == '0))) rounds_q <= '0;
    else if (smem_issue && (smem_served != '0)) rounds_q <= rounds_q + 6'd1;
  end

  logic one_word;
  logic bank_shared;

  always_comb begin
    one_word = 1'b1;
    for (int l = 1; l < WARP_SIZE; l++) begin
      if (smem_addr[l] != smem_addr[0]) one_word = 1'b0;
    end
    bank_shared = 1'b0;
    for (int l = 0; l < WARP_SIZE; l++) begin
      for (int k = l + 1; k < WARP_SIZE; k++) begin
        if (smem_served[l] && smem_served[k] && (smem_word[l][6:2] == smem_word[k][6:2])) begin
          bank_shared = 1'b1;
        end
      end
    end
  end

  c_smem_32way_conflict :
  cover property (smem_issue && !smem_atomic && (rounds_q == 6'd31));
  c_smem_broadcast :
  cover property (smem_issue && smem_load && bank_shared);
  c_smem_32_lane_add :
  cover property (smem_start && (smem_op.kind == MEM_AMO) && (smem_op.amo == AMO_ADD) &&
                  (smem_lanes == '1) && one_word);
  c_line_cross :
  cover property (line_split);
  c_misaligned_trap :
  cover property (mis_trap);

endmodule

bind sct_lsu sct_lsu_chk #(
    .UNIT_W(UNIT_W)
) u_chk (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .req_valid       (dmem.req_valid),
    .req_ready       (dmem.req_ready),
    .req_kind        (dmem.req_kind),
    .req_line        (dmem.req_line),
    .req_lanes       (dmem.req_lanes),
    .req_tag         (dmem.req_tag),
    .req_wdata       (dmem.req_wdata),
    .req_wstrb       (dmem.req_wstrb),
    .hold            (u_order.hold_q),
    .held_count      (u_order.held_count_q),
    .waiting         (u_order.waiting),
    .woken           (u_order.woken),
    .wait_res        (u_order.wait_res_q),
    .freed           (u_order.freed),
    .wait_arrive     (u_order.res_ref),
    .wait_warp       (q_inst_q.warp),
    .wait_arrive_res (refuse_res),
    .wt_holder       (dmem.req_wt_held),
    .wt_hold         (u_order.wt_hold_q),
    .wt_held_count   (u_order.wt_held_count_q),
    .wt_hold_set     (u_order.wt_hold_set),
    .port_holder     (dmem.req_port_held),
    .port_hold       (u_order.port_hold_q),
    .port_hold_set   (u_order.port_hold_set),
    .port_held_count (u_order.port_held_count_q),
    .req_refuse      (dmem.req_refuse),
    .req_res         (dmem.req_res),
    .order_drop      (dmem.order_drop),
    .refuse_valid    (chk_refuse_valid),
    .refuse_mask     (chk_refuse_mask),
    .trap_valid      (trap.valid),
    .trap_mask       (trap.mask),
    .trap_retire     (u_retire.trap_retire),
    .trap_ask        (u_retire.trap_ask),
    .trap_gnt        (u_retire.trap_grant),
    .trap_wait       (u_retire.trap_wait),
    .wb_valid        (chk_wb_valid),
    .wb_ready        (chk_wb_ready),
    .wb_mask         (chk_wb_mask),
    .wb_last         (chk_wb_last),
    .lt_take         (u_load.lt_take_i),
    .lt_idx          (u_load.lt_idx_o),
    .lt_valid        (u_load.lt_valid_q),
    .ld_pop          (u_load.r0_pop),
    .ld_tag          (dmem.ld_tag),
    .lit_alloc       (lit_alloc),
    .lit_idx         (lit_idx),
    .lit_valid       (u_load.lit_valid_q),
    .lit_final       (u_load.r1_adv && u_load.r1_final),
    .lit_final_idx   (u_load.r1_lit_q),
    .addr_valid      (addr_valid_q),
    .addr_replay     (addr_inst_q.replay && !chk_recheck),
    .addr_atomic     (addr_class == OP_GATOM),
    .addr_take       (addr_take),
    .check_free      (c_free),
    .unit_hold       (u_order.unit_hold_q),
    .unit_hold_set   (u_order.unit_hold_set),
    .unit_held_count (u_order.unit_count_q),
    .unit_free       (unit_free),
    .check_shared    (c_valid_q && (c_class_q == OP_SHARED) && c_local_q && q_free),
    .check_move      (q_load),
    .refuse          (q_ref),
    .refuse_res      (refuse_res),
    .addr_mis        (addr_mis),
    .addr_range      (addr_range),
    .smem_free       (smem_free),
    .smem_spare      (smem_spare),
    .smem_wb_valid   (smem_wb_valid),
    .smem_wb_gnt     (smem_wb_gnt),
    .smem_wb_mask    (smem_wb.mask),
    .smem_wb_data    (smem_wb.data),
    .smem_wb_trap    (smem_wb_trap),
    .smem_start_warp (u_smem.inst_i.warp),
    .smem_start_pc   (u_smem.inst_i.pc),
    .smem_out_warp   (u_smem.out_head.inst.warp),
    .smem_out_pc     (u_smem.out_head.inst.pc),
    .smem_res_valid  (u_smem.res_valid_q),
    .smem_gather_hold(u_smem.gather_hold_q),
    .smem_round_load (u_smem.take_wait || u_smem.take_input),
    .smem_round_valid(u_smem.round_valid_q),
    .line_split      (chk_line_split),
    .mis_trap        (chk_mis_trap),
    .smem_start      (u_smem.start_i),
    .smem_op         (u_smem.inst_i.mem),
    .smem_lanes      (u_smem.lanes_i),
    .smem_addr       (u_smem.addr_i),
    .smem_issue      (u_smem.issue),
    .smem_load       (u_smem.is_load),
    .smem_atomic     (u_smem.is_atomic),
    .smem_served     (u_smem.served),
    .smem_pend       (u_smem.pend_q),
    .smem_blocked    (u_smem.blocked),
    .smem_word       (u_smem.round_word),
    .init_valid      (warp_ctl.init_valid),
    .init_warp       (warp_ctl.init_warp),
    .req_taken       (q_take),
    .req_warp        (q_inst_q.warp),
    .req_seq         (q_inst_q.seq),
    .accept_valid    (q_accept_final),
    .accept_warp     (q_inst_q.warp),
    .accept_seq      (q_inst_q.seq),
    .local_valid     (smem_start || fq_push),
    .local_warp      (c_inst_q.warp),
    .local_seq       (c_inst_q.seq)
);
