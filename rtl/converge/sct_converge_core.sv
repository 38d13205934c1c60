// Per-thread PCs and states, convergence barriers and group selection of one partition.
module sct_converge_core
  import sct_pkg::*;
#(
    parameter  int unsigned THREADS  = WARP_SIZE,
    parameter  int unsigned WARPS    = sct_cfg_pkg::WARPS_PER_PARTITION,
    parameter  int unsigned BARRIERS = NUM_CB,
    localparam int unsigned WIDX_W   = (WARPS > 1) ? $clog2(WARPS) : 1,
    localparam int unsigned COUNT_W  = $clog2(THREADS + 1),
    localparam int unsigned BAR_W    = $clog2(BARRIERS)
) (
    input logic clk_i,
    input logic rst_ni,

    // LAUNCH
    input logic                init_valid_i,
    input logic  [ WIDX_W-1:0] init_warp_i,
    input word_t               init_pc_i,
    input logic  [THREADS-1:0] init_mask_i,

    // CONTROL TRANSFERS
    input  logic                           branch_valid_i,
    output logic                           branch_ready_o,
    input  logic       [ WIDX_W-1:0]       branch_warp_i,
    input  ctrl_kind_e                     branch_kind_i,
    input  word_t                          branch_pc_i,
    // The group mask is held here; the transfer's copy is only checked by the bound checker.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic       [THREADS-1:0]       branch_mask_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [THREADS-1:0]       branch_taken_i,
    input  logic       [THREADS-1:0][31:0] branch_target_i,
    input  logic       [        3:0]       branch_barrier_i,

    // REDIRECT
    output logic                redirect_valid_o,
    output logic  [ WIDX_W-1:0] redirect_warp_o,
    output word_t               redirect_pc_o,
    output logic  [THREADS-1:0] redirect_mask_o,

    // DISPATCH
    output logic               exit_valid_o,
    output logic [ WIDX_W-1:0] exit_warp_o,
    output logic [COUNT_W-1:0] exit_count_o,
    output logic               finish_valid_o,
    output logic [ WIDX_W-1:0] finish_warp_o,
    output logic               bar_valid_o,
    output logic [ WIDX_W-1:0] bar_warp_o,
    output logic [COUNT_W-1:0] bar_count_o,
    input  logic [  WARPS-1:0] bar_release_i,

    input logic [15:0] yield_limit_i
);

  localparam int unsigned ROW_W = THREADS * 32;

  typedef logic [THREADS-1:0] mask_t;
  typedef logic [WIDX_W-1:0] widx_t;
  typedef logic [15:0] count_t;

  // What a resolved transfer does to its group.
  typedef enum logic [2:0] {
    FATE_CONTINUE = 3'd0,  // redirect the group
    FATE_READY    = 3'd1,
    FATE_YIELDED  = 3'd2,
    FATE_CB       = 3'd3,
    FATE_BAR      = 3'd4,
    FATE_EXITED   = 3'd5
  } fate_e;

  // WARP STATE
  mask_t launch_q[WARPS];
  mask_t group_q[WARPS];
  word_t group_pc_q[WARPS];
  mask_t ready_q[WARPS];
  mask_t cb_wait_q[WARPS];  // blocked at a convergence barrier
  mask_t bar_wait_q[WARPS];  // blocked at bar.sync
  mask_t yielded_q[WARPS];
  mask_t exited_q[WARPS];
  count_t backward_q[WARPS];  // taken backward transfers since the last yield
  mask_t [BARRIERS-1:0] part_q[WARPS];
  mask_t [BARRIERS-1:0] arrive_q[WARPS];

  logic [WARPS-1:0] redirect_pend_q;
  logic [WARPS-1:0] select_req_q;
  logic [WARPS-1:0] select_busy_q;
  logic [WARPS-1:0] select_stale_q;  // a release landed while the search ran

  mask_t launch_d[WARPS];
  mask_t group_d[WARPS];
  word_t group_pc_d[WARPS];
  mask_t ready_d[WARPS];
  mask_t cb_wait_d[WARPS];
  mask_t bar_wait_d[WARPS];
  mask_t yielded_d[WARPS];
  mask_t exited_d[WARPS];
  count_t backward_d[WARPS];
  mask_t [BARRIERS-1:0] part_d[WARPS];
  mask_t [BARRIERS-1:0] arrive_d[WARPS];

  logic [WARPS-1:0] redirect_pend_d;
  logic [WARPS-1:0] select_req_d;
  logic [WARPS-1:0] select_busy_d;
  logic [WARPS-1:0] select_stale_d;

  // TRANSFER REGISTER
  logic x_valid_q;
  widx_t x_warp_q;
  ctrl_kind_e x_kind_q;
  logic [THREADS-1:0][31:0] x_next_q;  // each lane's next PC
  mask_t x_back_q;  // lanes whose next PC is not above the transfer's PC
  logic [WARPS-1:0] x_onehot_q;  // x_warp_q decoded
  logic [BARRIERS-1:0] x_bar_onehot_q;
  mask_t x_group_q;  // the warp's group at acceptance
  word_t x_lead_pc_q;  // next PC of that group's lowest lane

  // Checks and masks of the warp's state, formed at acceptance
  logic x_uniform_q;
  count_t x_count_q;
  logic x_wait_release_q;
  logic x_finish_q;
  mask_t x_part_new_q;  // participation after cb.add
  mask_t x_arrive_new_q;  // arrival after a blocking cb.wait
  mask_t x_cb_arrived_q;  // blocked threads that arrived at the barrier
  mask_t x_exit_exited_q;
  mask_t x_unblock_q;  // threads freed by the exit's barrier check
  logic [BARRIERS-1:0] x_exit_release_q;

  // SEARCH PIPELINE
  logic p1_valid_q;
  widx_t p1_warp_q;
  mask_t p1_merge_q;  // lanes whose PC comes from the transfer register

  logic wb_valid_q;
  widx_t wb_warp_q;
  logic [ROW_W-1:0] wb_row_q;

  widx_t select_ptr_q;
  widx_t redirect_ptr_q;

  // REPORTS
  logic redirect_valid_q;
  widx_t redirect_warp_q;
  word_t redirect_pc_q;
  mask_t redirect_mask_q;
  logic exit_valid_q;
  widx_t exit_warp_q;
  logic [COUNT_W-1:0] exit_count_q;
  logic finish_valid_q;
  widx_t finish_warp_q;
  logic bar_valid_q;
  widx_t bar_warp_q;
  logic [COUNT_W-1:0] bar_count_q;

  function automatic logic [COUNT_W-1:0] popcount(input mask_t mask);
    logic [COUNT_W-1:0] sum;
    sum = '0;
    for (int unsigned lane = 0; lane < THREADS; lane++) begin
      sum = sum + COUNT_W'(mask[lane]);
    end
    return sum;
  endfunction

  // Round-robin pick: the first request at or above start, else the lowest one.
  function automatic widx_t pick_from(input logic [WARPS-1:0] req, input widx_t start);
    logic [WARPS-1:0] upper;
    widx_t pick;
    upper = '0;
    for (int unsigned w = 0; w < WARPS; w++) begin
      upper[w] = req[w] && (widx_t'(w) >= start);
    end
    pick = '0;
    for (int w = int'(WARPS) - 1; w >= 0; w--) begin
      if (req[w]) pick = widx_t'(w);
    end
    for (int w = int'(WARPS) - 1; w >= 0; w--) begin
      if (upper[w]) pick = widx_t'(w);
    end
    return pick;
  endfunction

  function automatic widx_t next_ptr(input widx_t pick);
    return (32'(pick) == WARPS - 1) ? '0 : pick + widx_t'(1);
  endfunction

  // ACCEPT
  logic x_accept;
  logic [THREADS-1:0][31:0] accept_next;
  word_t accept_fall;

  assign branch_ready_o = !x_valid_q;
  assign x_accept = branch_valid_i && branch_ready_o;
  assign accept_fall = branch_pc_i + 32'd4;

  always_comb begin
    for (int unsigned lane = 0; lane < THREADS; lane++) begin
      if ((branch_kind_i == CTRL_BRANCH || branch_kind_i == CTRL_JUMP) && branch_taken_i[lane]) begin
        accept_next[lane] = branch_target_i[lane];
      end else begin
        accept_next[lane] = accept_fall;
      end
    end
  end

  // RESOLVE
  widx_t xw;
  mask_t x_group;
  logic [WARPS-1:0] others_waiting;  // ready or yielded threads outside the group
  count_t limit_less_one;
  logic x_uniform;
  logic x_backward;
  count_t x_count_inc;
  count_t x_limit;
  logic x_limit_hit;
  logic x_finish;
  fate_e x_fate;
  logic x_job;
  logic x_kill;
  logic x_fire;
  logic x_effect;
  logic x_issue;
  mask_t x_merge;
  count_t x_count_new;

  assign xw = x_warp_q;
  assign x_group = x_group_q;
  assign x_uniform = x_uniform_q;
  assign x_backward = (x_back_q & x_group) != '0;
  assign x_finish = x_finish_q;

  // A saturated count still hits the limit.
  assign x_count_inc = (x_count_q == '1) ? x_count_q : x_count_q + count_t'(1);
  assign x_limit = (yield_limit_i == '0) ? count_t'(1) : yield_limit_i;
  assign limit_less_one = x_limit - count_t'(1);

  for (genvar w = 0; w < WARPS; w++) begin : g_warp_check
    assign others_waiting[w] = (ready_q[w] | yielded_q[w]) != '0;
  end

  assign x_limit_hit = x_backward && (x_count_q >= limit_less_one) &&
      ((others_waiting & x_onehot_q) != '0);

  always_comb begin
    x_fate = FATE_CONTINUE;
    x_count_new = x_count_q;
    unique case (x_kind_q)
      CTRL_BRANCH, CTRL_JUMP: begin
        if (x_limit_hit) begin
          x_fate = FATE_YIELDED;
          x_count_new = '0;
        end else begin
          x_fate = x_uniform ? FATE_CONTINUE : FATE_READY;
          if (x_backward) x_count_new = x_count_inc;
        end
      end
      CTRL_YIELD: begin
        x_fate = FATE_YIELDED;
        x_count_new = '0;
      end
      CTRL_EXIT: x_fate = FATE_EXITED;
      CTRL_CB_ADD: x_fate = FATE_CONTINUE;
      CTRL_CB_WAIT: x_fate = x_wait_release_q ? FATE_CONTINUE : FATE_CB;
      CTRL_BAR_SYNC: x_fate = FATE_BAR;
      default: x_fate = FATE_CONTINUE;
    endcase
  end

  // A search runs for every fate but continue; a finished warp has nothing left to search.
  assign x_merge = (x_fate inside {FATE_READY, FATE_YIELDED, FATE_CB, FATE_BAR}) ? x_group : '0;
  assign x_job = x_group != '0 && x_fate != FATE_CONTINUE && !(x_fate == FATE_EXITED && x_finish);
  assign x_kill = init_valid_i && x_onehot_q[init_warp_i];
  assign x_fire = x_valid_q && !x_kill && (!x_job || !wb_valid_q);

  // A transfer for a warp without a group cannot come from the ALU; it is dropped.
  assign x_effect = x_fire && x_group != '0;
  assign x_issue = x_fire && x_job;

  // RAM PORT
  logic queue_issue;
  widx_t queue_warp;
  logic ram_ce;
  logic ram_we;
  widx_t ram_addr;
  logic [ROW_W-1:0] ram_rdata;

  assign queue_warp = pick_from(select_req_q, select_ptr_q);
  assign queue_issue = !wb_valid_q && !(x_valid_q && x_job) && select_req_q != '0 &&
      !(init_valid_i && init_warp_i == queue_warp);

  assign ram_ce = wb_valid_q || x_issue || queue_issue;
  assign ram_we = wb_valid_q;
  assign ram_addr = wb_valid_q ? wb_warp_q : (x_issue ? xw : queue_warp);

  sct_ram_sp #(
      .DEPTH(WARPS),
      .WIDTH(ROW_W)
  ) u_pc_ram (
      .clk_i  (clk_i),
      .ce_i   (ram_ce),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(wb_row_q),
      .rdata_o(ram_rdata)
  );

  // MERGE AND CANDIDATES
  widx_t p1w;
  logic p1_live;
  logic [THREADS-1:0][31:0] p1_pc;
  mask_t p1_cand;
  logic p1_from_yield;

  assign p1w = p1_warp_q;
  assign p1_live = p1_valid_q && !(init_valid_i && init_warp_i == p1w);
  assign p1_from_yield = ready_q[p1w] == '0;
  assign p1_cand = p1_from_yield ? yielded_q[p1w] : ready_q[p1w];

  always_comb begin
    for (int unsigned lane = 0; lane < THREADS; lane++) begin
      p1_pc[lane] = p1_merge_q[lane] ? x_next_q[lane] : ram_rdata[lane*32+:32];
    end
  end

  // SELECTION
  logic  out_valid;
  widx_t out_warp;
  logic  out_from_yield;
  logic  out_found;
  word_t out_pc;
  mask_t out_mask;

  sct_converge_select #(
      .THREADS(THREADS),
      .WARPS  (WARPS)
  ) u_select (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .in_valid_i      (p1_live),
      .in_warp_i       (p1w),
      .in_from_yield_i (p1_from_yield),
      .in_cand_i       (p1_cand),
      .in_pc_i         (p1_pc),
      .kill_valid_i    (init_valid_i),
      .kill_warp_i     (init_warp_i),
      .out_valid_o     (out_valid),
      .out_warp_o      (out_warp),
      .out_from_yield_o(out_from_yield),
      .out_found_o     (out_found),
      .out_pc_o        (out_pc),
      .out_mask_o      (out_mask)
  );

  // REDIRECT PICK
  logic [WARPS-1:0] redirect_req;
  widx_t redirect_pick;

  always_comb begin
    redirect_req = redirect_pend_q;
    if (init_valid_i) redirect_req[init_warp_i] = 1'b0;
  end
  assign redirect_pick = pick_from(redirect_req, redirect_ptr_q);

  // CTA BARRIER RELEASE
  logic [WARPS-1:0] released;

  always_comb begin
    for (int unsigned w = 0; w < WARPS; w++) begin
      released[w] = bar_release_i[w] && bar_wait_q[w] != '0;
    end
  end

  // HELD GROUP
  // The transfer's group, and the next PC of its lowest lane, are taken at accept to keep the
  // group read off the resolve path. While the transfer waits, its warp's group can change only
  // by its own resolve or a launch, which discards it, because a search result lands only on an
  // empty group. A transfer accepted for a warp without a group is therefore dropped.
  mask_t x_group_d;
  mask_t x_lead_d;
  word_t x_lead_pc_d;
  mask_t x_back_d;
  logic  x_uniform_d;

  always_comb begin
    logic [THREADS-1:0] same;

    x_group_d = group_q[branch_warp_i];
    x_lead_d = x_group_d & (~x_group_d + mask_t'(1));
    x_lead_pc_d = '0;
    for (int unsigned lane = 0; lane < THREADS; lane++) begin
      if (x_lead_d[lane]) x_lead_pc_d = x_lead_pc_d | accept_next[lane];
    end
    for (int unsigned lane = 0; lane < THREADS; lane++) begin
      same[lane] = accept_next[lane] == x_lead_pc_d;
      x_back_d[lane] = accept_next[lane] <= branch_pc_i;
    end
    x_uniform_d = &(same | ~x_group_d);
  end

  // HELD WARP STATE
  // The exited and blocked masks, the barriers and the backward count of a warp also change only
  // by its own resolve or a launch, so the checks and masks of the resolve are formed from them
  // at accept. This keeps the warp index off the paths into the per-warp state.
  mask_t accept_exited;
  mask_t accept_cb_wait;
  mask_t accept_part;
  mask_t accept_arrive;
  mask_t accept_exit_exited;
  mask_t accept_unblock;
  logic [BARRIERS-1:0] accept_release;

  assign accept_exited = exited_q[branch_warp_i];
  assign accept_cb_wait = cb_wait_q[branch_warp_i];
  assign accept_part = part_q[branch_warp_i][BAR_W'(branch_barrier_i)];
  assign accept_arrive = arrive_q[branch_warp_i][BAR_W'(branch_barrier_i)];
  assign accept_exit_exited = accept_exited | x_group_d;

  always_comb begin
    accept_unblock = '0;
    for (int unsigned b = 0; b < BARRIERS; b++) begin
      accept_release[b] =
          (part_q[branch_warp_i][b] & ~accept_exit_exited & ~arrive_q[branch_warp_i][b]) == '0;
      if (accept_release[b])
        accept_unblock = accept_unblock | (arrive_q[branch_warp_i][b] & accept_cb_wait);
    end
  end

  // NEXT STATE
  always_comb begin
    mask_t cand;
    mask_t picked;

    cand   = '0;
    picked = '0;
    for (int unsigned w = 0; w < WARPS; w++) begin
      launch_d[w] = launch_q[w];
      group_d[w] = group_q[w];
      group_pc_d[w] = group_pc_q[w];
      ready_d[w] = ready_q[w];
      cb_wait_d[w] = cb_wait_q[w];
      bar_wait_d[w] = bar_wait_q[w];
      yielded_d[w] = yielded_q[w];
      exited_d[w] = exited_q[w];
      backward_d[w] = backward_q[w];
      part_d[w] = part_q[w];
      arrive_d[w] = arrive_q[w];
    end
    redirect_pend_d = redirect_pend_q;
    select_req_d = select_req_q;
    select_busy_d = select_busy_q;
    select_stale_d = select_stale_q;

    // Redirect sent
    if (redirect_req != '0) redirect_pend_d[redirect_pick] = 1'b0;

    // CTA barrier release
    for (int unsigned w = 0; w < WARPS; w++) begin
      if (released[w]) begin
        ready_d[w] = ready_d[w] | bar_wait_q[w];
        bar_wait_d[w] = '0;
        if (select_busy_q[w]) select_stale_d[w] = 1'b1;
        else if (group_q[w] == '0) select_req_d[w] = 1'b1;
      end
    end

    // Search issue
    if (queue_issue) begin
      select_req_d[queue_warp]   = 1'b0;
      select_busy_d[queue_warp]  = 1'b1;
      select_stale_d[queue_warp] = 1'b0;
    end

    // Resolved transfer
    for (int unsigned w = 0; w < WARPS; w++) begin
      if (x_effect && x_onehot_q[w]) begin
        backward_d[w] = x_count_new;
        unique case (x_fate)
          FATE_CONTINUE: begin
            group_pc_d[w] = x_lead_pc_q;
            for (int unsigned b = 0; b < BARRIERS; b++) begin
              if (x_bar_onehot_q[b] && x_kind_q == CTRL_CB_ADD) part_d[w][b] = x_part_new_q;
              if (x_bar_onehot_q[b] && x_kind_q == CTRL_CB_WAIT) begin
                part_d[w][b]   = '0;
                arrive_d[w][b] = '0;
              end
            end
            if (x_kind_q == CTRL_CB_WAIT) begin
              group_d[w]   = x_group | x_cb_arrived_q;
              cb_wait_d[w] = cb_wait_d[w] & ~x_cb_arrived_q;
            end
            redirect_pend_d[w] = 1'b1;
          end
          FATE_READY: ready_d[w] = ready_d[w] | x_group;
          FATE_YIELDED: yielded_d[w] = yielded_d[w] | x_group;
          FATE_CB: begin
            cb_wait_d[w] = cb_wait_d[w] | x_group;
            for (int unsigned b = 0; b < BARRIERS; b++) begin
              if (x_bar_onehot_q[b]) arrive_d[w][b] = x_arrive_new_q;
            end
          end
          FATE_BAR: bar_wait_d[w] = bar_wait_d[w] | x_group;
          FATE_EXITED: begin
            exited_d[w]  = x_exit_exited_q;
            ready_d[w]   = ready_d[w] | x_unblock_q;
            cb_wait_d[w] = cb_wait_d[w] & ~x_unblock_q;
            for (int unsigned b = 0; b < BARRIERS; b++) begin
              if (x_exit_release_q[b]) begin
                part_d[w][b]   = '0;
                arrive_d[w][b] = '0;
              end
            end
          end
          default: ;
        endcase
        if (x_fate != FATE_CONTINUE) group_d[w] = '0;
        if (x_issue) begin
          select_busy_d[w]  = 1'b1;
          select_stale_d[w] = 1'b0;
        end
      end
    end

    // Search result
    if (out_valid) begin
      select_busy_d[out_warp] = 1'b0;
      // A release in the result's own cycle also voids it, or an empty result would lose it.
      if (select_stale_q[out_warp] || released[out_warp]) begin
        select_req_d[out_warp] = 1'b1;
      end else begin
        cand   = ready_q[out_warp] | (out_from_yield ? yielded_q[out_warp] : '0);
        picked = out_mask & cand;
        if (out_found && picked != '0 && group_q[out_warp] == '0) begin
          group_d[out_warp] = picked;
          group_pc_d[out_warp] = out_pc;
          ready_d[out_warp] = (ready_d[out_warp] | cand) & ~picked;
          if (out_from_yield) yielded_d[out_warp] = '0;
          redirect_pend_d[out_warp] = 1'b1;
        end
      end
    end

    // Launch
    if (init_valid_i) begin
      launch_d[init_warp_i] = init_mask_i;
      group_d[init_warp_i] = init_mask_i;
      group_pc_d[init_warp_i] = init_pc_i;
      ready_d[init_warp_i] = '0;
      cb_wait_d[init_warp_i] = '0;
      bar_wait_d[init_warp_i] = '0;
      yielded_d[init_warp_i] = '0;
      exited_d[init_warp_i] = '0;
      backward_d[init_warp_i] = '0;
      part_d[init_warp_i] = '0;
      arrive_d[init_warp_i] = '0;
      redirect_pend_d[init_warp_i] = init_mask_i != '0;
      select_req_d[init_warp_i] = 1'b0;
      select_busy_d[init_warp_i] = 1'b0;
      select_stale_d[init_warp_i] = 1'b0;
    end
  end

  // STATE REGISTERS
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int unsigned w = 0; w < WARPS; w++) begin
        launch_q[w]   <= '0;
        group_q[w]    <= '0;
        group_pc_q[w] <= '0;
        ready_q[w]    <= '0;
        cb_wait_q[w]  <= '0;
        bar_wait_q[w] <= '0;
        yielded_q[w]  <= '0;
        exited_q[w]   <= '0;
        backward_q[w] <= '0;
        part_q[w]     <= '0;
        arrive_q[w]   <= '0;
      end
      redirect_pend_q <= '0;
      select_req_q    <= '0;
      select_busy_q   <= '0;
      select_stale_q  <= '0;
      select_ptr_q    <= '0;
      redirect_ptr_q  <= '0;
      x_valid_q       <= 1'b0;
      p1_valid_q      <= 1'b0;
      wb_valid_q      <= 1'b0;
    end else begin
      for (int unsigned w = 0; w < WARPS; w++) begin
        launch_q[w]   <= launch_d[w];
        group_q[w]    <= group_d[w];
        group_pc_q[w] <= group_pc_d[w];
        ready_q[w]    <= ready_d[w];
        cb_wait_q[w]  <= cb_wait_d[w];
        bar_wait_q[w] <= bar_wait_d[w];
        yielded_q[w]  <= yielded_d[w];
        exited_q[w]   <= exited_d[w];
        backward_q[w] <= backward_d[w];
        part_q[w]     <= part_d[w];
        arrive_q[w]   <= arrive_d[w];
      end
      redirect_pend_q <= redirect_pend_d;
      select_req_q    <= select_req_d;
      select_busy_q   <= select_busy_d;
      select_stale_q  <= select_stale_d;
      if (queue_issue) select_ptr_q <= next_ptr(queue_warp);
      if (redirect_req != '0) redirect_ptr_q <= next_ptr(redirect_pick);

      if (x_accept) x_valid_q <= !(init_valid_i && init_warp_i == branch_warp_i);
      else if (x_fire || x_kill) x_valid_q <= 1'b0;

      p1_valid_q <= (x_issue || queue_issue) &&
          !(init_valid_i && init_warp_i == (x_issue ? xw : queue_warp));
      wb_valid_q <= p1_valid_q && p1_merge_q != '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (x_accept) begin
      x_warp_q <= branch_warp_i;
      x_kind_q <= branch_kind_i;
      x_next_q <= accept_next;
      x_onehot_q <= WARPS'(1) << branch_warp_i;
      x_bar_onehot_q <= BARRIERS'(1) << BAR_W'(branch_barrier_i);
      x_group_q <= x_group_d;
      x_lead_pc_q <= x_lead_pc_d;
      x_uniform_q <= x_uniform_d;
      x_back_q <= x_back_d;
      x_count_q <= backward_q[branch_warp_i];
      x_wait_release_q <= (accept_part & ~accept_exited & ~(accept_arrive | x_group_d)) == '0;
      x_finish_q <= accept_exit_exited == launch_q[branch_warp_i];
      x_part_new_q <= accept_part | x_group_d;
      x_arrive_new_q <= accept_arrive | x_group_d;
      x_cb_arrived_q <= accept_arrive & accept_cb_wait;
      x_exit_exited_q <= accept_exit_exited;
      x_unblock_q <= accept_unblock;
      x_exit_release_q <= accept_release;
    end
    if (x_issue || queue_issue) begin
      p1_warp_q  <= x_issue ? xw : queue_warp;
      p1_merge_q <= x_issue ? x_merge : '0;
    end
    if (p1_valid_q && p1_merge_q != '0) begin
      wb_warp_q <= p1w;
      for (int unsigned lane = 0; lane < THREADS; lane++) begin
        wb_row_q[lane*32+:32] <= p1_pc[lane];
      end
    end
  end

  // OUTPUT REGISTERS
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      redirect_valid_q <= 1'b0;
      exit_valid_q     <= 1'b0;
      finish_valid_q   <= 1'b0;
      bar_valid_q      <= 1'b0;
    end else begin
      redirect_valid_q <= redirect_req != '0;
      exit_valid_q     <= x_effect && x_fate == FATE_EXITED;
      finish_valid_q   <= x_effect && x_fate == FATE_EXITED && x_finish;
      bar_valid_q      <= x_effect && x_fate == FATE_BAR;
    end
  end

  always_ff @(posedge clk_i) begin
    redirect_warp_q <= redirect_pick;
    redirect_pc_q   <= group_pc_q[redirect_pick];
    redirect_mask_q <= group_q[redirect_pick];
    exit_warp_q     <= xw;
    exit_count_q    <= popcount(x_group);
    finish_warp_q   <= xw;
    bar_warp_q      <= xw;
    bar_count_q     <= popcount(x_group);
  end

  assign redirect_valid_o = redirect_valid_q;
  assign redirect_warp_o  = redirect_warp_q;
  assign redirect_pc_o    = redirect_pc_q;
  assign redirect_mask_o  = redirect_mask_q;
  assign exit_valid_o     = exit_valid_q;
  assign exit_warp_o      = exit_warp_q;
  assign exit_count_o     = exit_count_q;
  assign finish_valid_o   = finish_valid_q;
  assign finish_warp_o    = finish_warp_q;
  assign bar_valid_o      = bar_valid_q;
  assign bar_warp_o       = bar_warp_q;
  assign bar_count_o      = bar_count_q;

endmodule
