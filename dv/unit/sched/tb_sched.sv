// Scheduler testbench: a reference model of the issue rules predicts every issue, trap and pop.
module tb_sched;

  import sct_cfg_pkg::*;
  import sct_pkg::*;

  localparam int unsigned WARPS = WARPS_PER_PARTITION;
  localparam int unsigned PORTS = 5;
  localparam int unsigned REGS = 64;
  localparam int unsigned SOURCES = 3;
  localparam int unsigned STARVE_LIMIT = 32;
  localparam int unsigned SFU_CU_CAP = 2;
  localparam int unsigned LSU_CU_CAP = 3;
  localparam int unsigned DIV_CREDITS = 2;  // divides between issue and the divider start
  localparam int unsigned INFLIGHT_MAX = 127;
  localparam int unsigned PROG_MAX = 512;
  localparam int unsigned RETIRE_SLOTS = 1024;
  localparam int unsigned PHASE_TIMEOUT = 100000;

  localparam int KIND_NONE = 0;
  localparam int KIND_NEW = 1;
  localparam int KIND_REPLAY = 2;
  localparam int KIND_TRAP = 3;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = ~clk;

  // DUT
  sct_warp_ctl_if warp_ctl ();
  sct_ibuf_if ibuf ();
  sct_issue_if issue ();
  sct_retire_if retire ();
  sct_lsu_evt_if lsu_evt ();
  sct_trap_if trap ();
  sct_ctrl_if ctrl ();
  sct_perf_part_if perf ();
  logic [WARPS-1:0] warp_idle;

  sct_sched #(
      .PARTITION(0)
  ) u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .warp_ctl   (warp_ctl),
      .ibuf       (ibuf),
      .issue      (issue),
      .retire     (retire),
      .lsu_evt    (lsu_evt),
      .trap       (trap),
      .ctrl       (ctrl),
      .perf       (perf),
      .warp_idle_o(warp_idle)
  );

  // RANDOM NUMBERS
  logic [31:0] rnd_state;

  function automatic int unsigned rnd(input int unsigned range);
    rnd_state = rnd_state ^ (rnd_state << 13);
    rnd_state = rnd_state ^ (rnd_state >> 17);
    rnd_state = rnd_state ^ (rnd_state << 5);
    return (range == 0) ? 0 : (rnd_state % range);
  endfunction

  function automatic bit chance(input int unsigned percent);
    return rnd(100) < percent;
  endfunction

  // KNOBS
  int unsigned knob_collect_max;
  int unsigned knob_latency_max;
  int unsigned knob_lsu_delay_max;
  int unsigned knob_refuse_pct;
  int unsigned knob_stale_pct;  // a refusal woken in its own cycle
  int unsigned knob_wake_pct;
  int unsigned knob_bubble_pct;
  int unsigned knob_retire_width;
  int unsigned knob_div_cycles_min;  // cycles a divide spends in the divider
  int unsigned knob_div_cycles_max;
  bit knob_auto_wake;
  bit knob_fence_accept;
  int knob_csr_fcsr;  // value a CSR instruction writes, or -1 for random
  bit launched[WARPS];
  bit forced_wake[WARPS];  // wake the warp's waiting refusal as soon as there is one
  int force_refuse[WARPS];  // -1 none, 0 wait for a wake-up, 1 woken with the refusal
  wait_res_e force_res[WARPS];
  bit hold_lsu[WARPS];  // keep the warp's memory instruction in the LSU

  // PROGRAMS
  ibuf_entry_t prog[WARPS][PROG_MAX];
  int prog_len[WARPS];
  int prog_pos[WARPS];

  // FUNCTIONS
  function automatic reg_t r_int(input int n);
    reg_t r;
    r.fp  = 1'b0;
    r.num = 5'(n);
    return r;
  endfunction

  function automatic reg_t r_fp(input int n);
    reg_t r;
    r.fp  = 1'b1;
    r.num = 5'(n);
    return r;
  endfunction

  function automatic logic [5:0] index_of(input reg_t r);
    return {r.fp, r.num};
  endfunction

  function automatic bit is_x0(input reg_t r);
    return !r.fp && (r.num == 0);
  endfunction

  function automatic bit writes(input uop_t u);
    return u.rd_we && !is_x0(u.rd);
  endfunction

  function automatic logic [REGS-1:0] reads(input uop_t u);
    logic [REGS-1:0] m = '0;
    if (u.rs1_re && !is_x0(u.rs1)) m[index_of(u.rs1)] = 1'b1;
    if (u.rs2_re && !is_x0(u.rs2)) m[index_of(u.rs2)] = 1'b1;
    if (u.rs3_re && !is_x0(u.rs3)) m[index_of(u.rs3)] = 1'b1;
    return m;
  endfunction

  function automatic bit is_divide(input uop_t u);
    return (u.pipe == PIPE_ALU) &&
        (u.func inside {6'(ALU_DIV), 6'(ALU_DIVU), 6'(ALU_REM), 6'(ALU_REMU)});
  endfunction

  function automatic retire_class_e class_of(input uop_t u);
    if (u.pipe != PIPE_LSU) return RETIRE_OTHER;
    if (u.mem.kind == MEM_LOAD) return RETIRE_LOAD;
    if (u.mem.kind == MEM_STORE) return RETIRE_STORE;
    if (u.mem.kind == MEM_FENCE) return RETIRE_OTHER;
    return RETIRE_ATOMIC;
  endfunction

  function automatic uop_t base_uop(input pipe_e pipe, input logic [5:0] func);
    uop_t u = '0;
    u.pipe = pipe;
    u.func = 6'(func);
    u.trap = CAUSE_NONE;
    return u;
  endfunction

  function automatic uop_t with_regs(input uop_t u_in, input reg_t rd, input bit rd_we,
                                     input reg_t rs1, input bit rs1_re, input reg_t rs2,
                                     input bit rs2_re);
    uop_t u = u_in;
    u.rd = rd;
    u.rd_we = rd_we;
    u.rs1 = rs1;
    u.rs1_re = rs1_re;
    u.rs2 = rs2;
    u.rs2_re = rs2_re;
    return u;
  endfunction

  function automatic uop_t mem_uop(input mem_kind_e kind, input bit shared, input reg_t rd,
                                   input reg_t addr, input reg_t data);
    uop_t u = base_uop(PIPE_LSU, 0);
    u.mem.kind = kind;
    u.mem.shared = shared;
    u.mem.size = SIZE_WORD;
    u.rs1 = addr;
    u.rs1_re = 1'b1;
    if (kind == MEM_STORE || kind == MEM_AMO || kind == MEM_SC) begin
      u.rs2 = data;
      u.rs2_re = 1'b1;
    end
    if (kind != MEM_STORE) begin
      u.rd = rd;
      u.rd_we = 1'b1;
    end
    if (kind == MEM_FENCE) begin
      u = base_uop(PIPE_LSU, 0);
      u.mem.kind = MEM_FENCE;
      u.serial = 1'b1;
    end
    return u;
  endfunction

  task automatic append(input int w, input uop_t u, input lane_mask_t mask);
    prog[w][prog_len[w]].uop  = u;
    prog[w][prog_len[w]].pc   = 32'h1000 + 32'(prog_len[w] * 4) + 32'(w << 16);
    prog[w][prog_len[w]].mask = mask;
    prog_len[w]++;
  endtask

  function automatic reg_t rand_reg();
    if (chance(70)) return r_int(1 + rnd(6));
    return r_fp(rnd(4));
  endfunction

  function automatic uop_t random_uop();
    int unsigned pick = rnd(100);
    uop_t u;
    if (pick < 18) begin
      u = with_regs(base_uop(PIPE_ALU, ALU_ADD), r_int(rnd(7)), 1'b1, rand_reg(), 1'b1, rand_reg(),
                    chance(60));
    end else if (pick < 24) begin
      u = with_regs(base_uop(PIPE_MMA, 0), r_fp(rnd(4)), 1'b1, r_fp(rnd(4)), 1'b1, r_fp(rnd(4)),
                    1'b1);
      u.rs3 = u.rd;
      u.rs3_re = 1'b1;
      u.rm = chance(20) ? 3'b111 : 3'(rnd(5));
    end else if (pick < 30) begin
      logic [5:0] func = 6'(ALU_DIV + rnd(4));
      u = with_regs(base_uop(PIPE_ALU, func), r_int(rnd(7)), 1'b1, rand_reg(), 1'b1, rand_reg(),
                    1'b1);
    end else if (pick < 50) begin
      u = with_regs(base_uop(PIPE_FMA, FMA_FMADD), r_fp(rnd(4)), 1'b1, rand_reg(), 1'b1, rand_reg(),
                    1'b1);
      u.rs3 = rand_reg();
      u.rs3_re = chance(50);
      u.rm = chance(20) ? 3'b111 : 3'(rnd(5));
    end else if (pick < 60) begin
      u = with_regs(
          base_uop(
              PIPE_SFU, chance(50) ? SFU_FDIV : SFU_RCP
          ),
          r_fp(
              rnd(4)
          ),
          1'b1,
          rand_reg(),
          1'b1,
          rand_reg(),
          chance(
              50)
      );
      u.rm = 3'b111;
    end else if (pick < 74) begin
      u = mem_uop(MEM_LOAD, chance(30), rand_reg(), rand_reg(), rand_reg());
    end else if (pick < 86) begin
      u = mem_uop(MEM_STORE, chance(30), rand_reg(), rand_reg(), rand_reg());
    end else if (pick < 92) begin
      u = mem_uop(
          chance(
              70
          ) ? MEM_AMO : (chance(
              50
          ) ? MEM_LR : MEM_SC),
          chance(
              30
          ),
          rand_reg(),
          rand_reg(),
          rand_reg()
      );
    end else if (pick < 94) begin
      u = mem_uop(MEM_FENCE, 1'b0, rand_reg(), rand_reg(), rand_reg());
    end else if (pick < 96) begin
      u = with_regs(base_uop(PIPE_ALU, ALU_CSRRW), r_int(rnd(7)), 1'b1, rand_reg(), 1'b1, r_int(0),
                    1'b0);
      u.serial = 1'b1;
      u.imm = 32'(CSR_FCSR);
    end else if (pick < 97) begin
      u = base_uop(PIPE_ALU, ALU_BAR_SYNC);
      u.ctrl = 1'b1;
    end else begin
      u = with_regs(base_uop(PIPE_ALU, ALU_ADD), r_int(0), 1'b1, rand_reg(), 1'b1, r_int(0), 1'b0);
    end
    return u;
  endfunction

  function automatic lane_mask_t rand_mask();
    lane_mask_t m;
    m = {16'(rnd(32'h1_0000)), 16'(rnd(32'h1_0000))} | 32'h1;
    return chance(50) ? '1 : m;
  endfunction

  // REFERENCE MODEL STATE
  logic       [REGS-1:0] m_pending         [       WARPS];
  int                    m_inflight        [       WARPS];
  int                    m_loads           [       WARPS];
  int                    m_stores          [       WARPS];
  int                    m_atomics         [       WARPS];
  int                    m_issue_seq       [       WARPS];  // next number, modulo 8
  int                    m_accept_seq      [       WARPS];  // oldest unaccepted number
  uop_t                  m_mem_uop         [       WARPS] [MEM_SLOTS];
  word_t                 m_mem_pc          [       WARPS] [MEM_SLOTS];
  bit                    m_serial          [       WARPS];
  bit                    m_trapped         [       WARPS];
  logic       [     7:0] m_fcsr            [       WARPS];
  int                    m_starve          [       WARPS];
  longint                m_launch_stamp    [       WARPS];
  bit                    m_cu_busy         [      NUM_CU];
  pipe_e                 m_cu_pipe         [      NUM_CU];
  int                    m_cu_warp         [      NUM_CU];
  logic       [REGS-1:0] m_cu_reads        [      NUM_CU];
  int                    m_last_warp;
  int                    m_div_count;
  bit                    m_div_wait        [       WARPS];
  int                    m_div_last;
  bit                    m_rq_valid        [       WARPS] [MEM_SLOTS];
  bit                    m_rq_woken        [       WARPS] [MEM_SLOTS];
  bit                    m_rq_behind       [       WARPS] [MEM_SLOTS];
  lane_mask_t            m_rq_mask         [       WARPS] [MEM_SLOTS];
  int                    m_rq_seq          [       WARPS] [MEM_SLOTS];
  wait_res_e             m_rq_res          [       WARPS];
  longint                m_rq_stamp        [       WARPS];
  longint                stamp;

  // Expected decision of the previous cycle
  int                    exp_kind;
  int                    exp_warp;
  int                    exp_cu;
  uop_t                  exp_uop;
  word_t                 exp_pc;
  lane_mask_t            exp_mask;
  int                    exp_seq;
  logic       [     7:0] exp_fcsr;
  cause_e                exp_cause;

  // Statistics
  int                    stat_issue;
  int                    stat_replay;
  int                    stat_trap;
  int                    stat_block_raw;
  int                    stat_block_war;
  int                    stat_block_mem;
  int                    stat_block_cap;
  int                    stat_block_serial;
  int                    stat_block_full;
  int                    stat_block_div;
  int                    stat_div_start;
  int                    stat_wake_at_once;
  int                    stat_starve_pick;
  int                    stat_drop;
  int                    errors;
  int                    issue_log_warp    [           $];
  int                    issue_log_cycle   [           $];
  int                    trap_log_warp     [           $];
  int                    replay_count      [       WARPS];
  int                    drop_count        [       WARPS];
  longint                cycle;

  // ENVIRONMENT STATE
  bit                    e_cu_valid        [      NUM_CU];
  int                    e_cu_timer        [      NUM_CU];
  int                    e_cu_warp         [      NUM_CU];
  uop_t                  e_cu_uop          [      NUM_CU];
  lane_mask_t            e_cu_mask         [      NUM_CU];
  int                    e_cu_seq          [      NUM_CU];
  // Memory instructions in the LSU, oldest first per warp
  int                    e_lsu_timer       [       WARPS] [$];
  uop_t                  e_lsu_uop         [       WARPS] [$];
  lane_mask_t            e_lsu_mask        [       WARPS] [$];
  int                    e_lsu_seq         [       WARPS] [$];
  int                    e_lsu_next        [       WARPS];  // oldest unaccepted number
  bit                    e_ref_valid       [       WARPS] [MEM_SLOTS];
  uop_t                  e_ref_uop         [       WARPS] [MEM_SLOTS];
  bit                    e_ret_valid       [RETIRE_SLOTS];
  longint                e_ret_time        [RETIRE_SLOTS];
  int                    e_ret_warp        [RETIRE_SLOTS];
  uop_t                  e_ret_uop         [RETIRE_SLOTS];
  logic       [     7:0] e_ret_fcsr        [RETIRE_SLOTS];
  logic       [     4:0] e_ret_flags       [RETIRE_SLOTS];
  bit                    e_wait            [       WARPS];  // refused on a resource, not woken
  wait_res_e             e_wait_res        [       WARPS];
  int                    e_wait_stamp      [       WARPS];  // order of the resource refusals
  int                    e_stamp_count;

  // Divide queue and divider of the ALU
  int                    e_div_warp        [           $];
  uop_t                  e_div_uop         [           $];
  bit                    e_div_busy;
  int                    e_div_timer;
  int                    e_div_run_warp;
  uop_t                  e_div_run_uop;

  // MODEL: DECISION
  function automatic bit head_traps(input int w, input uop_t u);
    bit frm_bad = (m_fcsr[w][7:5] > 3'd4) && (u.rm == 3'b111) &&
        ((u.pipe == PIPE_FMA) || (u.pipe == PIPE_MMA) || ((u.pipe == PIPE_SFU) &&
                                  ((u.func == 6'(SFU_FDIV)) || (u.func == 6'(SFU_FSQRT)))));
    return (u.trap != CAUSE_NONE) || frm_bad || (u.pipe > PIPE_MMA);
  endfunction

  function automatic int cus_of(input pipe_e pipe);
    int n = 0;
    for (int c = 0; c < NUM_CU; c++) if (m_cu_busy[c] && (m_cu_pipe[c] == pipe)) n++;
    return n;
  endfunction

  function automatic int free_cu();
    for (int c = 0; c < NUM_CU; c++) if (!m_cu_busy[c]) return c;
    return -1;
  endfunction

  function automatic bit cu_allows(input pipe_e pipe);
    if (free_cu() < 0) return 0;
    if (pipe == PIPE_SFU && cus_of(PIPE_SFU) >= SFU_CU_CAP) return 0;
    if (pipe == PIPE_LSU && cus_of(PIPE_LSU) >= LSU_CU_CAP) return 0;
    return 1;
  endfunction

  function automatic int mem_count(input int w);
    return (m_issue_seq[w] - m_accept_seq[w]) & 7;
  endfunction

  function automatic bit mem_open(input int w, input int m);
    return ((m - m_accept_seq[w]) & (MEM_SLOTS - 1)) < mem_count(w);
  endfunction

  function automatic bit rq_any(input int w);
    for (int m = 0; m < MEM_SLOTS; m++) if (m_rq_valid[w][m]) return 1;
    return 0;
  endfunction

  function automatic int rq_woken_slot(input int w);
    for (int m = 0; m < MEM_SLOTS; m++) if (m_rq_valid[w][m] && m_rq_woken[w][m]) return m;
    return -1;
  endfunction

  // Hazard rules of one head, ignoring collector units. Counts the first rule that blocks.
  function automatic bit ready_ignoring_cu(input int w, input bit count);
    uop_t u = ibuf.head[w].uop;
    logic [REGS-1:0] war_sources = '0;
    bit wait_empty;
    if (!ibuf.head_valid[w] || warp_ctl.abort[w] || m_trapped[w]) return 0;
    if (warp_ctl.init_valid && (int'(warp_ctl.init_warp) == w)) return 0;
    if (head_traps(w, u)) return m_inflight[w] == 0;
    if ((reads(u) & m_pending[w]) != '0 || (writes(u) && m_pending[w][index_of(u.rd)])) begin
      if (count) stat_block_raw++;
      return 0;
    end
    if (writes(u) && $countones(m_pending[w]) >= SB_ENTRIES) begin
      if (count) stat_block_full++;
      return 0;
    end
    for (int c = 0; c < NUM_CU; c++) begin
      if (m_cu_busy[c] && m_cu_warp[c] == w) war_sources |= m_cu_reads[c];
    end
    for (int m = 0; m < MEM_SLOTS; m++) if (mem_open(w, m)) war_sources |= reads(m_mem_uop[w][m]);
    if (writes(u) && war_sources[index_of(u.rd)]) begin
      if (count) stat_block_war++;
      return 0;
    end
    if (u.pipe == PIPE_LSU) begin
      if (mem_count(w) >= MEM_SLOTS || rq_any(w) ||
          (lsu_evt.refuse_valid && int'(lsu_evt.refuse_warp) == w) ||
          ((class_of(u) == RETIRE_ATOMIC) && mem_count(w) != 0) ||
          (!u.mem.shared && (u.mem.kind inside {MEM_LOAD, MEM_STORE}) && m_atomics[w] != 0) ||
          ((class_of(
              u
          ) == RETIRE_ATOMIC) && (m_loads[w] != 0 || m_stores[w] != 0))) begin
        if (count) stat_block_mem++;
        return 0;
      end
    end
    wait_empty = u.serial || (u.pipe == PIPE_ALU && u.func == 6'(ALU_BAR_SYNC));
    if (m_serial[w] || (wait_empty && m_inflight[w] != 0)) begin
      if (count) stat_block_serial++;
      return 0;
    end
    if (m_inflight[w] >= INFLIGHT_MAX) return 0;
    return 1;
  endfunction

  function automatic int oldest_of(input bit set[WARPS]);
    int best = -1;
    for (int w = 0; w < WARPS; w++) begin
      if (set[w] && (best < 0 || m_launch_stamp[w] < m_launch_stamp[best])) best = w;
    end
    return best;
  endfunction

  // A divide needs a credit and, while any warp waits for one, its turn.
  function automatic bit divide_allowed(input int w);
    int turn = -1;
    for (int i = 1; i <= WARPS; i++) begin
      int v = (m_div_last + i) % WARPS;
      if (turn < 0 && m_div_wait[v]) turn = v;
    end
    return (m_div_count < DIV_CREDITS) && (turn < 0 || turn == w);
  endfunction

  bit d_eligible [WARPS];
  bit d_div_held [WARPS];
  bit d_candidate[WARPS];
  int d_kind;
  int d_warp;

  task automatic model_decide();
    bit starving[WARPS];
    bit any_starving = 0;
    bit any_candidate = 0;
    int replay_warp = -1;
    for (int w = 0; w < WARPS; w++) begin
      d_eligible[w] = ready_ignoring_cu(w, 1'b1);
      d_div_held[w] = d_eligible[w] && !head_traps(w, ibuf.head[w].uop) &&
          is_divide(ibuf.head[w].uop) && !divide_allowed(w);
      d_candidate[w] = d_eligible[w] &&
          (head_traps(w, ibuf.head[w].uop) || (cu_allows(ibuf.head[w].uop.pipe) && !d_div_held[w]));
      if (d_eligible[w] && !d_candidate[w]) begin
        if (cu_allows(ibuf.head[w].uop.pipe)) stat_block_div++;
        else stat_block_cap++;
      end
      starving[w] = d_candidate[w] && (m_starve[w] >= STARVE_LIMIT);
      any_starving |= starving[w];
      any_candidate |= d_candidate[w];
    end
    if (cu_allows(PIPE_LSU)) begin
      for (int w = 0; w < WARPS; w++) begin
        if (rq_woken_slot(w) >= 0 && !warp_ctl.abort[w] &&
            !(warp_ctl.init_valid && int'(warp_ctl.init_warp) == w) &&
            (replay_warp < 0 || m_rq_stamp[w] < m_rq_stamp[replay_warp]))
          replay_warp = w;
      end
    end
    d_kind = KIND_NONE;
    d_warp = 0;
    if (any_starving) begin
      d_kind = KIND_NEW;
      d_warp = oldest_of(starving);
      stat_starve_pick++;
    end else if (replay_warp >= 0) begin
      d_kind = KIND_REPLAY;
      d_warp = replay_warp;
    end else if (any_candidate) begin
      d_kind = KIND_NEW;
      if (ctrl.sched_mode) begin
        d_warp = -1;
        for (int i = 1; i <= WARPS; i++) begin
          int w = (m_last_warp + i) % WARPS;
          if (d_warp < 0 && d_candidate[w]) d_warp = w;
        end
      end else if (d_candidate[m_last_warp]) begin
        d_warp = m_last_warp;
      end else begin
        d_warp = oldest_of(d_candidate);
      end
    end
    if (d_kind == KIND_NEW && head_traps(d_warp, ibuf.head[d_warp].uop)) d_kind = KIND_TRAP;
  endtask

  // MODEL: STATE UPDATE
  task automatic retire_into_model(input int w, input retire_class_e rclass, input bit wr,
                                   input reg_t rd);
    if (m_inflight[w] <= 0) begin
      $error("model: retirement for warp %0d with nothing in flight", w);
      errors++;
    end
    m_inflight[w]--;
    if (rclass == RETIRE_LOAD) m_loads[w]--;
    if (rclass == RETIRE_STORE) m_stores[w]--;
    if (rclass == RETIRE_ATOMIC) m_atomics[w]--;
    if (wr) m_pending[w][index_of(rd)] = 1'b0;
  endtask

  task automatic reset_warp_model(input int w);
    m_pending[w] = '0;
    m_inflight[w] = 0;
    m_loads[w] = 0;
    m_stores[w] = 0;
    m_atomics[w] = 0;
    m_issue_seq[w] = 0;
    m_accept_seq[w] = 0;
    m_serial[w] = 0;
    m_trapped[w] = 0;
    m_fcsr[w] = '0;
    m_starve[w] = 0;
    for (int m = 0; m < MEM_SLOTS; m++) begin
      m_rq_valid[w][m] = 0;
      m_rq_woken[w][m] = 0;
    end
    m_div_wait[w] = 0;
  endtask

  task automatic model_update();
    bit dropped[WARPS];
    int cu;

    // Decision effects
    if (d_kind == KIND_NEW) begin
      uop_t u = ibuf.head[d_warp].uop;
      cu = free_cu();
      m_cu_busy[cu] = 1;
      m_cu_pipe[cu] = u.pipe;
      m_cu_warp[cu] = d_warp;
      m_cu_reads[cu] = reads(u);
      if (writes(u)) m_pending[d_warp][index_of(u.rd)] = 1'b1;
      m_inflight[d_warp]++;
      if (class_of(u) == RETIRE_LOAD) m_loads[d_warp]++;
      if (class_of(u) == RETIRE_STORE) m_stores[d_warp]++;
      if (class_of(u) == RETIRE_ATOMIC) m_atomics[d_warp]++;
      if (u.pipe == PIPE_LSU) begin
        m_mem_uop[d_warp][m_issue_seq[d_warp]%MEM_SLOTS] = u;
        m_mem_pc[d_warp][m_issue_seq[d_warp]%MEM_SLOTS] = ibuf.head[d_warp].pc;
        m_issue_seq[d_warp] = (m_issue_seq[d_warp] + 1) & 7;
      end
      if (u.serial) m_serial[d_warp] = 1;
      if (is_divide(u)) begin
        m_div_count++;
        m_div_last = d_warp;
      end
      m_last_warp = d_warp;
    end else if (d_kind == KIND_REPLAY) begin
      int m = rq_woken_slot(d_warp);
      cu = free_cu();
      m_cu_busy[cu] = 1;
      m_cu_pipe[cu] = PIPE_LSU;
      m_cu_warp[cu] = d_warp;
      m_cu_reads[cu] = reads(m_mem_uop[d_warp][m]);
      m_rq_valid[d_warp][m] = 0;
      m_rq_woken[d_warp][m] = 0;
    end else if (d_kind == KIND_TRAP) begin
      m_trapped[d_warp] = 1;
    end

    // Divide turn marks
    for (int w = 0; w < WARPS; w++) begin
      if (warp_ctl.abort[w] || (d_kind == KIND_NEW && d_warp == w && is_divide(ibuf.head[w].uop)))
        m_div_wait[w] = 0;
      else if (d_div_held[w]) m_div_wait[w] = 1;
    end

    // Starvation counts
    for (int w = 0; w < WARPS; w++) begin
      if ((d_kind == KIND_NEW || d_kind == KIND_TRAP) && d_warp == w) m_starve[w] = 0;
      else if (d_eligible[w] && d_kind != KIND_NONE && m_starve[w] < STARVE_LIMIT) m_starve[w]++;
    end

    // Retirements and fcsr
    for (int k = 0; k < PORTS; k++) begin
      if (retire.valid[k]) begin
        int w = int'(retire.warp[k]);
        retire_into_model(w, retire.rclass[k], retire.rd_we[k] && !is_x0(retire.rd[k]),
                          retire.rd[k]);
        if (retire.fcsr_we[k]) m_fcsr[w] = retire.fcsr[k];
      end
    end
    for (int k = 0; k < PORTS; k++) begin
      if (retire.valid[k]) m_fcsr[int'(retire.warp[k])][4:0] |= retire.fflags[k];
    end

    for (int c = 0; c < NUM_CU; c++) begin
      if (issue.collected[c]) m_cu_busy[c] = 0;
    end

    // A credit comes back with each divider start and is used from the next decision on.
    if (issue.div_start) begin
      if (m_div_count <= 0) begin
        $error("model: divider start with no divide counted");
        errors++;
      end
      m_div_count--;
      stat_div_start++;
    end

    // Acceptance, refusal, abort drops and wake-up
    if (lsu_evt.accept_valid) begin
      int w = int'(lsu_evt.accept_warp);
      m_accept_seq[w] = (m_accept_seq[w] + 1) & 7;
    end
    for (int w = 0; w < WARPS; w++) begin
      dropped[w] = warp_ctl.abort[w] &&
          (rq_any(w) || (lsu_evt.refuse_valid && int'(lsu_evt.refuse_warp) == w));
    end
    // Entries behind an older instruction wake once it is accepted.
    for (int w = 0; w < WARPS; w++) begin
      for (int m = 0; m < MEM_SLOTS; m++) begin
        if (m_rq_valid[w][m] && !m_rq_woken[w][m] && m_rq_behind[w][m] &&
            m_rq_seq[w][m] == m_accept_seq[w])
          m_rq_woken[w][m] = 1;
      end
    end
    // The LSU wakes the one entry of a warp that waits on a resource.
    for (int w = 0; w < WARPS; w++) begin
      for (int m = 0; m < MEM_SLOTS; m++) begin
        if (lsu_evt.wake[w] && m_rq_valid[w][m] && !m_rq_woken[w][m] && !m_rq_behind[w][m])
          m_rq_woken[w][m] = 1;
      end
    end
    if (lsu_evt.refuse_valid) begin
      int w = int'(lsu_evt.refuse_warp);
      int m = int'(lsu_evt.refuse_seq) % MEM_SLOTS;
      wait_res_e r = lsu_evt.refuse_res;
      m_rq_valid[w][m]  = 1;
      m_rq_mask[w][m]   = lsu_evt.refuse_mask;
      m_rq_seq[w][m]    = int'(lsu_evt.refuse_seq);
      m_rq_behind[w][m] = (r == WAIT_BEHIND);
      m_rq_stamp[w]     = stamp++;
      m_rq_woken[w][m]  = 0;
      if (r == WAIT_BEHIND) begin
        if (int'(lsu_evt.refuse_seq) == m_accept_seq[w]) m_rq_woken[w][m] = 1;
      end else begin
        m_rq_res[w] = r;
        if (lsu_evt.wake[w]) begin
          m_rq_woken[w][m] = 1;
          stat_wake_at_once++;
        end
      end
    end
    for (int w = 0; w < WARPS; w++) begin
      if (dropped[w]) begin
        for (int m = 0; m < MEM_SLOTS; m++) begin
          m_rq_valid[w][m] = 0;
          m_rq_woken[w][m] = 0;
        end
        stat_drop++;
        drop_count[w]++;
      end
      if (m_inflight[w] == 0) begin
        m_accept_seq[w] = m_issue_seq[w];
        m_serial[w] = 0;
      end
    end

    // Launch
    if (warp_ctl.init_valid) begin
      int w = int'(warp_ctl.init_warp);
      reset_warp_model(w);
      m_launch_stamp[w] = stamp++;
    end
  endtask

  // CHECK OF THE PREVIOUS DECISION
  task automatic check_outputs();
    bit want_issue = (exp_kind == KIND_NEW || exp_kind == KIND_REPLAY);
    if (issue.valid !== want_issue) begin
      $error("cycle %0d: issue.valid %0b, model expects %0b (kind %0d warp %0d)", cycle,
             issue.valid, want_issue, exp_kind, exp_warp);
      errors++;
    end else if (want_issue) begin
      if (int'(issue.warp) != exp_warp || int'(issue.cu) != exp_cu ||
          issue.uop !== exp_uop || issue.pc !== exp_pc || issue.mask !== exp_mask ||
          issue.replay !== (exp_kind == KIND_REPLAY) || issue.fcsr !== exp_fcsr ||
          (exp_uop.pipe == PIPE_LSU && int'(issue.seq) != exp_seq)) begin
        $error(
            "cycle %0d: issue warp %0d cu %0d pc %h replay %0b, model expects warp %0d cu %0d pc %h replay %0b",
            cycle, issue.warp, issue.cu, issue.pc, issue.replay, exp_warp, exp_cu, exp_pc,
            exp_kind == KIND_REPLAY);
        errors++;
      end
    end
    if (trap.valid !== (exp_kind == KIND_TRAP)) begin
      $error("cycle %0d: trap.valid %0b, model expects %0b", cycle, trap.valid,
             exp_kind == KIND_TRAP);
      errors++;
    end else if (exp_kind == KIND_TRAP) begin
      if (int'(trap.warp) != exp_warp || trap.pc !== exp_pc || trap.mask !== exp_mask ||
          trap.cause !== exp_cause) begin
        $error("cycle %0d: trap warp %0d pc %h cause %0d, model expects warp %0d pc %h cause %0d",
               cycle, trap.warp, trap.pc, trap.cause, exp_warp, exp_pc, exp_cause);
        errors++;
      end
    end
    if (perf.issued !== issue.valid) begin
      $error("cycle %0d: issued strobe differs from issue.valid", cycle);
      errors++;
    end
  endtask

  task automatic record_expectation();
    exp_kind = d_kind;
    exp_warp = d_warp;
    exp_cu   = free_cu();
    if (d_kind == KIND_REPLAY) begin
      int m = rq_woken_slot(d_warp);
      exp_uop  = m_mem_uop[d_warp][m];
      exp_pc   = m_mem_pc[d_warp][m];
      exp_mask = m_rq_mask[d_warp][m];
      exp_seq  = m_rq_seq[d_warp][m];
    end else if (d_kind == KIND_NEW && ibuf.head[d_warp].uop.pipe == PIPE_LSU) begin
      exp_uop  = ibuf.head[d_warp].uop;
      exp_pc   = ibuf.head[d_warp].pc;
      exp_mask = ibuf.head[d_warp].mask;
      exp_seq  = m_issue_seq[d_warp];
    end else begin
      exp_uop  = ibuf.head[d_warp].uop;
      exp_pc   = ibuf.head[d_warp].pc;
      exp_mask = ibuf.head[d_warp].mask;
    end
    exp_fcsr  = m_fcsr[d_warp];
    exp_cause = (exp_uop.trap != CAUSE_NONE) ? exp_uop.trap : CAUSE_ILLEGAL_INSN;
  endtask

  // ENVIRONMENT
  task automatic add_retire(input int w, input uop_t u, input int latency);
    for (int i = 0; i < RETIRE_SLOTS; i++) begin
      if (!e_ret_valid[i]) begin
        e_ret_valid[i] = 1;
        e_ret_time[i]  = cycle + longint'(latency);
        e_ret_warp[i]  = w;
        e_ret_uop[i]   = u;
        e_ret_flags[i] = (u.pipe inside {PIPE_FMA, PIPE_SFU, PIPE_MMA}) ? 5'(rnd(32)) : 5'd0;
        e_ret_fcsr[i]  = (knob_csr_fcsr >= 0) ? 8'(knob_csr_fcsr) : {3'(rnd(5)), 5'(rnd(32))};
        return;
      end
    end
    $fatal(1, "testbench retire table full");
  endtask

  task automatic env_reset();
    for (int c = 0; c < NUM_CU; c++) e_cu_valid[c] = 0;
    for (int w = 0; w < WARPS; w++) begin
      e_lsu_timer[w].delete();
      e_lsu_uop[w].delete();
      e_lsu_mask[w].delete();
      e_lsu_seq[w].delete();
      e_lsu_next[w] = 0;
      for (int m = 0; m < MEM_SLOTS; m++) e_ref_valid[w][m] = 0;
    end
    for (int i = 0; i < RETIRE_SLOTS; i++) e_ret_valid[i] = 0;
    for (int w = 0; w < WARPS; w++) e_wait[w] = 0;
    e_div_warp.delete();
    e_div_uop.delete();
    e_div_busy = 0;
  endtask

  task automatic env_step();
    logic [NUM_CU-1:0] collected = '0;
    int used = 0;
    int width;
    logic [WARPS-1:0] wake = '0;
    bit accept_valid = 0;
    int accept_warp = 0;
    bit refuse_valid = 0;
    int refuse_warp = 0;
    lane_mask_t refuse_mask = '0;
    wait_res_e refuse_res = WAIT_MSHR;
    int refuse_seq = 0;

    // Fetch: pops take effect now, the next head shows next cycle.
    if (ibuf.pop) prog_pos[int'(ibuf.pop_warp)]++;
    if (warp_ctl.init_valid) begin
      launched[int'(warp_ctl.init_warp)] = 1;
      e_lsu_next[int'(warp_ctl.init_warp)] = 0;
    end
    for (int w = 0; w < WARPS; w++) begin
      bit show = launched[w] && (prog_pos[w] < prog_len[w]) && !chance(knob_bubble_pct);
      ibuf.head_valid[w] <= show;
      ibuf.head[w] <= show ? prog[w][prog_pos[w]] : 'x;
    end

    // Collector units. A memory instruction waits while a unit holds an older one of its warp.
    for (int c = 0; c < NUM_CU; c++) begin
      if (e_cu_valid[c]) begin
        bit behind = 0;
        if (e_cu_uop[c].pipe == PIPE_LSU) begin
          for (int d = 0; d < NUM_CU; d++) begin
            if (d != c && e_cu_valid[d] && e_cu_uop[d].pipe == PIPE_LSU &&
                e_cu_warp[d] == e_cu_warp[c] && seq_older(mem_seq_t'(e_cu_seq[d]),
                                                            mem_seq_t'(e_cu_seq[c])))
              behind = 1;
          end
        end
        if (e_cu_timer[c] > 0) e_cu_timer[c]--;
        else if (!behind) begin
          int w = e_cu_warp[c];
          collected[c]  = 1'b1;
          e_cu_valid[c] = 0;
          if (is_divide(e_cu_uop[c])) begin
            if (e_div_warp.size() >= DIV_CREDITS) begin
              $error("cycle %0d: divide of warp %0d found the divide queue full", cycle, w);
              errors++;
            end
            e_div_warp.push_back(w);
            e_div_uop.push_back(e_cu_uop[c]);
          end else if (e_cu_uop[c].pipe == PIPE_LSU) begin
            e_lsu_timer[w].push_back(rnd(knob_lsu_delay_max + 1));
            e_lsu_uop[w].push_back(e_cu_uop[c]);
            e_lsu_mask[w].push_back(e_cu_mask[c]);
            e_lsu_seq[w].push_back(e_cu_seq[c]);
            e_ref_valid[w][e_cu_seq[c]%MEM_SLOTS] = 0;
          end else begin
            add_retire(w, e_cu_uop[c], 1 + rnd(knob_latency_max));
          end
        end
      end
    end
    if (issue.valid) begin
      int c = int'(issue.cu);
      e_cu_valid[c] = 1;
      e_cu_timer[c] = rnd(knob_collect_max);
      e_cu_warp[c]  = int'(issue.warp);
      e_cu_uop[c]   = issue.uop;
      e_cu_mask[c]  = issue.mask;
      e_cu_seq[c]   = int'(issue.seq);
    end
    issue.collected <= collected;

    // Divider: starts the oldest queued divide when free
    if (e_div_busy) begin
      if (e_div_timer > 0) e_div_timer--;
      else begin
        add_retire(e_div_run_warp, e_div_run_uop, 1 + rnd(3));
        e_div_busy = 0;
      end
    end
    if (!e_div_busy && e_div_warp.size() > 0) begin
      e_div_busy = 1;
      e_div_timer = knob_div_cycles_min + rnd(knob_div_cycles_max - knob_div_cycles_min + 1);
      e_div_run_warp = e_div_warp.pop_front();
      e_div_run_uop = e_div_uop.pop_front();
      issue.div_start <= 1'b1;
    end else begin
      issue.div_start <= 1'b0;
    end

    // LSU: one acceptance or refusal a cycle, the oldest instruction of a warp first. An
    // instruction behind an unaccepted older one is refused for that.
    for (int w = 0; w < WARPS; w++) begin
      if (e_lsu_uop[w].size() > 0 && e_lsu_timer[w][0] > 0) e_lsu_timer[w][0]--;
    end
    for (int w = 0; w < WARPS; w++) begin
      if (e_lsu_uop[w].size() > 0 && e_lsu_timer[w][0] == 0 && !hold_lsu[w] && !accept_valid &&
          !refuse_valid) begin
        bit fence = (e_lsu_uop[w][0].mem.kind == MEM_FENCE);
        bit behind = (e_lsu_seq[w][0] != e_lsu_next[w]);
        bit refuse = behind || (force_refuse[w] >= 0) || (!fence && chance(knob_refuse_pct));
        if (refuse) begin
          int at_once = (force_refuse[w] >= 0) ? force_refuse[w] : int'(chance(knob_stale_pct));
          refuse_valid = 1;
          refuse_warp  = w;
          refuse_res   = behind ? WAIT_BEHIND :
              (force_refuse[w] >= 0) ? force_res[w] : wait_res_e'(rnd(WAIT_BEHIND));
          refuse_mask  = e_lsu_mask[w][0];
          refuse_seq   = e_lsu_seq[w][0];
          if (!behind && $countones(refuse_mask) > 1 && chance(60))
            refuse_mask &= ~(refuse_mask & -refuse_mask);
          if (!behind) begin
            e_wait[w] = 1;
            e_wait_res[w] = refuse_res;
            e_wait_stamp[w] = e_stamp_count++;
            if (at_once != 0) begin
              wake[w] = 1'b1;
              e_wait[w] = 0;
            end
          end
          if (!behind) force_refuse[w] = -1;
          e_ref_valid[w][refuse_seq%MEM_SLOTS] = 1;
          e_ref_uop[w][refuse_seq%MEM_SLOTS]   = e_lsu_uop[w][0];
        end else begin
          if (!fence || knob_fence_accept) begin
            accept_valid = 1;
            accept_warp  = w;
          end
          e_lsu_next[w] = (e_lsu_next[w] + 1) & 7;
          add_retire(w, e_lsu_uop[w][0], 1 + rnd(knob_latency_max * 2));
        end
        void'(e_lsu_timer[w].pop_front());
        void'(e_lsu_uop[w].pop_front());
        void'(e_lsu_mask[w].pop_front());
        void'(e_lsu_seq[w].pop_front());
      end
    end
    lsu_evt.accept_valid  <= accept_valid;
    lsu_evt.accept_warp   <= lwarp_id_t'(accept_warp);
    lsu_evt.refuse_valid  <= refuse_valid;
    lsu_evt.refuse_warp   <= lwarp_id_t'(refuse_warp);
    lsu_evt.refuse_mask   <= refuse_mask;
    lsu_evt.refuse_res    <= refuse_res;
    lsu_evt.refuse_seq    <= mem_seq_t'(refuse_seq);
    // Wake-ups of waiting refusals, at the earliest together with the refusal. A waiter
    // dropped in this cycle takes no wake.
    for (int w = 0; w < WARPS; w++) begin
      if (lsu_evt.drop[w] != '0) e_wait[w] = 0;
    end
    for (int w = 0; w < WARPS; w++) begin
      if (e_wait[w] && (forced_wake[w] || (knob_auto_wake && chance(knob_wake_pct)))) begin
        wake[w] = 1'b1;
        e_wait[w] = 0;
      end
    end
    // Waiters on one resource are woken in refusal order, so a wake takes the older ones along.
    for (int w = 0; w < WARPS; w++) begin
      if (wake[w]) begin
        for (int v = 0; v < WARPS; v++) begin
          if (e_wait[v] && (e_wait_res[v] == e_wait_res[w]) &&
              (e_wait_stamp[v] < e_wait_stamp[w])) begin
            wake[v] = 1'b1;
            e_wait[v] = 0;
          end
        end
      end
    end
    lsu_evt.wake <= wake;


    // A dropped entry retires through the LSU once its accepted lines are done.
    for (int w = 0; w < WARPS; w++) begin
      if (lsu_evt.drop[w] != '0) e_wait[w] = 0;
      for (int m = 0; m < MEM_SLOTS; m++) begin
        if (lsu_evt.drop[w][m]) begin
          if (!e_ref_valid[w][m]) begin
            $error("cycle %0d: warp %0d entry %0d dropped but not refused", cycle, w, m);
            errors++;
          end
          add_retire(w, e_ref_uop[w][m], 1 + rnd(3));
          e_ref_valid[w][m] = 0;
        end
      end
    end

    // Retirement ports
    width = 1 + rnd(knob_retire_width);
    for (int k = 0; k < PORTS; k++) begin
      retire.valid[k] <= 1'b0;
      retire.warp[k] <= 'x;
      retire.rd[k] <= 'x;
      retire.rd_we[k] <= 1'bx;
      retire.rclass[k] <= retire_class_e'('x);
      retire.fflags[k] <= 'x;
      retire.fcsr_we[k] <= 1'bx;
      retire.fcsr[k] <= 'x;
    end
    for (int i = 0; i < RETIRE_SLOTS && used < width; i++) begin
      if (e_ret_valid[i] && e_ret_time[i] <= cycle) begin
        uop_t u = e_ret_uop[i];
        int   k = used;
        retire.valid[k] <= 1'b1;
        retire.warp[k] <= lwarp_id_t'(e_ret_warp[i]);
        retire.rd[k] <= u.rd;
        retire.rd_we[k] <= u.rd_we;
        retire.rclass[k] <= class_of(u);
        retire.fflags[k] <= e_ret_flags[i];
        retire.fcsr_we[k] <= (u.pipe == PIPE_ALU && u.serial);
        retire.fcsr[k] <= e_ret_fcsr[i];
        e_ret_valid[i] = 0;
        used++;
      end
    end
  endtask

  function automatic bit env_empty();
    for (int c = 0; c < NUM_CU; c++) if (e_cu_valid[c]) return 0;
    for (int w = 0; w < WARPS; w++) if (e_lsu_uop[w].size() > 0) return 0;
    if (e_div_busy || e_div_warp.size() > 0) return 0;
    for (int i = 0; i < RETIRE_SLOTS; i++) if (e_ret_valid[i]) return 0;
    return 1;
  endfunction

  // CYCLE LOOP
  // +checker_only leaves the comparison to the bound assertions, to show that they fire alone.
  // +trace_warp=N prints the memory events of local warp N.
  int trace_warp = -1;
  initial void'($value$plusargs("trace_warp=%d", trace_warp));

  task automatic trace_events();
    int w = trace_warp;
    if (issue.valid && int'(issue.warp) == w && issue.uop.pipe == PIPE_LSU)
      $display("%0d: issue number %0d replay %0b", cycle, issue.seq, issue.replay);
    if (lsu_evt.accept_valid && int'(lsu_evt.accept_warp) == w)
      $display("%0d: accept (model oldest %0d)", cycle, m_accept_seq[w]);
    if (lsu_evt.refuse_valid && int'(lsu_evt.refuse_warp) == w)
      $display("%0d: refuse number %0d reason %s", cycle, lsu_evt.refuse_seq,
               lsu_evt.refuse_res.name());
    if (lsu_evt.wake[w]) $display("%0d: wake", cycle);
    if (lsu_evt.drop[w] != '0) $display("%0d: drop %b", cycle, lsu_evt.drop[w]);
    for (int k = 0; k < PORTS; k++) begin
      if (retire.valid[k] && int'(retire.warp[k]) == w)
        $display("%0d: retire class %s (inflight %0d)", cycle, retire.rclass[k].name(),
                 m_inflight[w]);
    end
    if (warp_ctl.abort[w]) $display("%0d: abort", cycle);
  endtask

  bit model_checks;
  initial model_checks = !$test$plusargs("checker_only");

  always @(posedge clk) begin
    if (!rst_n) begin
      exp_kind = KIND_NONE;
      env_reset();
      issue.collected <= '0;
      issue.div_start <= 1'b0;
      lsu_evt.accept_valid <= 1'b0;
      lsu_evt.refuse_valid <= 1'b0;
      lsu_evt.wake <= '0;
      for (int k = 0; k < PORTS; k++) retire.valid[k] <= 1'b0;
      for (int w = 0; w < WARPS; w++) ibuf.head_valid[w] <= 1'b0;
    end else begin
      cycle++;
      if (model_checks) check_outputs();
      model_decide();
      if (model_checks && (((d_kind == KIND_NEW || d_kind == KIND_TRAP) !== ibuf.pop) ||
          (ibuf.pop && int'(ibuf.pop_warp) != d_warp))) begin
        $error("cycle %0d: pop %0b warp %0d, model expects pop %0b warp %0d", cycle, ibuf.pop,
               ibuf.pop_warp, d_kind == KIND_NEW || d_kind == KIND_TRAP, d_warp);
        errors++;
      end
      record_expectation();
      if (d_kind == KIND_NEW || d_kind == KIND_REPLAY) begin
        stat_issue++;
        issue_log_warp.push_back(d_warp);
        issue_log_cycle.push_back(int'(cycle));
      end
      if (d_kind == KIND_REPLAY) begin
        stat_replay++;
        replay_count[d_warp]++;
      end
      if (d_kind == KIND_TRAP) begin
        stat_trap++;
        trap_log_warp.push_back(d_warp);
      end
      if (trace_warp >= 0) trace_events();
      model_update();
      env_step();
      if (errors > 20) $fatal(1, "too many mismatches");
    end
  end

  // PHASE CONTROL
  task automatic model_reset();
    for (int w = 0; w < WARPS; w++) begin
      reset_warp_model(w);
      m_launch_stamp[w] = longint'(w) - longint'(WARPS);
      prog_len[w] = 0;
      prog_pos[w] = 0;
      force_refuse[w] = -1;
      hold_lsu[w] = 0;
      replay_count[w] = 0;
      drop_count[w] = 0;
      launched[w] = 0;
    end
    for (int c = 0; c < NUM_CU; c++) m_cu_busy[c] = 0;
    for (int w = 0; w < WARPS; w++) forced_wake[w] = 0;
    m_last_warp = 0;
    m_div_count = 0;
    m_div_last  = 0;
    issue_log_warp.delete();
    issue_log_cycle.delete();
    trap_log_warp.delete();
  endtask

  task automatic set_knobs_default();
    knob_collect_max = 4;
    knob_latency_max = 12;
    knob_lsu_delay_max = 3;
    knob_refuse_pct = 30;
    knob_stale_pct = 30;
    knob_wake_pct = 15;
    knob_bubble_pct = 10;
    knob_retire_width = 5;
    knob_div_cycles_min = 0;
    knob_div_cycles_max = 40;
    knob_auto_wake = 1;
    knob_fence_accept = 1;
    knob_csr_fcsr = -1;
  endtask

  task automatic start_phase(input string name, input logic [31:0] seed, input bit mode);
    $display("phase %s", name);
    rnd_state = seed;
    rst_n = 1'b0;
    warp_ctl.init_valid = 1'b0;
    warp_ctl.init_onehot = '0;
    warp_ctl.abort = '0;
    ctrl.sched_mode = mode;
    model_reset();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic launch(input int w);
    warp_ctl.init_valid <= 1'b1;
    warp_ctl.init_warp <= warp_id_t'(w);
    warp_ctl.init_onehot <= NUM_WARPS'(1) << w;
    warp_ctl.init_pc <= prog[w][0].pc;
    warp_ctl.init_mask <= '1;
    warp_ctl.init_regs <= 7'd16;
    warp_ctl.init_reg_base <= '0;
    @(posedge clk);
    warp_ctl.init_valid <= 1'b0;
    warp_ctl.init_onehot <= '0;
    @(posedge clk);
  endtask

  task automatic launch_shuffled();
    int order[WARPS];
    for (int w = 0; w < WARPS; w++) order[w] = w;
    for (int i = WARPS - 1; i > 0; i--) begin
      int j = rnd(i + 1);
      int t = order[i];
      order[i] = order[j];
      order[j] = t;
    end
    for (int i = 0; i < WARPS; i++) launch(order[i]);
  endtask

  function automatic bit all_done();
    for (int w = 0; w < WARPS; w++) begin
      if (prog_pos[w] < prog_len[w] && !m_trapped[w] && !warp_ctl.abort[w]) return 0;
      if (m_inflight[w] != 0 || rq_any(w)) return 0;
    end
    return env_empty();
  endfunction

  task automatic run_to_end(input string name);
    int waited = 0;
    while (!all_done()) begin
      @(posedge clk);
      waited++;
      if (waited > PHASE_TIMEOUT) begin
        for (int w = 0; w < WARPS; w++) begin
          $display(
              "  warp %0d pos %0d/%0d inflight %0d replay %0b woken %0b idle %0b head_valid %0b",
              w, prog_pos[w], prog_len[w], m_inflight[w], rq_any(w), rq_woken_slot(w) >= 0,
              warp_idle[w], ibuf.head_valid[w]);
        end
        for (int c = 0; c < NUM_CU; c++)
        $display("  cu %0d busy %0b env %0b", c, m_cu_busy[c], e_cu_valid[c]);
        $fatal(1, "phase %s did not finish", name);
      end
    end
    repeat (4) @(posedge clk);
    for (int w = 0; w < WARPS; w++) begin
      if (!warp_idle[w]) begin
        $error("phase %s: warp %0d not idle at the end", name, w);
        errors++;
      end
    end
  endtask

  task automatic expect_true(input bit condition, input string what);
    if (!condition) begin
      $error("%s", what);
      errors++;
    end
  endtask

  // PHASES
  task automatic phase_random(input string name, input logic [31:0] seed, input bit mode,
                              input int length);
    start_phase(name, seed, mode);
    set_knobs_default();
    for (int w = 0; w < WARPS; w++) begin
      for (int i = 0; i < length; i++) append(w, random_uop(), rand_mask());
    end
    launch_shuffled();
    run_to_end(name);
    $display("  issued %0d replays %0d at-once wakes %0d", stat_issue, stat_replay,
             stat_wake_at_once);
  endtask

  // Independent ALU work in four warps shows the pick order directly.
  task automatic phase_order(input bit mode);
    int first;
    start_phase(mode ? "round-robin order" : "greedy-then-oldest order", 32'h0bad_cafe, mode);
    set_knobs_default();
    knob_collect_max = 1;
    knob_bubble_pct  = 0;
    for (int w = 0; w < 4; w++) begin
      for (int i = 0; i < 12; i++) begin
        append(w, with_regs(
               base_uop(PIPE_ALU, ALU_ADD), r_int(0), 1'b0, r_int(1), 1'b1, r_int(2), 1'b1), '1);
      end
    end
    launch(2);
    launch(0);
    launch(3);
    launch(1);
    run_to_end("order");
    first = issue_log_warp[0];
    if (!mode) begin
      expect_true(first == 2, "greedy-then-oldest: oldest warp must issue first");
      for (int i = 0; i < 12; i++) begin
        expect_true(issue_log_warp[i] == first, "greedy-then-oldest: first warp must stay greedy");
      end
      expect_true(issue_log_warp[12] == 0, "greedy-then-oldest: next oldest after the first warp");
    end else begin
      for (int i = 6; i < 24; i++) begin
        expect_true(issue_log_warp[i] != issue_log_warp[i-1],
                    "round-robin: a warp issued twice in a row");
      end
    end
  endtask

  // An old warp that can always issue must not keep a young warp out for long.
  task automatic phase_starvation();
    int young_first = -1;
    int start_cycle;
    start_phase("anti-starvation", 32'h5eed_0003, 1'b0);
    set_knobs_default();
    knob_collect_max = 1;
    knob_bubble_pct  = 0;
    knob_latency_max = 2;
    for (int i = 0; i < 300; i++) begin
      append(0, with_regs(
             base_uop(PIPE_ALU, ALU_ADD), r_int(0), 1'b0, r_int(1), 1'b1, r_int(2), 1'b1), '1);
    end
    for (int i = 0; i < 4; i++) begin
      append(1, with_regs(
             base_uop(PIPE_ALU, ALU_ADD), r_int(3), 1'b1, r_int(1), 1'b1, r_int(2), 1'b1), '1);
    end
    launch(0);
    repeat (8) @(posedge clk);
    start_cycle = int'(cycle);
    launch(1);
    run_to_end("anti-starvation");
    foreach (issue_log_warp[i]) begin
      if (young_first < 0 && issue_log_warp[i] == 1) young_first = issue_log_cycle[i];
    end
    expect_true(young_first > 0 && young_first - start_cycle <= 2 * STARVE_LIMIT,
                "anti-starvation: young warp waited too long");
    expect_true(young_first - start_cycle > 8, "anti-starvation: young warp was not passed over");
  endtask

  // A CSR write sets frm to 5, so a later FP instruction with the dynamic mode traps.
  task automatic phase_frm_trap();
    uop_t u;
    int   issued_after = 0;
    start_phase("frm trap", 32'h5eed_0004, 1'b0);
    set_knobs_default();
    u = with_regs(base_uop(PIPE_FMA, FMA_FADD), r_fp(1), 1'b1, r_fp(2), 1'b1, r_fp(3), 1'b1);
    u.rm = 3'b111;
    append(0, u, '1);
    u = with_regs(base_uop(PIPE_ALU, ALU_CSRRW), r_int(1), 1'b1, r_int(2), 1'b1, r_int(0), 1'b0);
    u.serial = 1'b1;
    append(0, u, '1);
    u = with_regs(base_uop(PIPE_FMA, FMA_FMUL), r_fp(2), 1'b1, r_fp(1), 1'b1, r_fp(3), 1'b1);
    u.rm = 3'b000;
    append(0, u, '1);
    u = with_regs(base_uop(PIPE_FMA, FMA_FADD), r_fp(3), 1'b1, r_fp(2), 1'b1, r_fp(3), 1'b1);
    u.rm = 3'b111;
    append(0, u, 32'h0000_ff0f);
    for (int i = 0; i < 4; i++) begin
      append(0, with_regs(
             base_uop(PIPE_ALU, ALU_ADD), r_int(4), 1'b1, r_int(1), 1'b1, r_int(2), 1'b1), '1);
    end
    u = base_uop(PIPE_ALU, ALU_ADD);
    u.trap = CAUSE_ILLEGAL_REG;
    append(1, with_regs(base_uop(PIPE_ALU, ALU_ADD), r_int(5), 1'b1, r_int(1), 1'b1, r_int(2), 1'b1
           ), '1);
    append(1, u, 32'h8000_0001);
    knob_latency_max = 20;
    knob_csr_fcsr = 'hA0;  // frm 5
    launch(0);
    launch(1);
    run_to_end("frm trap");
    expect_true(trap_log_warp.size() == 2, "frm trap: expected two traps");
    foreach (issue_log_warp[i]) if (issue_log_warp[i] == 0) issued_after++;
    expect_true(issued_after == 3, "frm trap: warp 0 must issue exactly three instructions");
  endtask

  // Refusals that race with frees (wake at once), one woken in its arrival cycle, one that waits.
  task automatic phase_wake_race();
    int replays_before;
    start_phase("wake-up with the refusal", 32'h5eed_0005, 1'b0);
    set_knobs_default();
    knob_auto_wake = 0;
    knob_refuse_pct = 0;
    knob_lsu_delay_max = 0;
    for (int w = 0; w < 3; w++)
      append(w, mem_uop(MEM_LOAD, 1'b0, r_int(3), r_int(1), r_int(2)), '1);
    force_refuse[0] = 1;
    force_res[0] = WAIT_MSHR;
    force_refuse[1] = 0;
    force_res[1] = WAIT_WTRACK;
    force_refuse[2] = 0;
    force_res[2] = WAIT_MSHR;
    hold_lsu[1] = 1;
    launch(0);
    launch(1);
    launch(2);
    repeat (40) @(posedge clk);
    expect_true(replay_count[0] == 1, "a refusal woken in its own cycle must replay");
    expect_true(replay_count[2] == 0, "a refusal without a wake-up must wait");
    // Warp 1 is refused in the cycle of its wake-up.
    forced_wake[1] = 1;
    hold_lsu[1] <= 0;
    repeat (20) @(posedge clk);
    expect_true(replay_count[1] == 1, "a refusal in the cycle of its wake-up must replay");
    replays_before = replay_count[2];
    forced_wake[2] = 1;
    run_to_end("wake-up with the refusal");
    expect_true(replays_before == 0 && replay_count[2] == 1, "waiting refusal must wake");
  endtask

  // Four waiters on one resource, woken in refusal order: each wake-up wakes its own warp only.
  task automatic phase_wake_order();
    int order[4] = '{0, 1, 2, 3};
    int replays_before;
    start_phase("wake-up of one warp", 32'h5eed_0006, 1'b0);
    set_knobs_default();
    knob_auto_wake = 0;
    knob_refuse_pct = 0;
    knob_lsu_delay_max = 0;
    for (int w = 0; w < 4; w++)
      append(w, mem_uop(MEM_LOAD, 1'b0, r_int(3), r_int(1), r_int(2)), '1);
    for (int w = 0; w < 4; w++) begin
      force_refuse[w] = 0;
      force_res[w] = WAIT_BANK;
    end
    launch(3);
    launch(1);
    launch(0);
    launch(2);
    repeat (30) @(posedge clk);
    order.sort with (e_wait_stamp[item]);
    replays_before = stat_replay;
    for (int i = 0; i < 4; i++) begin
      forced_wake[order[i]] = 1;
      repeat (10) @(posedge clk);
      expect_true(replay_count[order[i]] == 1 && stat_replay == replays_before + i + 1,
                  "a wake-up must replay its own warp and no other");
    end
    run_to_end("wake-up of one warp");
  endtask

  // Abort while a partly accepted load waits in the replay queue, then relaunch the slot.
  task automatic phase_abort_drop();
    uop_t load;
    start_phase("abort drops a replay entry", 32'h5eed_0007, 1'b0);
    set_knobs_default();
    knob_auto_wake = 0;
    knob_refuse_pct = 0;
    knob_lsu_delay_max = 0;
    load = mem_uop(MEM_LOAD, 1'b0, r_int(5), r_int(1), r_int(2));
    append(0, load, '1);
    append(0, with_regs(base_uop(PIPE_ALU, ALU_ADD), r_int(6), 1'b1, r_int(5), 1'b1, r_int(2), 1'b1
           ), '1);
    append(1, load, '1);
    force_refuse[0] = 0;
    force_res[0] = WAIT_MSHR;
    launch(0);
    launch(1);
    repeat (40) @(posedge clk);
    expect_true(rq_any(0), "abort: load must be waiting in the replay queue");
    expect_true(!warp_idle[0], "abort: warp with a replay entry is not idle");
    warp_ctl.abort[0] <= 1'b1;
    repeat (10) @(posedge clk);
    expect_true(drop_count[0] == 1, "abort: replay entry must retire once");
    expect_true(warp_idle[0], "abort: warp must be idle after the drop");
    expect_true(replay_count[0] == 0, "abort: dropped entry must not replay");
    // Relaunch the slot: the same registers issue at once.
    prog_len[0] = 0;
    prog_pos[0] = 0;
    append(0, with_regs(base_uop(PIPE_ALU, ALU_ADD), r_int(5), 1'b1, r_int(5), 1'b1, r_int(6), 1'b1
           ), '1);
    append(0, mem_uop(MEM_LOAD, 1'b0, r_int(6), r_int(5), r_int(2)), '1);
    warp_ctl.abort[0] <= 1'b0;
    launch(0);
    run_to_end("abort drops a replay entry");
    expect_true(drop_count[0] == 1, "abort: relaunch must not drop again");
  endtask

  // Slow collection with SFU and memory work from every warp fills the caps.
  task automatic phase_caps();
    start_phase("collector caps", 32'h5eed_0008, 1'b0);
    set_knobs_default();
    knob_collect_max = 12;
    knob_refuse_pct  = 0;
    for (int w = 0; w < WARPS; w++) begin
      for (int i = 0; i < 10; i++) begin
        uop_t u;
        if (i % 2 == 0) begin
          u = with_regs(base_uop(PIPE_SFU, SFU_RCP), r_fp(i % 4), 1'b1, r_int(1), 1'b1, r_int(0),
                        1'b0);
        end else begin
          u = mem_uop(MEM_LOAD, 1'b1, r_int(1 + i % 6), r_int(7), r_int(0));
        end
        append(w, u, '1);
      end
    end
    launch_shuffled();
    run_to_end("collector caps");
  endtask

  // Eight independent writes with a long latency: the seventh waits for a free entry.
  task automatic phase_scoreboard();
    int most = 0;
    start_phase("scoreboard full", 32'h5eed_0009, 1'b0);
    set_knobs_default();
    knob_latency_max = 60;
    knob_bubble_pct  = 0;
    for (int i = 1; i <= 7; i++) begin
      append(0, with_regs(
             base_uop(PIPE_ALU, ALU_ADD), r_int(i), 1'b1, r_int(0), 1'b0, r_int(0), 1'b0), '1);
    end
    append(0, with_regs(base_uop(PIPE_FMA, FMA_FADD), r_fp(1), 1'b1, r_fp(2), 1'b1, r_fp(3), 1'b1),
           '1);
    launch(0);
    while (!all_done()) begin
      @(posedge clk);
      if ($countones(m_pending[0]) > most) most = $countones(m_pending[0]);
    end
    run_to_end("scoreboard full");
    expect_true(most == SB_ENTRIES, "scoreboard: six writes must be in flight at once");
    expect_true(stat_block_full > 0, "scoreboard: a seventh write must wait");
  endtask

  function automatic uop_t divide_uop(input int n, input reg_t rd);
    return with_regs(base_uop(PIPE_ALU, ALU_DIV + n % 4), rd, 1'b1, r_int(8), 1'b1, r_int(9), 1'b1);
  endfunction

  function automatic uop_t plain_add();
    return with_regs(base_uop(PIPE_ALU, ALU_ADD), r_int(0), 1'b0, r_int(8), 1'b1, r_int(9), 1'b1);
  endfunction

  // Issue cycles of one warp's instructions in this phase, oldest first
  function automatic void issues_of(input int w, output int cycles[$]);
    cycles.delete();
    foreach (issue_log_warp[i]) if (issue_log_warp[i] == w) cycles.push_back(issue_log_cycle[i]);
  endfunction

  // Six independent divides in warp 0 beside integer work in warp 1. Two divides take the
  // credits at once, and the fourth waits at issue until the first has left the divider. Warp 1
  // issues past the held divides. A divide of warp 2 that traps takes no credit.
  task automatic phase_divide();
    uop_t u;
    int   held_before;
    int   divides     [$];
    int   adds        [$];
    start_phase("divide credits", 32'h5eed_000a, 1'b0);
    set_knobs_default();
    knob_bubble_pct = 0;
    knob_collect_max = 2;
    knob_div_cycles_min = 34;
    knob_div_cycles_max = 34;
    held_before = stat_block_div;
    for (int i = 0; i < 6; i++) append(0, divide_uop(i, r_int(1 + i)), '1);
    for (int i = 0; i < 40; i++) append(1, plain_add(), '1);
    u = divide_uop(0, r_int(1));
    u.trap = CAUSE_ILLEGAL_REG;
    append(2, u, '1);
    launch(0);
    launch(1);
    launch(2);
    run_to_end("divide credits");
    issues_of(0, divides);
    issues_of(1, adds);
    expect_true(divides.size() == 6 && adds.size() == 40, "divide: every instruction must issue");
    if (divides.size() == 6 && adds.size() == 40) begin
      expect_true(divides[1] == divides[0] + 1, "divide: two credits must be free at start");
      expect_true(divides[3] - divides[0] >= 34, "divide: the fourth divide must wait at issue");
      expect_true(adds[39] < divides[5], "divide: the integer warp must issue past the divides");
    end
    expect_true(trap_log_warp.size() == 1, "divide: the trapping divide must be reported");
    expect_true(stat_block_div > held_before, "divide: no divide waited for a credit");
  endtask

  // Abort while warp 0 holds both credits and waits with its fourth divide. Its issued divides
  // return their credits, the held one never issues, and warp 1 then issues two divides at once.
  task automatic phase_divide_abort();
    int divides[$];
    start_phase("divide credits on abort", 32'h5eed_000b, 1'b0);
    set_knobs_default();
    knob_bubble_pct = 0;
    knob_collect_max = 1;
    knob_div_cycles_min = 30;
    knob_div_cycles_max = 30;
    for (int i = 0; i < 6; i++) append(0, divide_uop(i, r_int(1 + i)), '1);
    for (int i = 0; i < 2; i++) append(1, divide_uop(i, r_int(1 + i)), '1);
    launch(0);
    repeat (16) @(posedge clk);
    issues_of(0, divides);
    expect_true(divides.size() == 3, "divide abort: the first start must return one credit");
    warp_ctl.abort[0] <= 1'b1;
    repeat (100) @(posedge clk);
    issues_of(0, divides);
    expect_true(divides.size() == 3, "divide abort: an aborted warp must not issue");
    expect_true(warp_idle[0], "divide abort: the issued divides must retire");
    launch(1);
    run_to_end("divide credits on abort");
    issues_of(1, divides);
    expect_true(divides.size() == 2 && divides[1] == divides[0] + 1,
                "divide abort: the credits of the aborted warp must come back");
    prog_len[0] = 0;
    prog_pos[0] = 0;
    for (int i = 0; i < 2; i++) append(0, divide_uop(i, r_int(1 + i)), '1);
    warp_ctl.abort[0] <= 1'b0;
    launch(0);
    run_to_end("divide credits on abort");
  endtask

  // Two warps with six divides each. Credits go by turn, so the older warp does not take them
  // all before the younger one issues its first.
  task automatic phase_divide_turn();
    int first[$];
    int second[$];
    int second_before;
    start_phase("divide turns", 32'h5eed_000e, 1'b0);
    set_knobs_default();
    knob_bubble_pct = 0;
    knob_div_cycles_min = 30;
    knob_div_cycles_max = 30;
    for (int i = 0; i < 6; i++) append(0, divide_uop(i, r_int(1 + i)), '1);
    for (int i = 0; i < 6; i++) append(1, divide_uop(i, r_int(1 + i)), '1);
    launch(0);
    launch(1);
    run_to_end("divide turns");
    issues_of(0, first);
    issues_of(1, second);
    if (first.size() == 6 && second.size() == 6) begin
      second_before = 0;
      foreach (second[i]) if (second[i] < first[5]) second_before++;
      expect_true(second[0] < first[3],
                  "divide turns: the younger warp must get the third or fourth credit");
      expect_true(second_before >= 4, "divide turns: credits must alternate between waiting warps");
    end else begin
      expect_true(0, "divide turns: every divide must issue");
    end
  endtask

  // Reset with divides in the collector and the divider: the count starts again from zero.
  task automatic phase_divide_reset();
    int divides[$];
    start_phase("divide credits across reset", 32'h5eed_000c, 1'b0);
    set_knobs_default();
    knob_bubble_pct = 0;
    knob_collect_max = 3;
    knob_div_cycles_min = 30;
    knob_div_cycles_max = 30;
    for (int i = 0; i < 6; i++) append(0, divide_uop(i, r_int(1 + i)), '1);
    launch(0);
    repeat (6) @(posedge clk);
    expect_true(!warp_idle[0], "divide reset: divides must be in flight at the reset");
    start_phase("divide credits after reset", 32'h5eed_000d, 1'b0);
    set_knobs_default();
    knob_bubble_pct = 0;
    for (int i = 0; i < 4; i++) append(1, divide_uop(i, r_int(1 + i)), '1);
    launch(1);
    run_to_end("divide credits after reset");
    issues_of(1, divides);
    expect_true(divides.size() == 4 && divides[1] == divides[0] + 1,
                "divide reset: both credits must be free after reset");
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    stamp = 0;
    rst_n = 1'b0;
    warp_ctl.init_valid = 1'b0;
    warp_ctl.init_onehot = '0;
    warp_ctl.abort = '0;
    ctrl.enable = 1'b1;
    ctrl.sched_mode = 1'b0;
    ctrl.yield_limit = 16'd64;
    ctrl.icache_inval = 1'b0;
    for (int w = 0; w < WARPS; w++) ibuf.head_valid[w] = 1'b0;

    phase_order(1'b0);
    phase_order(1'b1);
    phase_starvation();
    phase_frm_trap();
    phase_wake_race();
    phase_wake_order();
    phase_abort_drop();
    phase_caps();
    phase_scoreboard();
    phase_divide();
    phase_divide_abort();
    phase_divide_turn();
    phase_divide_reset();
    phase_random("random greedy-then-oldest", 32'h1234_5678, 1'b0, 150);
    phase_random("random round-robin", 32'h9abc_def1, 1'b1, 150);

    $display("blocked: raw %0d war %0d mem %0d cap %0d serial %0d full %0d divide %0d",
             stat_block_raw, stat_block_war, stat_block_mem, stat_block_cap, stat_block_serial,
             stat_block_full, stat_block_div);
    $display("picks: starving %0d traps %0d drops %0d", stat_starve_pick, stat_trap, stat_drop);
    expect_true(
        stat_block_raw > 0 && stat_block_war > 0 && stat_block_mem > 0 &&
                stat_block_cap > 0 && stat_block_serial > 0 && stat_block_full > 0,
        "some hazard rule was never exercised");
    expect_true(stat_wake_at_once > 0 && stat_starve_pick > 0 && stat_drop > 0,
                "a replay or priority case was never exercised");
    expect_true(stat_block_div > 0 && stat_div_start > 0, "no divide waited for a credit");
    if (errors != 0) $fatal(1, "TEST FAILED with %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
