// Warp scheduler of one partition: hazard checks, collector-unit choice and one issue a cycle.
module sct_sched
  import sct_cfg_pkg::*;
  import sct_pkg::*;
#(
    parameter int unsigned PARTITION = 0
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
           sct_warp_ctl_if.unit                             warp_ctl,
           sct_ibuf_if.sched                                ibuf,
           sct_issue_if.sched                               issue,
           sct_retire_if.sched                              retire,
           sct_lsu_evt_if.sched                             lsu_evt,
           sct_trap_if.source                               trap,
           sct_ctrl_if.unit                                 ctrl,
           sct_perf_part_if.sched                           perf,
    output logic                  [WARPS_PER_PARTITION-1:0] warp_idle_o
);

  localparam int unsigned WARPS = WARPS_PER_PARTITION;
  localparam int unsigned RETIRE_PORTS = 5;
  localparam int unsigned SOURCES = 3;
  localparam int unsigned STARVE_LIMIT = 32;  // passed-over cycles before a warp takes priority
  localparam int unsigned STARVE_W = $clog2(STARVE_LIMIT + 1);
  localparam int unsigned INFLIGHT_W = 7;
  localparam logic [INFLIGHT_W-1:0] INFLIGHT_MAX = '1;
  localparam int unsigned DEC_W = 3;  // up to five retirements a cycle
  localparam int unsigned SFU_CU_CAP = 2;
  localparam int unsigned LSU_CU_CAP = 3;
  localparam int unsigned CU_COUNT_W = $clog2(NUM_CU + 1);
  localparam int unsigned DIV_CREDITS = 2;  // entries of the ALU's divide queue
  localparam int unsigned DIV_COUNT_W = $clog2(DIV_CREDITS + 1);
  localparam logic [2:0] FRM_MAX = 3'd4;
  localparam logic [2:0] RM_DYNAMIC = 3'b111;

  typedef logic [INFLIGHT_W-1:0] inflight_t;
  typedef reg_t [SOURCES-1:0] sources_t;

  // FUNCTIONS
  function automatic logic is_x0(input reg_t r);
    return !r.fp && (r.num == 5'd0);
  endfunction

  function automatic logic writes_reg(input logic rd_we, input reg_t rd);
    return rd_we && !is_x0(rd);
  endfunction

  function automatic retire_class_e class_of(input pipe_e pipe, input mem_kind_e kind);
    if (pipe != PIPE_LSU) return RETIRE_OTHER;
    case (kind)
      MEM_LOAD: return RETIRE_LOAD;
      MEM_STORE: return RETIRE_STORE;
      MEM_AMO, MEM_LR, MEM_SC: return RETIRE_ATOMIC;
      default: return RETIRE_OTHER;
    endcase
  endfunction

  function automatic logic is_divide(input pipe_e pipe, input logic [5:0] func);
    return (pipe == PIPE_ALU) && (func inside {6'(ALU_DIV), 6'(ALU_DIVU), 6'(ALU_REM), 6'(ALU_REMU)});
  endfunction

  function automatic logic [SOURCES-1:0] reads_of(input reg_t rs1, input logic rs1_re,
                                                  input reg_t rs2, input logic rs2_re,
                                                  input reg_t rs3, input logic rs3_re);
    return {rs3_re && !is_x0(rs3), rs2_re && !is_x0(rs2), rs1_re && !is_x0(rs1)};
  endfunction

  // WARP STATE
  logic [WARPS-1:0][SB_ENTRIES-1:0] sb_valid_q;
  reg_t sb_reg_q[WARPS][SB_ENTRIES];
  inflight_t inflight_q[WARPS];
  inflight_t loads_q[WARPS];
  inflight_t stores_q[WARPS];
  inflight_t atomics_q[WARPS];
  mem_seq_t issue_seq_q[WARPS];  // number of the next memory instruction
  mem_seq_t accept_seq_q[WARPS];  // oldest unaccepted memory instruction
  uop_t mem_uop[WARPS][MEM_SLOTS];  // read view of each warp's own array
  word_t mem_pc_q[WARPS][MEM_SLOTS];
  logic [WARPS-1:0] serial_q;
  logic [WARPS-1:0] trapped_q;
  logic [7:0] fcsr_q[WARPS];
  logic [STARVE_W-1:0] starve_q[WARPS];

  // COLLECTOR UNIT STATE
  logic [NUM_CU-1:0] cu_busy_q;
  logic [NUM_CU-1:0] cu_sfu_q;
  logic [NUM_CU-1:0] cu_lsu_q;
  lwarp_id_t cu_warp_q[NUM_CU];
  sources_t cu_src_q[NUM_CU];
  logic [SOURCES-1:0] cu_read_q[NUM_CU];

  lwarp_id_t last_warp_q;
  logic [WARPS-1:0] last_grant_q;  // last_warp_q decoded
  logic [DIV_COUNT_W-1:0] div_count_q;  // divides issued and not yet started by the divider
  logic [WARPS-1:0] div_wait_q;  // head divide held for its credit or turn
  lwarp_id_t div_last_q;  // warp of the last divide issued

  // PER-WARP DECISION
  logic [WARPS-1:0] abort_local;
  logic [WARPS-1:0] init_local;
  logic [WARPS-1:0] head_trap;
  cause_e trap_cause[WARPS];
  logic [WARPS-1:0] eligible;  // ready apart from a collector unit
  logic [WARPS-1:0] candidate;
  logic [WARPS-1:0] starving;
  logic [WARPS-1:0] sb_held;  // head waits on its scoreboard
  logic [WARPS-1:0] rq_pending;
  logic [WARPS-1:0][MEM_SLOTS-1:0] rq_drop;
  logic [WARPS-1:0] accept_now;
  mem_seq_t accept_next[WARPS];
  mem_seq_t mem_count[WARPS];

  // PICK
  logic [NUM_CU-1:0] cu_free;
  cu_id_t cu_pick;
  logic [CU_COUNT_W-1:0] sfu_count;
  logic [CU_COUNT_W-1:0] lsu_count;
  logic cu_ok_any;
  logic cu_ok_sfu;
  logic cu_ok_lsu;
  logic div_free;
  lwarp_id_t div_turn;
  logic [WARPS-1:0] div_held;
  logic [WARPS-1:0] age_request;
  logic [WARPS-1:0] age_grant;
  /* verilator lint_off UNUSEDSIGNAL */
  // Launch order needs only the grant; the matrix serves the replay queue's instance.
  logic [WARPS-1:0][WARPS-1:0] age_older;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [WARPS-1:0] starve_candidate;
  logic [WARPS-1:0] rr_upper;
  logic [WARPS-1:0] rr_above;  // candidates after the last warp
  logic [WARPS-1:0] rr_grant;
  logic [WARPS-1:0] new_grant;  // new_warp decoded
  logic [WARPS-1:0] head_sfu;
  logic [WARPS-1:0] head_lsu;
  lwarp_id_t new_warp;
  logic rq_pick_valid;
  lwarp_id_t rq_pick_warp;
  lane_mask_t rq_pick_mask;
  mem_seq_t rq_pick_seq;
  logic [MEM_SLOT_W-1:0] rq_pick_slot;
  logic take_new;
  logic take_replay;
  logic issue_now;
  logic trap_now;
  ibuf_entry_t new_entry;
  uop_t pick_uop;

  // ISSUE AND TRAP REGISTERS
  logic issue_valid_q;
  cu_id_t issue_cu_q;
  lwarp_id_t issue_warp_q;
  uop_t issue_uop_q;
  word_t issue_pc_q;
  lane_mask_t issue_mask_q;
  logic issue_replay_q;
  mem_seq_t issue_seq_out_q;
  logic [7:0] issue_fcsr_q;
  logic trap_valid_q;
  lwarp_id_t trap_warp_q;
  lane_mask_t trap_mask_q;
  word_t trap_pc_q;
  cause_e trap_cause_q;

  // LAUNCH AND ABORT
  for (genvar l = 0; l < WARPS; l++) begin : g_ctl
    localparam warp_id_t GLOBAL = global_of(PARTITION, lwarp_id_t'(l));

    assign abort_local[l] = warp_ctl.abort[GLOBAL];
    assign init_local[l]  = warp_ctl.init_onehot[GLOBAL];
  end

  // COLLECTOR UNIT AVAILABILITY
  assign cu_free = ~cu_busy_q;

  always_comb begin
    cu_pick = '0;
    for (int c = NUM_CU - 1; c >= 0; c--) begin
      if (cu_free[c]) cu_pick = cu_id_t'(c);
    end
  end

  always_comb begin
    sfu_count = '0;
    lsu_count = '0;
    for (int c = 0; c < NUM_CU; c++) begin
      sfu_count = sfu_count + CU_COUNT_W'(cu_busy_q[c] && cu_sfu_q[c]);
      lsu_count = lsu_count + CU_COUNT_W'(cu_busy_q[c] && cu_lsu_q[c]);
    end
  end

  assign cu_ok_any = |cu_free;
  assign cu_ok_sfu = cu_ok_any && (sfu_count < CU_COUNT_W'(SFU_CU_CAP));
  assign cu_ok_lsu = cu_ok_any && (lsu_count < CU_COUNT_W'(LSU_CU_CAP));
  assign div_free  = div_count_q < DIV_COUNT_W'(DIV_CREDITS);

  // DIVIDE TURN
  // While any warp waits for a divide credit, only the first waiting warp after the last divide
  // issued can take one, so a younger warp is not kept out by a run of older divides.
  always_comb begin
    div_turn = '0;
    for (int i = WARPS - 1; i >= 0; i--) begin
      if (div_wait_q[i]) div_turn = lwarp_id_t'(i);
    end
    for (int i = WARPS - 1; i >= 0; i--) begin
      if (div_wait_q[i] && (lwarp_id_t'(i) > div_last_q)) div_turn = lwarp_id_t'(i);
    end
  end

  // HAZARD CHECKS
  for (genvar l = 0; l < WARPS; l++) begin : g_check
    /* verilator lint_off UNUSEDSIGNAL */
    // The checks read the register, pipe and hold fields of the head, not its immediate.
    uop_t                        uop;
    /* verilator lint_on UNUSEDSIGNAL */
    sources_t                    sources;
    logic          [SOURCES-1:0] reads;
    logic                        writes;
    logic                        sb_hit;
    logic                        war_hit;
    logic                        frm_trap;
    logic                        empty;
    logic                        wait_empty;
    logic                        mem_ok;
    logic                        hazard_ok;
    logic                        cu_ok;
    logic                        divide;
    logic                        div_ok;
    retire_class_e               rclass;
    logic          [MEM_SLOTS-1:0] mem_open;

    assign uop = ibuf.head[l].uop;

    // Slots of the memory instructions between issue and acceptance
    always_comb begin
      for (int m = 0; m < MEM_SLOTS; m++) begin
        logic [MEM_SLOT_W-1:0] distance;
        distance = MEM_SLOT_W'(m) - accept_seq_q[l][MEM_SLOT_W-1:0];
        mem_open[m] = mem_seq_t'(distance) < mem_count[l];
      end
    end

    assign sources = {uop.rs3, uop.rs2, uop.rs1};
    assign reads = reads_of(uop.rs1, uop.rs1_re, uop.rs2, uop.rs2_re, uop.rs3, uop.rs3_re);
    assign writes = writes_reg(uop.rd_we, uop.rd);
    assign rclass = class_of(uop.pipe, uop.mem.kind);
    assign empty = (inflight_q[l] == '0);

    // Scoreboard: a pending destination blocks its readers and writers.
    always_comb begin
      sb_hit = 1'b0;
      for (int e = 0; e < SB_ENTRIES; e++) begin
        for (int s = 0; s < SOURCES; s++) begin
          if (sb_valid_q[l][e] && reads[s] && (sb_reg_q[l][e] == sources[s])) sb_hit = 1'b1;
        end
        if (sb_valid_q[l][e] && writes && (sb_reg_q[l][e] == uop.rd)) sb_hit = 1'b1;
      end
    end

    // Write after read against uncollected sources of older instructions
    always_comb begin
      war_hit = 1'b0;
      for (int c = 0; c < NUM_CU; c++) begin
        for (int s = 0; s < SOURCES; s++) begin
          if (cu_busy_q[c] && (cu_warp_q[c] == lwarp_id_t'(l)) && cu_read_q[c][s] && writes &&
              (cu_src_q[c][s] == uop.rd))
            war_hit = 1'b1;
        end
      end
      for (int m = 0; m < MEM_SLOTS; m++) begin
        logic [SOURCES-1:0] mem_reads;
        sources_t           mem_sources;
        mem_sources = {mem_uop[l][m].rs3, mem_uop[l][m].rs2, mem_uop[l][m].rs1};
        mem_reads = reads_of(
            mem_uop[l][m].rs1,
            mem_uop[l][m].rs1_re,
            mem_uop[l][m].rs2,
            mem_uop[l][m].rs2_re,
            mem_uop[l][m].rs3,
            mem_uop[l][m].rs3_re
        );
        for (int s = 0; s < SOURCES; s++) begin
          if (mem_open[m] && mem_reads[s] && writes && (mem_sources[s] == uop.rd))
            war_hit = 1'b1;
        end
      end
    end

    // Memory holds
    always_comb begin
      mem_ok = 1'b1;
      if ((uop.pipe == PIPE_LSU)) begin
        if ((mem_count[l] == mem_seq_t'(MEM_SLOTS)) || rq_pending[l] ||
            (lsu_evt.refuse_valid && (lsu_evt.refuse_warp == lwarp_id_t'(l))))
          mem_ok = 1'b0;
        if ((rclass == RETIRE_ATOMIC) && (mem_count[l] != '0)) mem_ok = 1'b0;
        if (!uop.mem.shared && (rclass == RETIRE_LOAD || rclass == RETIRE_STORE) &&
            (atomics_q[l] != '0))
          mem_ok = 1'b0;
        if ((rclass == RETIRE_ATOMIC) && ((loads_q[l] != '0) || (stores_q[l] != '0))) mem_ok = 1'b0;
      end
    end

    // bar.sync waits for an empty warp like the serial instructions, so that the warp's
    // memory accesses are complete before other warps pass the barrier.
    assign wait_empty = uop.serial || ((uop.pipe == PIPE_ALU) && (uop.func == 6'(ALU_BAR_SYNC)));

    assign frm_trap = (uop.rm == RM_DYNAMIC) && (fcsr_q[l][7:5] > FRM_MAX) &&
        ((uop.pipe == PIPE_FMA) || (uop.pipe == PIPE_MMA) ||
         ((uop.pipe == PIPE_SFU) &&
          ((uop.func == 6'(SFU_FDIV)) || (uop.func == 6'(SFU_FSQRT)))));

    assign head_trap[l] = (uop.trap != CAUSE_NONE) || frm_trap ||
        !(uop.pipe inside {PIPE_ALU, PIPE_FMA, PIPE_SFU, PIPE_LSU, PIPE_MMA});
    assign trap_cause[l] = (uop.trap != CAUSE_NONE) ? uop.trap : CAUSE_ILLEGAL_INSN;

    assign hazard_ok = !sb_hit && !(writes && (&sb_valid_q[l])) && !war_hit && mem_ok &&
        !serial_q[l] && (!wait_empty || empty) && (inflight_q[l] != INFLIGHT_MAX);

    // A trap is reported once everything older of the warp has retired, so it is precise.
    assign eligible[l] = ibuf.head_valid[l] && !abort_local[l] && !init_local[l] &&
        !trapped_q[l] && (head_trap[l] ? empty : hazard_ok);

    assign divide = is_divide(uop.pipe, uop.func);
    assign div_ok = div_free && (!(|div_wait_q) || (div_turn == lwarp_id_t'(l)));
    assign div_held[l] = eligible[l] && !head_trap[l] && divide && !div_ok;

    always_comb begin
      case (uop.pipe)
        PIPE_ALU: cu_ok = divide ? (cu_ok_any && div_ok) : cu_ok_any;
        PIPE_SFU: cu_ok = cu_ok_sfu;
        PIPE_LSU: cu_ok = cu_ok_lsu;
        default:  cu_ok = cu_ok_any;
      endcase
    end

    assign candidate[l] = eligible[l] && (head_trap[l] || cu_ok);
    assign sb_held[l] = ibuf.head_valid[l] && !head_trap[l] && (sb_hit || (writes && (&sb_valid_q[l])));
    assign starving[l]  = (starve_q[l] == STARVE_W'(STARVE_LIMIT));
  end

  // WARP PICK
  // A starving warp goes first, then a woken replay, then greedy-then-oldest or round-robin.
  assign starve_candidate = candidate & starving;
  assign age_request = (|starve_candidate) ? starve_candidate : candidate;

  sct_sched_age #(
      .SLOTS(WARPS)
  ) u_launch_age (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .young_valid_i(|init_local),
      .young_slot_i (local_of(warp_ctl.init_warp)),
      .request_i    (age_request),
      .grant_o      (age_grant),
      .older_o      (age_older)
  );

  // The pick is formed one-hot, and the head entry and its fields are taken by AND-OR from the
  // grant, so that the encoded warp index stays off the paths into the issue and collector-unit
  // registers.
  always_comb begin
    for (int i = 0; i < WARPS; i++) rr_upper[i] = (lwarp_id_t'(i) > last_warp_q);
  end

  assign rr_above = candidate & rr_upper;

  always_comb begin
    rr_grant = '0;
    for (int i = WARPS - 1; i >= 0; i--) begin
      if (candidate[i]) rr_grant = WARPS'(1) << i;
    end
    if (rr_above != '0) begin
      rr_grant = '0;
      for (int i = WARPS - 1; i >= 0; i--) begin
        if (rr_above[i]) rr_grant = WARPS'(1) << i;
      end
    end
  end

  always_comb begin
    if (|starve_candidate) new_grant = age_grant;
    else if (ctrl.sched_mode) new_grant = rr_grant;
    else if ((candidate & last_grant_q) != '0) new_grant = last_grant_q;
    else new_grant = age_grant;
  end

  always_comb begin
    new_warp = '0;
    for (int i = 0; i < WARPS; i++) begin
      if (new_grant[i]) new_warp = new_warp | lwarp_id_t'(i);
    end
  end

  for (genvar l = 0; l < WARPS; l++) begin : g_head_pipe
    assign head_sfu[l] = ibuf.head[l].uop.pipe == PIPE_SFU;
    assign head_lsu[l] = ibuf.head[l].uop.pipe == PIPE_LSU;
  end

  assign take_new = (|starve_candidate) || (!rq_pick_valid && (|candidate));
  assign take_replay = !(|starve_candidate) && rq_pick_valid;
  assign trap_now = take_new && ((new_grant & head_trap) != '0);
  assign issue_now = take_replay || (take_new && ((new_grant & head_trap) == '0));

  always_comb begin
    new_entry = '0;
    for (int i = 0; i < WARPS; i++) begin
      if (new_grant[i]) new_entry = new_entry | ibuf.head[i];
    end
  end

  assign rq_pick_slot = rq_pick_seq[MEM_SLOT_W-1:0];
  assign pick_uop = take_replay ? mem_uop[rq_pick_warp][rq_pick_slot] : new_entry.uop;

  assign ibuf.pop = take_new;
  assign ibuf.pop_warp = new_warp;

  // REPLAY QUEUE
  sct_sched_replay #(
      .WARPS(WARPS)
  ) u_replay (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .refuse_valid_i(lsu_evt.refuse_valid),
      .refuse_warp_i (lsu_evt.refuse_warp),
      .refuse_mask_i (lsu_evt.refuse_mask),
      .refuse_res_i  (lsu_evt.refuse_res),
      .refuse_seq_i  (lsu_evt.refuse_seq),
      .wake_i        (lsu_evt.wake),
      .abort_i       (abort_local),
      .init_i        (init_local),
      .oldest_i      (accept_next),
      .allow_i       (cu_ok_lsu),
      .take_valid_i  (take_replay),
      .pick_valid_o  (rq_pick_valid),
      .pick_warp_o   (rq_pick_warp),
      .pick_mask_o   (rq_pick_mask),
      .pick_seq_o    (rq_pick_seq),
      .pending_o     (rq_pending),
      .drop_o        (rq_drop)
  );

  // A dropped entry still retires through the LSU once its accepted lines are done.
  assign lsu_evt.drop = rq_drop;

  // MEMORY SEQUENCE
  for (genvar l = 0; l < WARPS; l++) begin : g_seq
    assign accept_now[l] = lsu_evt.accept_valid && (lsu_evt.accept_warp == lwarp_id_t'(l));
    assign accept_next[l] = accept_seq_q[l] + mem_seq_t'(accept_now[l]);
    assign mem_count[l] = issue_seq_q[l] - accept_seq_q[l];
  end

  // WARP STATE UPDATE
  for (genvar l = 0; l < WARPS; l++) begin : g_warp
    logic                           new_here;
    uop_t                           own_uop;
    logic                           retire_hit    [RETIRE_PORTS];
    logic          [     DEC_W-1:0] dec_total;
    logic          [     DEC_W-1:0] dec_loads;
    logic          [     DEC_W-1:0] dec_stores;
    logic          [     DEC_W-1:0] dec_atomics;
    inflight_t                      inflight_next;
    retire_class_e                  new_class;
    logic          [SB_ENTRIES-1:0] sb_free;
    logic          [SB_ENTRIES-1:0] sb_alloc;
    logic                           fcsr_write;
    logic          [           7:0] fcsr_value;
    logic          [           4:0] flags;

    // The warp's state takes its own head entry, which is the entry the pick selects whenever
    // new_here is set, so only the pick comes late.
    assign new_here  = issue_now && !take_replay && new_grant[l];
    assign own_uop   = ibuf.head[l].uop;
    assign new_class = class_of(own_uop.pipe, own_uop.mem.kind);

    for (genvar k = 0; k < RETIRE_PORTS; k++) begin : g_hit
      assign retire_hit[k] = retire.valid[k] && (retire.warp[k] == lwarp_id_t'(l));
    end

    // Retirements by class
    always_comb begin
      dec_total   = '0;
      dec_loads   = '0;
      dec_stores  = '0;
      dec_atomics = '0;
      for (int k = 0; k < RETIRE_PORTS; k++) begin
        dec_total   = dec_total + DEC_W'(retire_hit[k]);
        dec_loads   = dec_loads + DEC_W'(retire_hit[k] && (retire.rclass[k] == RETIRE_LOAD));
        dec_stores  = dec_stores + DEC_W'(retire_hit[k] && (retire.rclass[k] == RETIRE_STORE));
        dec_atomics = dec_atomics + DEC_W'(retire_hit[k] && (retire.rclass[k] == RETIRE_ATOMIC));
      end
    end

    assign inflight_next = inflight_q[l] + INFLIGHT_W'(new_here) - INFLIGHT_W'(dec_total);

    // Scoreboard release and allocation
    always_comb begin
      for (int e = 0; e < SB_ENTRIES; e++) begin
        sb_free[e] = 1'b0;
        for (int k = 0; k < RETIRE_PORTS; k++) begin
          if (retire_hit[k] && retire.rd_we[k] && (retire.rd[k] == sb_reg_q[l][e]))
            sb_free[e] = 1'b1;
        end
      end
    end

    always_comb begin
      sb_alloc = '0;
      for (int e = SB_ENTRIES - 1; e >= 0; e--) begin
        if (!sb_valid_q[l][e]) sb_alloc = SB_ENTRIES'(1) << e;
      end
      if (!(new_here && writes_reg(own_uop.rd_we, own_uop.rd))) sb_alloc = '0;
    end

    // fcsr from retirements
    always_comb begin
      fcsr_write = 1'b0;
      fcsr_value = fcsr_q[l];
      flags = '0;
      for (int k = 0; k < RETIRE_PORTS; k++) begin
        if (retire_hit[k]) begin
          flags = flags | retire.fflags[k];
          if (retire.fcsr_we[k]) begin
            fcsr_write = 1'b1;
            fcsr_value = retire.fcsr[k];
          end
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni || init_local[l]) begin
        sb_valid_q[l] <= '0;
        inflight_q[l] <= '0;
        loads_q[l] <= '0;
        stores_q[l] <= '0;
        atomics_q[l] <= '0;
        issue_seq_q[l] <= '0;
        accept_seq_q[l] <= '0;
        serial_q[l] <= 1'b0;
        trapped_q[l] <= 1'b0;
        fcsr_q[l] <= '0;
        starve_q[l] <= '0;
        div_wait_q[l] <= 1'b0;
      end else begin
        sb_valid_q[l] <= (sb_valid_q[l] & ~sb_free) | sb_alloc;
        inflight_q[l] <= inflight_next;
        loads_q[l] <= loads_q[l] + INFLIGHT_W'(new_here && (new_class == RETIRE_LOAD)) -
            INFLIGHT_W'(dec_loads);
        stores_q[l] <= stores_q[l] + INFLIGHT_W'(new_here && (new_class == RETIRE_STORE)) -
            INFLIGHT_W'(dec_stores);
        atomics_q[l] <= atomics_q[l] + INFLIGHT_W'(new_here && (new_class == RETIRE_ATOMIC)) -
            INFLIGHT_W'(dec_atomics);

        // Dropped instructions are never accepted, so an empty warp also catches up the count.
        if (new_here && (own_uop.pipe == PIPE_LSU)) issue_seq_q[l] <= issue_seq_q[l] + 1'b1;
        if (inflight_next == '0) accept_seq_q[l] <= issue_seq_q[l];
        else accept_seq_q[l] <= accept_next[l];

        if (new_here && own_uop.serial) serial_q[l] <= 1'b1;
        else if (inflight_next == '0) serial_q[l] <= 1'b0;

        if (trap_now && new_grant[l]) trapped_q[l] <= 1'b1;

        if (abort_local[l] || (new_here && is_divide(own_uop.pipe, own_uop.func)))
          div_wait_q[l] <= 1'b0;
        else if (div_held[l]) div_wait_q[l] <= 1'b1;

        if (fcsr_write || (flags != '0)) fcsr_q[l] <= fcsr_value | {3'b000, flags};

        if (take_new && (new_warp == lwarp_id_t'(l))) starve_q[l] <= '0;
        else if (eligible[l] && (take_new || take_replay) && !starving[l])
          starve_q[l] <= starve_q[l] + 1'b1;
      end
    end

    // The micro-ops are kept per warp, because one array for all warps would pass the
    // 4,096 bits above which an array goes behind the RAM wrapper, and the write-after-read
    // check reads every entry in each cycle.
    uop_t mem_uop_q[MEM_SLOTS];

    for (genvar m = 0; m < MEM_SLOTS; m++) begin : g_slot
      assign mem_uop[l][m] = mem_uop_q[m];
    end

    always_ff @(posedge clk_i) begin
      for (int e = 0; e < SB_ENTRIES; e++) begin
        if (sb_alloc[e]) sb_reg_q[l][e] <= own_uop.rd;
      end
      if (new_here && (own_uop.pipe == PIPE_LSU)) begin
        mem_uop_q[issue_seq_q[l][MEM_SLOT_W-1:0]] <= own_uop;
        mem_pc_q[l][issue_seq_q[l][MEM_SLOT_W-1:0]]  <= ibuf.head[l].pc;
      end
    end
  end

  // COLLECTOR UNIT UPDATE
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cu_busy_q <= '0;
      cu_sfu_q  <= '0;
      cu_lsu_q  <= '0;
    end else begin
      for (int c = 0; c < NUM_CU; c++) begin
        if (issue_now && (cu_pick == cu_id_t'(c))) begin
          cu_busy_q[c] <= 1'b1;
          cu_sfu_q[c]  <= take_replay ? (pick_uop.pipe == PIPE_SFU) : |(new_grant & head_sfu);
          cu_lsu_q[c]  <= take_replay ? (pick_uop.pipe == PIPE_LSU) : |(new_grant & head_lsu);
        end else if (issue.collected[c]) begin
          cu_busy_q[c] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < NUM_CU; c++) begin
      if (issue_now && (cu_pick == cu_id_t'(c))) begin
        cu_warp_q[c] <= take_replay ? rq_pick_warp : new_warp;
        cu_src_q[c] <= {pick_uop.rs3, pick_uop.rs2, pick_uop.rs1};
        cu_read_q[c] <= reads_of(
            pick_uop.rs1,
            pick_uop.rs1_re,
            pick_uop.rs2,
            pick_uop.rs2_re,
            pick_uop.rs3,
            pick_uop.rs3_re
        );
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      last_warp_q  <= '0;
      last_grant_q <= WARPS'(1);
    end else if (take_new && !trap_now) begin
      last_warp_q  <= new_warp;
      last_grant_q <= new_grant;
    end
  end

  // DIVIDE CREDITS
  // Every issued divide reaches the divider, because nothing after issue drops an
  // instruction. The count is per partition, so neither a launch nor an abort touches it.
  logic issue_div;

  assign issue_div = issue_now && is_divide(pick_uop.pipe, pick_uop.func);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) div_count_q <= '0;
    else div_count_q <= div_count_q + DIV_COUNT_W'(issue_div) - DIV_COUNT_W'(issue.div_start);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) div_last_q <= '0;
    else if (issue_div) div_last_q <= new_warp;
  end

  // ISSUE REGISTER
  always_ff @(posedge clk_i) begin
    if (!rst_ni) issue_valid_q <= 1'b0;
    else issue_valid_q <= issue_now;
  end

  always_ff @(posedge clk_i) begin
    if (issue_now) begin
      issue_cu_q <= cu_pick;
      issue_uop_q <= pick_uop;
      issue_replay_q <= take_replay;
      issue_seq_out_q <= take_replay ? rq_pick_seq : issue_seq_q[new_warp];
      if (take_replay) begin
        issue_warp_q <= rq_pick_warp;
        issue_pc_q   <= mem_pc_q[rq_pick_warp][rq_pick_slot];
        issue_mask_q <= rq_pick_mask;
        issue_fcsr_q <= fcsr_q[rq_pick_warp];
      end else begin
        issue_warp_q <= new_warp;
        issue_pc_q   <= new_entry.pc;
        issue_mask_q <= new_entry.mask;
        issue_fcsr_q <= fcsr_q[new_warp];
      end
    end
  end

  assign issue.valid = issue_valid_q;
  assign issue.cu = issue_cu_q;
  assign issue.warp = issue_warp_q;
  assign issue.uop = issue_uop_q;
  assign issue.pc = issue_pc_q;
  assign issue.mask = issue_mask_q;
  assign issue.replay = issue_replay_q;
  assign issue.seq = issue_seq_out_q;
  assign issue.fcsr = issue_fcsr_q;
  assign perf.issued = issue_valid_q;

  // STALL COUNTERS
  logic [WARPS-1:0] warp_busy;
  logic [WARPS-1:0] head_here;
  logic stall_sb_q;
  logic stall_empty_q;

  for (genvar l = 0; l < WARPS; l++) begin : g_busy
    assign warp_busy[l] = (inflight_q[l] != '0);
    assign head_here[l] = ibuf.head_valid[l];
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      stall_sb_q    <= 1'b0;
      stall_empty_q <= 1'b0;
    end else begin
      stall_sb_q <= !issue_now && !trap_now && (head_here != '0) && ((head_here & ~sb_held) == '0);
      stall_empty_q <= !issue_now && !trap_now && (head_here == '0) && (warp_busy != '0);
    end
  end

  assign perf.stall_scoreboard = stall_sb_q;
  assign perf.stall_empty = stall_empty_q;

  // TRAP REGISTER
  always_ff @(posedge clk_i) begin
    if (!rst_ni) trap_valid_q <= 1'b0;
    else trap_valid_q <= trap_now;
  end

  always_ff @(posedge clk_i) begin
    if (trap_now) begin
      trap_warp_q  <= new_warp;
      trap_mask_q  <= new_entry.mask;
      trap_pc_q    <= new_entry.pc;
      trap_cause_q <= trap_cause[new_warp];
    end
  end

  assign trap.valid = trap_valid_q;
  assign trap.warp = global_of(PARTITION, trap_warp_q);
  assign trap.mask = trap_mask_q;
  assign trap.pc = trap_pc_q;
  assign trap.cause = trap_cause_q;

  // IDLE
  for (genvar l = 0; l < WARPS; l++) begin : g_idle
    assign warp_idle_o[l] = (inflight_q[l] == '0) && !rq_pending[l];
  end

endmodule
