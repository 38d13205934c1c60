// Issue, hold and retirement rules of the scheduler, checked from its ports.
module sct_sched_chk
  import sct_cfg_pkg::*;
  import sct_pkg::*;
#(
    parameter int unsigned PARTITION   = 0,
    parameter int unsigned DIV_COUNT_W = 2,
    parameter int unsigned PORTS       = 5   // retirement ports
) (
    input logic                                    clk_i,
    input logic                                    rst_ni,
    input logic                                    init_valid_i,
    input warp_id_t                                init_warp_i,
    input logic          [          NUM_WARPS-1:0] init_onehot_i,
    input logic          [          NUM_WARPS-1:0] abort_i,
    input logic                                    issue_valid_i,
    input cu_id_t                                  issue_cu_i,
    input lwarp_id_t                               issue_warp_i,
    input uop_t                                    issue_uop_i,
    input lane_mask_t                              issue_mask_i,
    input logic                                    issue_replay_i,
    input mem_seq_t                                issue_seq_i,
    input logic          [             NUM_CU-1:0] collected_i,
    input logic                                    div_start_i,
    input logic          [        DIV_COUNT_W-1:0] div_count_i,
    input logic          [WARPS_PER_PARTITION-1:0] div_wait_i,
    input logic                                    retire_valid_i [PORTS],
    input lwarp_id_t                               retire_warp_i  [PORTS],
    input reg_t                                    retire_rd_i    [PORTS],
    input logic                                    retire_rd_we_i [PORTS],
    input retire_class_e                           retire_rclass_i[PORTS],
    input logic                                    accept_valid_i,
    input lwarp_id_t                               accept_warp_i,
    input logic                                    refuse_valid_i,
    input lwarp_id_t                               refuse_warp_i,
    input lane_mask_t                              refuse_mask_i,
    input wait_res_e                               refuse_res_i,
    input mem_seq_t                                refuse_seq_i,
    input logic                                    trap_valid_i,
    input warp_id_t                                trap_warp_i,
    input logic                                    pop_i,
    input logic                                    take_new_i,
    input logic                                    take_replay_i,
    input logic          [WARPS_PER_PARTITION-1:0] wake_i,
    input logic          [WARPS_PER_PARTITION-1:0][MEM_SLOTS-1:0] drop_i,
    input logic          [WARPS_PER_PARTITION-1:0] warp_idle_i
);

  localparam int unsigned WARPS = WARPS_PER_PARTITION;
  localparam int unsigned REGS = 64;
  localparam int unsigned COUNT_W = 8;
  localparam int unsigned SFU_CU_CAP = 2;
  localparam int unsigned LSU_CU_CAP = 3;
  localparam int unsigned DIV_CREDITS = 2;  // divides between issue and the divider start
  localparam int unsigned PASS_BOUND = MEM_SLOTS * (WARPS - 1);  // replays ahead of a woken entry

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [5:0] reg_index_t;

  function automatic reg_index_t index_of(input reg_t r);
    return {r.fp, r.num};
  endfunction

  function automatic logic writes(input logic rd_we, input reg_t rd);
    return rd_we && (rd.fp || (rd.num != 5'd0));
  endfunction

  function automatic retire_class_e class_of(input uop_t uop);
    if (uop.pipe != PIPE_LSU) return RETIRE_OTHER;
    case (uop.mem.kind)
      MEM_LOAD: return RETIRE_LOAD;
      MEM_STORE: return RETIRE_STORE;
      MEM_AMO, MEM_LR, MEM_SC: return RETIRE_ATOMIC;
      default: return RETIRE_OTHER;
    endcase
  endfunction

  // MODEL STATE
  logic          [NUM_CU-1:0] cu_busy_q;
  logic          [NUM_CU-1:0] cu_sfu_q;
  logic          [NUM_CU-1:0] cu_lsu_q;
  lwarp_id_t                  cu_warp_q    [NUM_CU];
  logic          [  REGS-1:0] cu_reads_q   [NUM_CU];
  logic          [  REGS-1:0] pending_q    [ WARPS];
  count_t                     total_q      [ WARPS];
  count_t                     class_q      [ WARPS] [4];
  logic          [ WARPS-1:0] serial_q;
  mem_seq_t                   mem_issue_q  [ WARPS];  // next number to issue
  mem_seq_t                   mem_accept_q [ WARPS];  // oldest unaccepted number
  logic          [  REGS-1:0] mem_reads_q  [ WARPS] [MEM_SLOTS];
  logic          [MEM_SLOTS-1:0] replay_q  [ WARPS];
  lane_mask_t                 replay_mask_q[ WARPS] [MEM_SLOTS];

  // ISSUE DECODE
  logic          [  REGS-1:0] issue_reads;
  logic                       issue_writes;
  logic                       issue_new;
  reg_index_t                 issue_rd;

  always_comb begin
    issue_reads = '0;
    if (issue_uop_i.rs1_re && (issue_uop_i.rs1.fp || issue_uop_i.rs1.num != 0))
      issue_reads[index_of(issue_uop_i.rs1)] = 1'b1;
    if (issue_uop_i.rs2_re && (issue_uop_i.rs2.fp || issue_uop_i.rs2.num != 0))
      issue_reads[index_of(issue_uop_i.rs2)] = 1'b1;
    if (issue_uop_i.rs3_re && (issue_uop_i.rs3.fp || issue_uop_i.rs3.num != 0))
      issue_reads[index_of(issue_uop_i.rs3)] = 1'b1;
  end

  assign issue_writes = writes(issue_uop_i.rd_we, issue_uop_i.rd);
  assign issue_new = issue_valid_i && !issue_replay_i;
  assign issue_rd = index_of(issue_uop_i.rd);

  // OPEN MEMORY INSTRUCTIONS
  mem_seq_t mem_count[WARPS];
  logic [MEM_SLOTS-1:0] mem_open[WARPS];
  logic [WARPS-1:0] mem_any;
  logic [WARPS-1:0] replay_any;

  for (genvar l = 0; l < WARPS; l++) begin : g_open
    assign mem_count[l] = mem_issue_q[l] - mem_accept_q[l];
    assign mem_any[l] = mem_count[l] != '0;
    assign replay_any[l] = replay_q[l] != '0;

    always_comb begin
      for (int m = 0; m < MEM_SLOTS; m++) begin
        logic [MEM_SLOT_W-1:0] distance;  // wraps at the number of slots
        distance = MEM_SLOT_W'(m) - mem_slot_of(mem_accept_q[l]);
        mem_open[l][m] = mem_seq_t'(distance) < mem_count[l];
      end
    end
  end

  // RULE VIOLATIONS
  logic   [WARPS-1:0] init_local;
  logic               bad_seq;
  logic               bad_busy;
  logic               bad_collect;
  logic               bad_cap;
  logic               bad_raw;
  logic               bad_waw;
  logic               bad_war;
  logic               bad_mem_hold;
  logic               bad_serial;
  logic               bad_replay;
  logic               bad_replay_order;
  logic               bad_lsu_event;
  logic               bad_retire;
  logic               bad_drop;
  logic               bad_idle;
  logic               bad_init;
  logic               bad_trap;
  logic   [   CU_W:0] sfu_count;
  logic   [   CU_W:0] lsu_count;
  logic   [ REGS-1:0] retire_clear  [WARPS];
  count_t             retire_total  [WARPS];
  count_t             retire_class  [WARPS] [4];

  for (genvar l = 0; l < WARPS; l++) begin : g_init
    assign init_local[l] = init_valid_i && (init_warp_i == global_of(PARTITION, lwarp_id_t'(l)));
  end

  always_comb begin
    sfu_count = '0;
    lsu_count = '0;
    for (int c = 0; c < NUM_CU; c++) begin
      sfu_count = sfu_count + (CU_W + 1)'(cu_busy_q[c] && cu_sfu_q[c]);
      lsu_count = lsu_count + (CU_W + 1)'(cu_busy_q[c] && cu_lsu_q[c]);
    end
  end

  always_comb begin
    bad_busy = issue_valid_i && cu_busy_q[issue_cu_i];
    bad_cap = issue_valid_i &&
        (((issue_uop_i.pipe == PIPE_SFU) && (sfu_count >= (CU_W + 1)'(SFU_CU_CAP))) ||
         ((issue_uop_i.pipe == PIPE_LSU) && (lsu_count >= (CU_W + 1)'(LSU_CU_CAP))));
    bad_collect = 1'b0;
    for (int c = 0; c < NUM_CU; c++) begin
      if (collected_i[c] && !cu_busy_q[c] && !(issue_valid_i && (issue_cu_i == cu_id_t'(c))))
        bad_collect = 1'b1;
    end

    // A replay reads the sources of an instruction whose own destination is pending.
    bad_raw = 1'b0;
    if (issue_valid_i) begin
      for (int r = 0; r < REGS; r++) begin
        if (issue_reads[r] && pending_q[issue_warp_i][r] &&
            !(issue_replay_i && issue_writes && (reg_index_t'(r) == issue_rd)))
          bad_raw = 1'b1;
      end
    end
    bad_waw = issue_new && issue_writes &&
        (pending_q[issue_warp_i][issue_rd] || ($countones(pending_q[issue_warp_i]) >= SB_ENTRIES));

    bad_war = 1'b0;
    if (issue_new && issue_writes) begin
      for (int c = 0; c < NUM_CU; c++) begin
        if (cu_busy_q[c] && (cu_warp_q[c] == issue_warp_i) && cu_reads_q[c][issue_rd])
          bad_war = 1'b1;
      end
      for (int m = 0; m < MEM_SLOTS; m++) begin
        if (mem_open[issue_warp_i][m] && mem_reads_q[issue_warp_i][m][issue_rd]) bad_war = 1'b1;
      end
    end

    bad_mem_hold = 1'b0;
    if (issue_new && (issue_uop_i.pipe == PIPE_LSU)) begin
      if ((mem_count[issue_warp_i] >= mem_seq_t'(MEM_SLOTS)) || replay_any[issue_warp_i])
        bad_mem_hold = 1'b1;
      if ((class_of(issue_uop_i) == RETIRE_ATOMIC) && mem_any[issue_warp_i]) bad_mem_hold = 1'b1;
      if (!issue_uop_i.mem.shared &&
          (issue_uop_i.mem.kind == MEM_LOAD || issue_uop_i.mem.kind == MEM_STORE) &&
          (class_q[issue_warp_i][RETIRE_ATOMIC] != '0))
        bad_mem_hold = 1'b1;
      if ((class_of(
              issue_uop_i
          ) == RETIRE_ATOMIC) && ((class_q[issue_warp_i][RETIRE_LOAD] != '0) ||
                                  (class_q[issue_warp_i][RETIRE_STORE] != '0)))
        bad_mem_hold = 1'b1;
    end

    bad_serial = issue_new &&
        (serial_q[issue_warp_i] || (issue_uop_i.serial && (total_q[issue_warp_i] != '0)));

    // Numbers follow issue order, and a replay is always its warp's oldest instruction.
    bad_seq = issue_new && (issue_uop_i.pipe == PIPE_LSU) &&
        (issue_seq_i != mem_issue_q[issue_warp_i]);

    bad_replay = issue_valid_i && issue_replay_i &&
        (!replay_q[issue_warp_i][mem_slot_of(issue_seq_i)] ||
         (issue_mask_i != replay_mask_q[issue_warp_i][mem_slot_of(issue_seq_i)]));
    bad_replay_order = issue_valid_i && issue_replay_i &&
        (issue_seq_i != mem_accept_q[issue_warp_i]);

    // The accepted instruction is the oldest, and it must be in the LSU, not in the queue.
    bad_lsu_event = (accept_valid_i && (!mem_any[accept_warp_i] ||
                     replay_q[accept_warp_i][mem_slot_of(mem_accept_q[accept_warp_i])])) ||
        (refuse_valid_i && (!mem_open[refuse_warp_i][mem_slot_of(refuse_seq_i)] ||
                            replay_q[refuse_warp_i][mem_slot_of(refuse_seq_i)])) ||
        (refuse_valid_i && (refuse_res_i != WAIT_BEHIND) &&
         (refuse_seq_i != mem_accept_q[refuse_warp_i])) ||
        (accept_valid_i && refuse_valid_i && (accept_warp_i == refuse_warp_i) &&
         (refuse_seq_i == mem_accept_q[refuse_warp_i]));

    // Only an entry in the queue, or the refusal arriving now, can be dropped.
    bad_drop = 1'b0;
    for (int l = 0; l < WARPS; l++) begin
      for (int m = 0; m < MEM_SLOTS; m++) begin
        if (drop_i[l][m] && !replay_q[l][m] &&
            !(refuse_valid_i && (refuse_warp_i == lwarp_id_t'(l)) &&
              (mem_slot_of(refuse_seq_i) == MEM_SLOT_W'(m))))
          bad_drop = 1'b1;
      end
    end

    bad_idle = 1'b0;
    bad_init = 1'b0;
    for (int l = 0; l < WARPS; l++) begin
      if (warp_idle_i[l] && ((total_q[l] != '0) || replay_any[l])) bad_idle = 1'b1;
      if (init_local[l] && ((total_q[l] != '0) || replay_any[l])) bad_init = 1'b1;
    end

    bad_trap = trap_valid_i && (total_q[local_of(trap_warp_i)] != '0);
  end

  // Retirements must each match an in-flight instruction of their warp and class.
  always_comb begin
    bad_retire = 1'b0;
    for (int l = 0; l < WARPS; l++) begin
      retire_clear[l] = '0;
      retire_total[l] = '0;
      for (int c = 0; c < 4; c++) retire_class[l][c] = '0;
      for (int k = 0; k < PORTS; k++) begin
        if (retire_valid_i[k] && (retire_warp_i[k] == lwarp_id_t'(l))) begin
          retire_total[l] = retire_total[l] + 1'b1;
          retire_class[l][retire_rclass_i[k]] = retire_class[l][retire_rclass_i[k]] + 1'b1;
          if (writes(retire_rd_we_i[k], retire_rd_i[k])) begin
            if (!pending_q[l][index_of(
                    retire_rd_i[k]
                )] || retire_clear[l][index_of(
                    retire_rd_i[k]
                )])
              bad_retire = 1'b1;
            retire_clear[l][index_of(retire_rd_i[k])] = 1'b1;
          end
        end
      end
      if (retire_total[l] > total_q[l]) bad_retire = 1'b1;
      for (int c = 0; c < 4; c++) begin
        if (retire_class[l][c] > class_q[l][c]) bad_retire = 1'b1;
      end
    end
  end

  // MODEL UPDATE
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cu_busy_q  <= '0;
      cu_sfu_q   <= '0;
      cu_lsu_q   <= '0;
      serial_q   <= '0;
      for (int l = 0; l < WARPS; l++) begin
        mem_issue_q[l] <= '0;
        mem_accept_q[l] <= '0;
        replay_q[l] <= '0;
        pending_q[l] <= '0;
        total_q[l] <= '0;
        for (int c = 0; c < 4; c++) class_q[l][c] <= '0;
      end
    end else begin
      for (int c = 0; c < NUM_CU; c++) begin
        if (collected_i[c]) cu_busy_q[c] <= 1'b0;
      end
      if (issue_valid_i) begin
        cu_busy_q[issue_cu_i]  <= 1'b1;
        cu_sfu_q[issue_cu_i]   <= (issue_uop_i.pipe == PIPE_SFU);
        cu_lsu_q[issue_cu_i]   <= (issue_uop_i.pipe == PIPE_LSU);
        cu_warp_q[issue_cu_i]  <= issue_warp_i;
        cu_reads_q[issue_cu_i] <= issue_reads;
      end

      for (int l = 0; l < WARPS; l++) begin
        logic   new_here;
        count_t total_next;
        new_here   = issue_new && (issue_warp_i == lwarp_id_t'(l));
        total_next = total_q[l] + count_t'(new_here) - retire_total[l];

        pending_q[l] <= (pending_q[l] & ~retire_clear[l]) |
            ((new_here && issue_writes) ? (REGS'(1) << issue_rd) : '0);
        total_q[l] <= total_next;
        for (int c = 0; c < 4; c++) begin
          class_q[l][c] <= class_q[l][c] - retire_class[l][c] +
              count_t'(new_here && (class_of(issue_uop_i) == retire_class_e'(c)));
        end

        if (new_here && (issue_uop_i.pipe == PIPE_LSU)) begin
          mem_issue_q[l] <= mem_issue_q[l] + 1'b1;
          mem_reads_q[l][mem_slot_of(mem_issue_q[l])] <= issue_reads;
        end
        if (total_next == '0) mem_accept_q[l] <= mem_issue_q[l];
        else if (accept_valid_i && (accept_warp_i == lwarp_id_t'(l)))
          mem_accept_q[l] <= mem_accept_q[l] + 1'b1;

        if (new_here && issue_uop_i.serial) serial_q[l] <= 1'b1;
        else if (total_next == '0) serial_q[l] <= 1'b0;

        begin
          logic [MEM_SLOTS-1:0] entries;
          entries = replay_q[l];
          if (issue_valid_i && issue_replay_i && (issue_warp_i == lwarp_id_t'(l)))
            entries[mem_slot_of(issue_seq_i)] = 1'b0;
          if (refuse_valid_i && (refuse_warp_i == lwarp_id_t'(l))) begin
            entries[mem_slot_of(refuse_seq_i)] = 1'b1;
            replay_mask_q[l][mem_slot_of(refuse_seq_i)] <= refuse_mask_i;
          end
          replay_q[l] <= entries & ~drop_i[l];
        end

        if (init_local[l]) begin
          pending_q[l] <= '0;
          total_q[l] <= '0;
          mem_issue_q[l] <= '0;
          mem_accept_q[l] <= '0;
          replay_q[l] <= '0;
          serial_q[l] <= 1'b0;
          for (int c = 0; c < 4; c++) class_q[l][c] <= '0;
        end
      end
    end
  end

  // REPLAY WAKE-UP
  // Waiters on one resource are woken in refusal order. A woken entry is passed by at most
  // four replays of each warp refused before it, counted from the later of its wake and the
  // latest refusal of its own warp, because any refusal makes a warp the youngest.
  typedef logic [31:0] stamp_t;
  typedef logic [$clog2(PASS_BOUND + 2)-1:0] pass_t;

  stamp_t refusal_count_q;
  stamp_t rwait_stamp_q[WARPS];
  wait_res_e rwait_res_q[WARPS];
  logic [WARPS-1:0] rwait_q;  // resource entry without its wake
  logic [WARPS-1:0] rwoke_q;  // resource entry woken
  logic [MEM_SLOTS-1:0] rbehind_q[WARPS];
  logic [WARPS-1:0] woken_now;
  logic [WARPS-1:0] woken_prev_q;
  logic [WARPS-1:0] refused_prev_q;  // the pick of this cycle's issue used the old order
  pass_t passed_q[WARPS];
  logic [WARPS-1:0] arrive_res;
  logic bad_wake_order;
  logic bad_wake;
  logic replay_passed;

  for (genvar l = 0; l < WARPS; l++) begin : g_rwake
    logic [MEM_SLOT_W-1:0] oldest_slot;

    assign oldest_slot = mem_slot_of(mem_accept_q[l]);
    assign arrive_res[l] = refuse_valid_i && (refuse_warp_i == lwarp_id_t'(l)) &&
        (refuse_res_i != WAIT_BEHIND);
    assign woken_now[l] = replay_q[l][oldest_slot] &&
        (rbehind_q[l][oldest_slot] || rwoke_q[l]) &&
        !(issue_valid_i && issue_replay_i && (issue_warp_i == lwarp_id_t'(l)));
  end

  always_comb begin
    bad_wake_order = 1'b0;
    bad_wake = 1'b0;
    for (int l = 0; l < WARPS; l++) begin
      if (wake_i[l]) begin
        wait_res_e res;
        stamp_t    stamp;
        res   = arrive_res[l] ? refuse_res_i : rwait_res_q[l];
        stamp = arrive_res[l] ? refusal_count_q : rwait_stamp_q[l];
        if (!arrive_res[l] && !rwait_q[l]) bad_wake = 1'b1;
        for (int v = 0; v < WARPS; v++) begin
          if ((v != l) && rwait_q[v] && !wake_i[v] && (rwait_res_q[v] == res) &&
              (rwait_stamp_q[v] < stamp))
            bad_wake_order = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      refusal_count_q <= '0;
      rwait_q <= '0;
      rwoke_q <= '0;
      woken_prev_q <= '0;
      refused_prev_q <= '0;
      for (int l = 0; l < WARPS; l++) begin
        passed_q[l] <= '0;
        rwait_stamp_q[l] <= '0;
        rwait_res_q[l] <= WAIT_MSHR;
        rbehind_q[l] <= '0;
      end
    end else begin
      if (refuse_valid_i) refusal_count_q <= refusal_count_q + 1'b1;
      woken_prev_q <= woken_now;
      for (int l = 0; l < WARPS; l++) begin
        if (arrive_res[l]) begin
          rwait_q[l] <= !wake_i[l];
          rwoke_q[l] <= wake_i[l];
          rwait_stamp_q[l] <= refusal_count_q;
          rwait_res_q[l] <= refuse_res_i;
        end else if (wake_i[l]) begin
          rwait_q[l] <= 1'b0;
          rwoke_q[l] <= 1'b1;
        end
        if ((issue_valid_i && issue_replay_i && (issue_warp_i == lwarp_id_t'(l))) ||
            (drop_i[l] != '0) || init_local[l]) begin
          rwait_q[l] <= 1'b0;
          rwoke_q[l] <= 1'b0;
        end
        if (refuse_valid_i && (refuse_warp_i == lwarp_id_t'(l)))
          rbehind_q[l][mem_slot_of(refuse_seq_i)] <= (refuse_res_i == WAIT_BEHIND);

        refused_prev_q[l] <= refuse_valid_i && (refuse_warp_i == lwarp_id_t'(l));
        if (!woken_prev_q[l] || refused_prev_q[l] ||
            (refuse_valid_i && (refuse_warp_i == lwarp_id_t'(l))))
          passed_q[l] <= '0;
        else if (issue_valid_i && issue_replay_i && (issue_warp_i != lwarp_id_t'(l)) &&
                 (passed_q[l] <= pass_t'(PASS_BOUND)))
          passed_q[l] <= passed_q[l] + 1'b1;
      end
    end
  end

  always_comb begin
    replay_passed = 1'b0;
    for (int l = 0; l < WARPS; l++) begin
      if (passed_q[l] > pass_t'(PASS_BOUND)) replay_passed = 1'b1;
    end
  end

  // DIVIDE CREDITS
  // The model counts divides from the issue register on, one cycle after the decision that
  // the scheduler's own count follows.
  count_t divides_q;
  logic   issue_div;

  assign issue_div = issue_valid_i && (issue_uop_i.pipe == PIPE_ALU) &&
      (issue_uop_i.func inside {6'(ALU_DIV), 6'(ALU_DIVU), 6'(ALU_REM), 6'(ALU_REMU)});

  always_ff @(posedge clk_i) begin
    if (!rst_ni) divides_q <= '0;
    else divides_q <= divides_q + count_t'(issue_div) - count_t'(div_start_i);
  end

  a_div_start_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) div_start_i |-> divides_q != '0)
  else $error("divider start without an issued divide");

  a_div_credits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      divides_q + count_t'(issue_div) <= count_t'(DIV_CREDITS))
  else $error("more than %0d divides between issue and the divider", DIV_CREDITS);

  a_div_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      div_count_i <= DIV_COUNT_W'(DIV_CREDITS) &&
      count_t'(div_count_i) == divides_q + count_t'(issue_div))
  else $error("divide count %0d, issued and not started %0d", div_count_i, divides_q);

  // A warp waiting for a divide credit sees at most one divide of each other warp before its
  // own. The marks of the decision cycle are compared with the issue register a cycle later.
  logic   [WARPS-1:0] div_wait_q;
  count_t             div_ahead_q[WARPS];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      div_wait_q <= '0;
      for (int l = 0; l < WARPS; l++) div_ahead_q[l] <= '0;
    end else begin
      div_wait_q <= div_wait_i;
      for (int l = 0; l < WARPS; l++) begin
        if (!div_wait_q[l]) div_ahead_q[l] <= '0;
        else if (issue_div && (issue_warp_i != lwarp_id_t'(l)))
          div_ahead_q[l] <= div_ahead_q[l] + 1'b1;
      end
    end
  end

  logic div_overtaken;

  always_comb begin
    div_overtaken = 1'b0;
    for (int l = 0; l < WARPS; l++) begin
      if (div_ahead_q[l] > count_t'(WARPS - 1)) div_overtaken = 1'b1;
    end
  end

  a_div_from_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_div && (div_wait_q != '0) |-> div_wait_q[issue_warp_i])
  else $error("warp %0d took a divide credit ahead of a waiting warp", issue_warp_i);

  a_div_turn :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !div_overtaken)
  else $error("a warp waiting for a divide credit was passed by more than %0d divides", WARPS - 1);

  // With every warp idle no divide can be short of its start, so no credit is held back.
  a_div_credit_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &warp_idle_i |-> divides_q == '0)
  else $error("divide credits held with every warp idle");

  // ASSERTIONS
  a_issue_into_free_cu :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !bad_busy)
  else $error("issue into a busy collector unit %0d", issue_cu_i);

  a_collected_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !bad_collect)
  else $error("collected strobe for an idle collector unit");

  a_cu_caps :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !bad_cap)
  else $error("collector unit cap exceeded for pipe %0d", issue_uop_i.pipe);

  a_no_pending_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !bad_raw)
  else $error("warp %0d issued a read of a pending register", issue_warp_i);

  a_scoreboard_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !bad_waw)
  else $error("warp %0d issued a write to a pending register or a full scoreboard", issue_warp_i);

  a_write_after_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !bad_war)
  else $error("warp %0d issued a write over an uncollected source", issue_warp_i);

  a_memory_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !bad_mem_hold)
  else $error("warp %0d issued a memory instruction against its holds", issue_warp_i);

  a_serial :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !bad_serial)
  else $error("warp %0d broke the serial rule", issue_warp_i);

  a_memory_sequence :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !bad_seq)
  else $error("warp %0d issued a memory instruction out of sequence", issue_warp_i);

  a_replay_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !bad_replay_order)
  else
    $error("warp %0d replayed number %0d while %0d is its oldest unaccepted", issue_warp_i,
           issue_seq_i, mem_accept_q[issue_warp_i]);

  a_replay_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !bad_replay)
  else $error("warp %0d replayed without a matching refusal", issue_warp_i);

  a_lsu_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !bad_lsu_event)
  else
    $error(
        "acceptance (warp %0d) or refusal (warp %0d, number %0d) that no open instruction matches",
        accept_warp_i, refuse_warp_i, refuse_seq_i
    );

  a_retire_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !bad_retire)
  else $error("retirement without a matching in-flight instruction");

  a_drop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !bad_drop)
  else $error("replay entry dropped without a memory instruction");

  a_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !bad_idle)
  else $error("warp reported idle with work in flight");

  a_launch_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !bad_init)
  else $error("warp launched while not idle");

  a_trap_precise :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !bad_trap)
  else $error("trap reported with older instructions in flight");

  a_replay_wake_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !bad_wake_order)
  else $error("a waiter was woken ahead of an older waiter on the same resource");

  a_replay_wake_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !bad_wake)
  else $error("wake-up for a warp with no entry waiting on a resource");

  a_replay_passed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !replay_passed)
  else $error("a woken replay entry was passed by more than %0d other replays", PASS_BOUND);

  a_one_issue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(take_new_i && take_replay_i))
  else $error("new issue and replay in one cycle");

  a_pop_is_new :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i == take_new_i)
  else $error("buffer pop without a new issue or trap");

  // Abort in the decision cycle, one cycle before the issue register shows the instruction
  logic [NUM_WARPS-1:0] abort_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) abort_q <= '0;
    else abort_q <= abort_i;
  end

  a_no_issue_after_abort :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_valid_i |-> !abort_q[global_of(
      PARTITION, issue_warp_i
  )])
  else $error("warp %0d issued while aborted", issue_warp_i);

  // Launch in the decision cycle
  logic [WARPS-1:0] init_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) init_q <= '0;
    else init_q <= init_local;
  end

  a_launch_decoded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      init_onehot_i == (init_valid_i ? (NUM_WARPS'(1) << init_warp_i) : '0))
  else $error("decoded launch strobe disagrees with slot %0d", init_warp_i);

  a_no_issue_at_launch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_valid_i |-> !init_q[issue_warp_i])
  else $error("warp %0d issued in its launch cycle", issue_warp_i);

  // COVER POINTS
  c_replay_issued :
  cover property (@(posedge clk_i) disable iff (!rst_ni) issue_valid_i && issue_replay_i);

  c_replay_dropped :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |drop_i);

  c_div_credits_used :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      divides_q + count_t'(issue_div) == count_t'(DIV_CREDITS));

  c_div_turn_waited :
  cover property (@(posedge clk_i) disable iff (!rst_ni) issue_div &&
      ((div_wait_q & ~(WARPS'(1) << issue_warp_i)) != '0));

  c_refusal_with_lanes_left :
  cover property (@(posedge clk_i) disable iff (!rst_ni) refuse_valid_i && ($countones(
      refuse_mask_i
  ) > 1));

endmodule

bind sct_sched sct_sched_chk #(
    .PARTITION  (PARTITION),
    .DIV_COUNT_W(DIV_COUNT_W)
) u_sched_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .init_valid_i   (warp_ctl.init_valid),
    .init_warp_i    (warp_ctl.init_warp),
    .init_onehot_i  (warp_ctl.init_onehot),
    .abort_i        (warp_ctl.abort),
    .issue_valid_i  (issue.valid),
    .issue_cu_i     (issue.cu),
    .issue_warp_i   (issue.warp),
    .issue_uop_i    (issue.uop),
    .issue_mask_i   (issue.mask),
    .issue_replay_i (issue.replay),
    .issue_seq_i    (issue.seq),
    .collected_i    (issue.collected),
    .div_start_i    (issue.div_start),
    .div_count_i    (div_count_q),
    .div_wait_i     (div_wait_q),
    .retire_valid_i (retire.valid),
    .retire_warp_i  (retire.warp),
    .retire_rd_i    (retire.rd),
    .retire_rd_we_i (retire.rd_we),
    .retire_rclass_i(retire.rclass),
    .accept_valid_i (lsu_evt.accept_valid),
    .accept_warp_i  (lsu_evt.accept_warp),
    .refuse_valid_i (lsu_evt.refuse_valid),
    .refuse_warp_i  (lsu_evt.refuse_warp),
    .refuse_mask_i  (lsu_evt.refuse_mask),
    .refuse_res_i   (lsu_evt.refuse_res),
    .refuse_seq_i   (lsu_evt.refuse_seq),
    .trap_valid_i   (trap.valid),
    .trap_warp_i    (trap.warp),
    .pop_i          (ibuf.pop),
    .take_new_i     (take_new),
    .take_replay_i  (take_replay),
    .wake_i         (lsu_evt.wake),
    .drop_i         (rq_drop),
    .warp_idle_i    (warp_idle_o)
);
