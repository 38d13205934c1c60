// CTA launch, resource allocation, barriers, traps and completion reports.
module sct_dispatch
  import sct_cfg_pkg::*;
  import sct_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic    launch_valid_i,
    output logic    launch_ready_o,
    input  launch_t launch_i,

    output logic  done_valid_o,
    input  logic  done_ready_i,
    output done_t done_o,

    input logic [NUM_WARPS-1:0] warp_idle_i,  // partition-major

    sct_warp_ctl_if.dispatch warp_ctl,
    sct_ctx_if.provider      ctx,
    sct_cta_if.dispatch      cta       [NUM_PARTITIONS],
    sct_trap_if.dispatch     trap_sched[NUM_PARTITIONS],
    sct_trap_if.dispatch     trap_alu  [NUM_PARTITIONS],
    sct_trap_if.dispatch     trap_mma  [NUM_PARTITIONS],
    sct_trap_if.dispatch     trap_lsu,
    sct_ctrl_if.dispatch     ctrl,
    sct_status_if.dispatch   status
);

  localparam int unsigned NUM_CTAS = NUM_CTA_SLOTS;
  localparam int unsigned WARP_CNT_W = $clog2(NUM_WARPS + 1);
  localparam int unsigned SMEM_IDX_W = (SMEM_GRANULES > 1) ? $clog2(SMEM_GRANULES) : 1;
  localparam int unsigned THREAD_W = 11;
  localparam int unsigned NUM_TRAP_SRC = 3 * NUM_PARTITIONS + 1;
  localparam int unsigned DONE_DEPTH = 4;
  localparam int unsigned DONE_PTR_W = $clog2(DONE_DEPTH);
  localparam int unsigned IDLE_DELAY = 3;
  localparam int unsigned ABORT_SETTLE = 3;

  typedef logic [CTA_SLOT_W-1:0] cta_slot_t;
  typedef logic [GRANULE_W-1:0] granule_t;
  typedef logic [WARP_CNT_W-1:0] warp_cnt_t;
  typedef logic [THREAD_W-1:0] thread_cnt_t;

  // RESOURCE STATE
  logic [NUM_CTAS-1:0] cta_free_q;
  logic [NUM_WARPS-1:0] warp_free_q;
  logic [SMEM_GRANULES-1:0] smem_free_q;
  logic [REG_GRANULES-1:0] gran_free_q[NUM_PARTITIONS];
  cta_slot_t smem_owner_q[SMEM_GRANULES];
  cta_slot_t gran_owner_q[NUM_PARTITIONS][REG_GRANULES];

  // WARP STATE
  logic [NUM_WARPS-1:0] warp_live_q;  // initialized and not yet freed
  cta_slot_t warp_cta_q[NUM_WARPS];
  logic [NUM_WARPS-1:0] abort_q;

  // Context, one array per field, so that no array passes the 4,096-bit limit of flop arrays.
  word_t ctx_cta_q[NUM_WARPS];
  logic [10:0] ctx_threads_q[NUM_WARPS];
  logic [4:0] ctx_order_q[NUM_WARPS];
  word_t ctx_param_q[NUM_WARPS];
  logic [SMEM_ADDR_W-1:0] ctx_smem_base_q[NUM_WARPS];
  logic [SMEM_ADDR_W-1:0] ctx_smem_bytes_q[NUM_WARPS];
  logic [6:0] ctx_regs_q[NUM_WARPS];
  granule_t ctx_reg_base_q[NUM_WARPS];
  lane_mask_t ctx_mask_q[NUM_WARPS];

  // CTA STATE
  logic [NUM_CTAS-1:0] cta_live_q;  // every warp initialized
  word_t cta_index_q[NUM_CTAS];
  warp_cnt_t cta_warps_q[NUM_CTAS];
  warp_cnt_t cta_finished_q[NUM_CTAS];
  thread_cnt_t cta_threads_q[NUM_CTAS];  // not yet exited
  thread_cnt_t bar_arrived_q[NUM_CTAS];
  logic [NUM_CTAS-1:0] trapped_q;
  done_t trap_info_q[NUM_CTAS];
  logic [1:0] abort_age_q[NUM_CTAS];

  // IDLE BY CORE-WIDE SLOT
  logic [NUM_WARPS-1:0] idle;
  logic [NUM_WARPS-1:0] idle_d_q[IDLE_DELAY];
  logic [NUM_WARPS-1:0] idle_stable;

  for (genvar w = 0; w < NUM_WARPS; w++) begin : g_idle
    assign idle[w] = warp_idle_i[int'(part_of(
        warp_id_t'(w)
    ))*WARPS_PER_PARTITION+int'(local_of(
        warp_id_t'(w)
    ))];
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int d = 0; d < IDLE_DELAY; d++) idle_d_q[d] <= '0;
    end else begin
      idle_d_q[0] <= idle;
      for (int d = 1; d < IDLE_DELAY; d++) idle_d_q[d] <= idle_d_q[d-1];
    end
  end

  // Idle must hold for a few cycles so that a trap reported with the last retirement is seen.
  // Only registered samples are used, which keeps the scheduler's idle outputs off the free path.
  always_comb begin
    idle_stable = '1;
    for (int d = 0; d < IDLE_DELAY; d++) idle_stable &= idle_d_q[d];
  end

  // DONE QUEUE
  done_t done_fifo_q[DONE_DEPTH];
  logic [DONE_PTR_W-1:0] done_head_q;
  logic [DONE_PTR_W-1:0] done_tail_q;
  logic [DONE_PTR_W:0] done_count_q;
  logic done_push;
  done_t done_push_data;
  logic done_pop;
  logic done_full;

  assign done_full = (done_count_q == (DONE_PTR_W + 1)'(DONE_DEPTH));
  assign done_pop = done_valid_o && done_ready_i;
  // gated by reset so that nothing is offered before the first clock edge in reset
  assign done_valid_o = rst_ni && (done_count_q != '0);
  assign done_o = done_fifo_q[done_head_q];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      done_head_q  <= '0;
      done_tail_q  <= '0;
      done_count_q <= '0;
    end else begin
      if (done_push) done_tail_q <= done_tail_q + 1'b1;
      if (done_pop) done_head_q <= done_head_q + 1'b1;
      done_count_q <= done_count_q + (DONE_PTR_W + 1)'(done_push) - (DONE_PTR_W + 1)'(done_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (done_push) done_fifo_q[done_tail_q] <= done_push_data;
  end

  // COMPLETION
  logic [NUM_CTAS-1:0] cta_all_idle;
  logic [NUM_CTAS-1:0] cta_ready;
  logic free_valid;
  cta_slot_t free_cta;

  always_comb begin
    for (int c = 0; c < NUM_CTAS; c++) begin
      cta_all_idle[c] = 1'b1;
      for (int w = 0; w < NUM_WARPS; w++) begin
        if (warp_live_q[w] && warp_cta_q[w] == cta_slot_t'(c) && !idle_stable[w]) begin
          cta_all_idle[c] = 1'b0;
        end
      end
      cta_ready[c] = cta_live_q[c] && cta_all_idle[c] &&
          (trapped_q[c] ? (abort_age_q[c] == 2'(ABORT_SETTLE)) :
                          (cta_finished_q[c] == cta_warps_q[c]));
    end
  end

  always_comb begin
    free_cta = '0;
    for (int c = NUM_CTAS - 1; c >= 0; c--) begin
      if (cta_ready[c]) free_cta = cta_slot_t'(c);
    end
  end

  assign free_valid = (|cta_ready) && !done_full;

  // LAUNCH
  logic gate_open;
  logic reject;
  logic launch_invalid;
  logic commit;
  launch_t desc;
  warp_cnt_t desc_warps;
  cta_slot_t new_cta;
  logic [SMEM_IDX_W-1:0] smem_base;
  logic [SMEM_GRANULES-1:0] smem_take;
  logic [NUM_WARPS-1:0] take_warp;
  logic [REG_GRANULES-1:0] take_gran[NUM_PARTITIONS];
  logic init_valid;
  warp_id_t init_slot;
  logic [NUM_WARPS-1:0] init_onehot;
  logic [4:0] init_order;
  logic init_last;
  lane_mask_t init_mask;
  granule_t init_base;

  assign gate_open = ctrl.enable && !ctrl.icache_busy;
  assign launch_ready_o = rst_ni && (reject || commit);

  sct_dispatch_alloc u_alloc (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .launch_valid_i(launch_valid_i),
      .launch_i      (launch_i),
      .gate_open_i   (gate_open),
      .report_room_i (!free_valid && !done_full),
      .free_valid_i  (free_valid),
      .cta_free_i    (cta_free_q),
      .warp_free_i   (warp_free_q),
      .smem_free_i   (smem_free_q),
      .gran_free_i   (gran_free_q),
      .reject_o      (reject),
      .invalid_o     (launch_invalid),
      .commit_o      (commit),
      .desc_o        (desc),
      .desc_warps_o  (desc_warps),
      .new_cta_o     (new_cta),
      .smem_base_o   (smem_base),
      .smem_take_o   (smem_take),
      .take_warp_o   (take_warp),
      .take_gran_o   (take_gran),
      .init_valid_o  (init_valid),
      .init_slot_o   (init_slot),
      .init_onehot_o (init_onehot),
      .init_order_o  (init_order),
      .init_last_o   (init_last),
      .init_mask_o   (init_mask),
      .init_base_o   (init_base)
  );

  // WARP INIT
  assign warp_ctl.init_valid = init_valid;
  assign warp_ctl.init_warp = init_slot;
  assign warp_ctl.init_onehot = init_onehot;
  assign warp_ctl.init_pc = desc.pc;
  assign warp_ctl.init_mask = init_mask;
  assign warp_ctl.init_regs = desc.regs;
  assign warp_ctl.init_reg_base = init_base;
  assign warp_ctl.abort = abort_q;

  always_ff @(posedge clk_i) begin
    if (init_valid) begin
      ctx_cta_q[init_slot] <= desc.cta;
      ctx_threads_q[init_slot] <= desc.threads;
      ctx_order_q[init_slot] <= init_order;
      ctx_param_q[init_slot] <= desc.param;
      ctx_smem_base_q[init_slot] <= SMEM_ADDR_W'(smem_base) << 10;
      ctx_smem_bytes_q[init_slot] <= SMEM_ADDR_W'(desc.smem_bytes);
      ctx_regs_q[init_slot] <= desc.regs;
      ctx_reg_base_q[init_slot] <= init_base;
      ctx_mask_q[init_slot] <= init_mask;
      warp_cta_q[init_slot] <= new_cta;
    end
  end

  for (genvar w = 0; w < NUM_WARPS; w++) begin : g_ctx
    assign ctx.ctx[w] = '{
            cta: ctx_cta_q[w],
            cta_threads: ctx_threads_q[w],
            warp_in_cta: ctx_order_q[w],
            param: ctx_param_q[w],
            smem_base: ctx_smem_base_q[w],
            smem_bytes: ctx_smem_bytes_q[w],
            regs: ctx_regs_q[w],
            reg_base: ctx_reg_base_q[w],
            cta_slot: warp_cta_q[w],
            launch_mask: ctx_mask_q[w]
        };
  end

  // TRAP INTAKE
  logic [NUM_TRAP_SRC-1:0] trap_in_valid;
  warp_id_t trap_in_warp[NUM_TRAP_SRC];
  done_t trap_in_info[NUM_TRAP_SRC];
  logic [NUM_TRAP_SRC-1:0] trap_valid_q;
  warp_id_t trap_warp_q[NUM_TRAP_SRC];
  done_t trap_info_in_q[NUM_TRAP_SRC];

  for (genvar p = 0; p < NUM_PARTITIONS; p++) begin : g_trap_src
    assign trap_in_valid[3*p] = trap_sched[p].valid;
    assign trap_in_warp[3*p] = trap_sched[p].warp;
    assign trap_in_info[3*p] = '{
            cta: '0,
            status: DONE_TRAP,
            warp: '0,
            mask: trap_sched[p].mask,
            pc: trap_sched[p].pc,
            cause: trap_sched[p].cause
        };
    assign trap_in_valid[3*p+1] = trap_alu[p].valid;
    assign trap_in_warp[3*p+1] = trap_alu[p].warp;
    assign trap_in_info[3*p+1] = '{
            cta: '0,
            status: DONE_TRAP,
            warp: '0,
            mask: trap_alu[p].mask,
            pc: trap_alu[p].pc,
            cause: trap_alu[p].cause
        };
    assign trap_in_valid[3*p+2] = trap_mma[p].valid;
    assign trap_in_warp[3*p+2] = trap_mma[p].warp;
    assign trap_in_info[3*p+2] = '{
            cta: '0,
            status: DONE_TRAP,
            warp: '0,
            mask: trap_mma[p].mask,
            pc: trap_mma[p].pc,
            cause: trap_mma[p].cause
        };
  end

  assign trap_in_valid[NUM_TRAP_SRC-1] = trap_lsu.valid;
  assign trap_in_warp[NUM_TRAP_SRC-1] = trap_lsu.warp;
  assign trap_in_info[NUM_TRAP_SRC-1] = '{
          cta: '0,
          status: DONE_TRAP,
          warp: '0,
          mask: trap_lsu.mask,
          pc: trap_lsu.pc,
          cause: trap_lsu.cause
      };

  always_ff @(posedge clk_i) begin
    if (!rst_ni) trap_valid_q <= '0;
    else trap_valid_q <= trap_in_valid;
  end

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < NUM_TRAP_SRC; s++) begin
      trap_warp_q[s] <= trap_in_warp[s];
      trap_info_in_q[s] <= trap_in_info[s];
    end
  end

  // The lowest warp index within a CTA wins, and the lowest source between equal warps.
  logic [NUM_TRAP_SRC-1:0] trap_live;
  cta_slot_t trap_cta[NUM_TRAP_SRC];
  logic [4:0] trap_order[NUM_TRAP_SRC];
  logic [NUM_TRAP_SRC-1:0] trap_wins;

  always_comb begin
    for (int s = 0; s < NUM_TRAP_SRC; s++) begin
      trap_cta[s]   = warp_cta_q[trap_warp_q[s]];
      trap_order[s] = ctx_order_q[trap_warp_q[s]];
      trap_live[s]  = trap_valid_q[s] && warp_live_q[trap_warp_q[s]] && !trapped_q[trap_cta[s]];
    end
    for (int s = 0; s < NUM_TRAP_SRC; s++) begin
      trap_wins[s] = trap_live[s];
      for (int o = 0; o < NUM_TRAP_SRC; o++) begin
        if (o != s && trap_live[o] && trap_cta[o] == trap_cta[s] &&
            (trap_order[o] < trap_order[s] || (trap_order[o] == trap_order[s] && o < s))) begin
          trap_wins[s] = 1'b0;
        end
      end
    end
  end

  // BARRIERS, EXITS AND FINISHED WARPS
  logic [NUM_PARTITIONS-1:0] bar_in;
  logic [NUM_PARTITIONS-1:0] exit_in;
  logic [NUM_PARTITIONS-1:0] finish_in;
  cta_slot_t bar_cta[NUM_PARTITIONS];
  cta_slot_t exit_cta[NUM_PARTITIONS];
  cta_slot_t finish_cta[NUM_PARTITIONS];
  logic [5:0] bar_in_count[NUM_PARTITIONS];
  logic [5:0] exit_in_count[NUM_PARTITIONS];

  for (genvar p = 0; p < NUM_PARTITIONS; p++) begin : g_cta_in
    assign bar_in[p] = cta[p].bar_valid;
    assign exit_in[p] = cta[p].exit_valid;
    assign finish_in[p] = cta[p].finish_valid;
    assign bar_cta[p] = warp_cta_q[global_of(p, cta[p].bar_warp)];
    assign exit_cta[p] = warp_cta_q[global_of(p, cta[p].exit_warp)];
    assign finish_cta[p] = warp_cta_q[global_of(p, cta[p].finish_warp)];
    assign bar_in_count[p] = cta[p].bar_count;
    assign exit_in_count[p] = cta[p].exit_count;
  end

  thread_cnt_t threads_next[NUM_CTAS];
  thread_cnt_t arrived_next[NUM_CTAS];
  warp_cnt_t finished_next[NUM_CTAS];
  logic [NUM_CTAS-1:0] bar_done;

  always_comb begin
    for (int c = 0; c < NUM_CTAS; c++) begin
      threads_next[c]  = cta_threads_q[c];
      arrived_next[c]  = bar_arrived_q[c];
      finished_next[c] = cta_finished_q[c];
      for (int p = 0; p < NUM_PARTITIONS; p++) begin
        if (exit_in[p] && exit_cta[p] == cta_slot_t'(c)) begin
          threads_next[c] -= THREAD_W'(exit_in_count[p]);
        end
        if (bar_in[p] && bar_cta[p] == cta_slot_t'(c)) begin
          arrived_next[c] += THREAD_W'(bar_in_count[p]);
        end
        if (finish_in[p] && finish_cta[p] == cta_slot_t'(c)) finished_next[c] += 1'b1;
      end
      bar_done[c] = cta_live_q[c] && (arrived_next[c] != '0) && (arrived_next[c] == threads_next[c]);
    end
  end

  logic [NUM_WARPS-1:0] bar_release_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      bar_release_q <= '0;
    end else begin
      for (int w = 0; w < NUM_WARPS; w++) begin
        bar_release_q[w] <= warp_live_q[w] && bar_done[warp_cta_q[w]];
      end
    end
  end

  for (genvar p = 0; p < NUM_PARTITIONS; p++) begin : g_release
    for (genvar l = 0; l < WARPS_PER_PARTITION; l++) begin : g_local
      assign cta[p].bar_release[l] = bar_release_q[l*NUM_PARTITIONS+p];
    end
  end

  // CTA TABLE
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cta_live_q <= '0;
      trapped_q  <= '0;
      for (int c = 0; c < NUM_CTAS; c++) abort_age_q[c] <= '0;
    end else begin
      for (int c = 0; c < NUM_CTAS; c++) begin
        if (trapped_q[c] && abort_age_q[c] != 2'(ABORT_SETTLE))
          abort_age_q[c] <= abort_age_q[c] + 1'b1;
      end
      for (int s = 0; s < NUM_TRAP_SRC; s++) begin
        if (trap_wins[s]) begin
          trapped_q[trap_cta[s]]   <= 1'b1;
          abort_age_q[trap_cta[s]] <= '0;
        end
      end
      if (init_valid && init_last) cta_live_q[new_cta] <= 1'b1;
      if (commit) trapped_q[new_cta] <= 1'b0;
      if (free_valid) begin
        cta_live_q[free_cta] <= 1'b0;
        trapped_q[free_cta]  <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < NUM_CTAS; c++) begin
      cta_threads_q[c]  <= threads_next[c];
      bar_arrived_q[c]  <= bar_done[c] ? '0 : arrived_next[c];
      cta_finished_q[c] <= finished_next[c];
    end
    for (int s = 0; s < NUM_TRAP_SRC; s++) begin
      if (trap_wins[s]) begin
        trap_info_q[trap_cta[s]] <= trap_info_in_q[s];
        trap_info_q[trap_cta[s]].warp <= trap_order[s];
      end
    end
    if (commit) begin
      cta_index_q[new_cta] <= desc.cta;
      cta_warps_q[new_cta] <= desc_warps;
      cta_finished_q[new_cta] <= '0;
      cta_threads_q[new_cta] <= desc.threads;
      bar_arrived_q[new_cta] <= '0;
    end
  end

  // WARP TABLE
  logic [NUM_CTAS-1:0] trap_new;

  always_comb begin
    trap_new = '0;
    for (int s = 0; s < NUM_TRAP_SRC; s++) begin
      if (trap_wins[s]) trap_new[trap_cta[s]] = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      warp_live_q <= '0;
      abort_q <= '0;
    end else begin
      for (int w = 0; w < NUM_WARPS; w++) begin
        if (warp_live_q[w] && trap_new[warp_cta_q[w]]) abort_q[w] <= 1'b1;
        if (free_valid && warp_live_q[w] && warp_cta_q[w] == free_cta) warp_live_q[w] <= 1'b0;
      end
      if (init_valid) begin
        warp_live_q[init_slot] <= 1'b1;
        abort_q[init_slot] <= trapped_q[new_cta] || trap_new[new_cta];
      end
    end
  end

  // RESOURCE BITMAPS
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cta_free_q  <= '1;
      warp_free_q <= '1;
      smem_free_q <= '1;
      for (int p = 0; p < NUM_PARTITIONS; p++) gran_free_q[p] <= '1;
    end else begin
      if (commit) begin
        cta_free_q[new_cta] <= 1'b0;
        warp_free_q <= warp_free_q & ~take_warp;
        smem_free_q <= smem_free_q & ~smem_take;
        for (int p = 0; p < NUM_PARTITIONS; p++) gran_free_q[p] <= gran_free_q[p] & ~take_gran[p];
      end
      if (free_valid) begin
        cta_free_q[free_cta] <= 1'b1;
        for (int w = 0; w < NUM_WARPS; w++) begin
          if (warp_live_q[w] && warp_cta_q[w] == free_cta) warp_free_q[w] <= 1'b1;
        end
        for (int g = 0; g < SMEM_GRANULES; g++) begin
          if (!smem_free_q[g] && smem_owner_q[g] == free_cta) smem_free_q[g] <= 1'b1;
        end
        for (int p = 0; p < NUM_PARTITIONS; p++) begin
          for (int g = 0; g < REG_GRANULES; g++) begin
            if (!gran_free_q[p][g] && gran_owner_q[p][g] == free_cta) gran_free_q[p][g] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (commit) begin
      for (int g = 0; g < SMEM_GRANULES; g++) begin
        if (smem_take[g]) smem_owner_q[g] <= new_cta;
      end
      for (int p = 0; p < NUM_PARTITIONS; p++) begin
        for (int g = 0; g < REG_GRANULES; g++) begin
          if (take_gran[p][g]) gran_owner_q[p][g] <= new_cta;
        end
      end
    end
  end

  // REPORTS
  always_comb begin
    done_push = free_valid || reject;
    done_push_data = '0;
    if (free_valid) begin
      done_push_data.cta = cta_index_q[free_cta];
      done_push_data.status = DONE_OK;
      if (trapped_q[free_cta]) done_push_data = trap_info_q[free_cta];
      done_push_data.cta = cta_index_q[free_cta];
    end else begin
      done_push_data.cta = launch_i.cta;
      done_push_data.status = DONE_REJECT;
      done_push_data.cause = launch_invalid ? CAUSE_LAUNCH_INVALID : CAUSE_LAUNCH_NO_FIT;
    end
  end

  // STATUS
  logic [4:0] resident_ctas_q;
  logic [5:0] resident_warps_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      resident_ctas_q  <= '0;
      resident_warps_q <= '0;
    end else begin
      resident_ctas_q <= resident_ctas_q + 5'(commit) - 5'(free_valid);
      resident_warps_q <= resident_warps_q + (commit ? 6'(desc_warps) : 6'd0) -
          (free_valid ? 6'(cta_warps_q[free_cta]) : 6'd0);
    end
  end

  assign status.resident_ctas = resident_ctas_q;
  assign status.resident_warps = resident_warps_q;
  assign status.idle = (resident_ctas_q == '0) && !done_valid_o;
  assign status.trap_valid = done_pop && (done_o.status == DONE_TRAP);
  assign status.trap = done_o;

endmodule
