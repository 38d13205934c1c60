// Random and directed control-transfer streams against a thread-level model of the convergence rules.
module tb_converge;
  import sct_cfg_pkg::*;
  import sct_pkg::*;

  localparam int unsigned WARPS = WARPS_PER_PARTITION;
  localparam int unsigned LANES = WARP_SIZE;
  localparam int unsigned CTA_WARPS = (WARPS >= 4) ? WARPS / 2 : 1;
  localparam int unsigned CTAS = WARPS / CTA_WARPS;
  localparam int unsigned REDIRECT_TIMEOUT = 400;
  localparam int unsigned IDLE_LIMIT = 40;  // cycles a CTA sits with nothing to run
  localparam int unsigned LONG_ITERS = 100;
  localparam logic [31:0] REGION = 32'h0000_1000;

  typedef enum int {
    PROG_RANDOM,
    PROG_SPIN,
    PROG_INNER,
    PROG_LONG,
    PROG_CBADD
  } prog_e;

  typedef enum logic [2:0] {
    T_OFF,
    T_RUN,
    T_READY,
    T_CB,
    T_BAR,
    T_YIELD,
    T_EXIT
  } tstate_e;

  // CLOCK, RESET, DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  sct_warp_ctl_if warp_ctl ();
  sct_branch_if branch ();
  sct_redirect_if redirect ();
  sct_cta_if cta ();
  sct_ctrl_if ctrl ();

  sct_converge #(
      .PARTITION(0)
  ) u_dut (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .warp_ctl(warp_ctl),
      .branch  (branch),
      .redirect(redirect),
      .cta     (cta),
      .ctrl    (ctrl)
  );

  // PHASE SETTINGS
  prog_e prog;
  int unsigned limit_field;
  int unsigned limit_eff;
  logic [31:0] rng;
  bit active;
  bit trace;
  int unsigned errors;
  int unsigned phase_cycles;

  // Coverage of the interesting outcomes, printed at the end.
  int unsigned n_redirects;
  int unsigned n_divergent;
  int unsigned n_limit_yields;
  int unsigned n_yields;
  int unsigned n_cb_release;
  int unsigned n_cb_block;
  int unsigned n_exit_release;
  int unsigned n_bar;
  int unsigned n_bar_release;
  int unsigned n_from_yield;
  int unsigned n_finish;
  int unsigned n_stuck;

  // THREAD MODEL
  tstate_e tstate[WARPS][LANES];
  logic [31:0] tpc[WARPS][LANES];
  logic [31:0] part[WARPS][NUM_CB];
  logic [31:0] arrive[WARPS][NUM_CB];
  int unsigned bcount[WARPS];
  logic [31:0] launch_mask[WARPS];

  bit exp_valid[WARPS];
  logic [31:0] exp_pc[WARPS];
  logic [31:0] exp_mask[WARPS];
  int unsigned exp_age[WARPS];
  int unsigned exit_q[$];
  int unsigned bar_q[$];
  int unsigned finish_q[$];

  // FETCH, ALU AND DISPATCH SIDE
  bit running[WARPS];
  logic [31:0] run_pc[WARPS];
  logic [31:0] run_mask[WARPS];
  int unsigned run_delay[WARPS];
  int unsigned xfers[WARPS];
  bit pend_release[WARPS];
  bit finished[WARPS];
  int cta_live[CTAS];
  int cta_arrived[CTAS];
  int unsigned relaunch_delay[CTAS];
  int unsigned quiet_cycles[CTAS];
  int unsigned launch_q[$];

  // PROGRAM STATE
  bit lock_held[WARPS];
  int unsigned entered[WARPS][LANES];
  int unsigned iters[WARPS][LANES];

  function automatic logic [31:0] rand32();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 17);
    rng = rng ^ (rng << 5);
    return rng;
  endfunction

  function automatic int unsigned below(int unsigned n);
    return rand32() % n;
  endfunction

  function automatic int unsigned ones(logic [31:0] mask);
    int unsigned n = 0;
    for (int t = 0; t < LANES; t++) n += mask[t];
    return n;
  endfunction

  function automatic int unsigned cta_of(int unsigned w);
    return (prog == PROG_RANDOM) ? w / CTA_WARPS : 0;
  endfunction

  function automatic logic [31:0] state_mask(int unsigned w, tstate_e s);
    logic [31:0] m = '0;
    for (int t = 0; t < LANES; t++) m[t] = tstate[w][t] == s;
    return m;
  endfunction

  function automatic void fail(string msg);
    errors++;
    $error("%s", msg);
  endfunction

  // MODEL RULES
  function automatic void expect_redirect(int unsigned w, logic [31:0] pc, logic [31:0] mask);
    if (exp_valid[w]) fail($sformatf("model: second redirect expected for warp %0d", w));
    exp_valid[w] = 1'b1;
    exp_pc[w] = pc;
    exp_mask[w] = mask;
    exp_age[w] = 0;
  endfunction

  function automatic void model_select(int unsigned w);
    bit any;
    logic [31:0] best;
    logic [31:0] mask;
    any = 1'b0;
    for (int t = 0; t < LANES; t++) any |= tstate[w][t] == T_READY;
    if (!any) begin
      for (int t = 0; t < LANES; t++) begin
        if (tstate[w][t] == T_YIELD) begin
          tstate[w][t] = T_READY;
          any = 1'b1;
        end
      end
      if (any) n_from_yield++;
    end
    if (!any) return;
    best = '1;
    for (int t = 0; t < LANES; t++) begin
      if (tstate[w][t] == T_READY && tpc[w][t] <= best) best = tpc[w][t];
    end
    mask = '0;
    for (int t = 0; t < LANES; t++) begin
      if (tstate[w][t] == T_READY && tpc[w][t] == best) begin
        tstate[w][t] = T_RUN;
        mask[t] = 1'b1;
      end
    end
    expect_redirect(w, best, mask);
  endfunction

  function automatic void model_launch(int unsigned w, logic [31:0] pc, logic [31:0] mask);
    for (int t = 0; t < LANES; t++) begin
      tstate[w][t] = mask[t] ? T_RUN : T_OFF;
      tpc[w][t] = pc;
      entered[w][t] = 0;
      iters[w][t] = 0;
    end
    for (int b = 0; b < NUM_CB; b++) begin
      part[w][b]   = '0;
      arrive[w][b] = '0;
    end
    bcount[w] = 0;
    launch_mask[w] = mask;
    exp_valid[w] = 1'b0;
    lock_held[w] = 1'b0;
    finished[w] = 1'b0;
    xfers[w] = 0;
    expect_redirect(w, pc, mask);
  endfunction

  function automatic void model_release(int unsigned w);
    logic [31:0] blocked;
    blocked = state_mask(w, T_BAR);
    if (blocked == '0) return;
    n_bar_release++;
    for (int t = 0; t < LANES; t++) if (blocked[t]) tstate[w][t] = T_READY;
    if (state_mask(w, T_RUN) == '0) model_select(w);
  endfunction

  function automatic void model_transfer(int unsigned w, ctrl_kind_e kind, logic [31:0] pc,
                                         logic [31:0] mask, logic [31:0] taken,
                                         logic [LANES-1:0][31:0] target, int unsigned b);
    logic [31:0] grp;
    logic [31:0] fall;
    logic [31:0] next[LANES];
    logic [31:0] exited;
    logic [31:0] lead;
    bit uniform;
    bit backward;
    bit others;
    bit first;

    grp  = state_mask(w, T_RUN);
    fall = pc + 32'd4;
    if (grp != mask) fail($sformatf("tb: transfer mask %h is not the group %h", mask, grp));

    unique case (kind)
      CTRL_BRANCH, CTRL_JUMP: begin
        uniform = 1'b1;
        backward = 1'b0;
        first = 1'b1;
        lead = '0;
        for (int t = 0; t < LANES; t++) begin
          next[t] = taken[t] ? target[t] : fall;
          if (grp[t]) begin
            if (first) lead = next[t];
            first = 1'b0;
            if (next[t] != lead) uniform = 1'b0;
            if (next[t] <= pc) backward = 1'b1;
          end
        end
        others = (state_mask(w, T_READY) | state_mask(w, T_YIELD)) != '0;
        if (backward) bcount[w]++;
        if (backward && bcount[w] >= limit_eff && others) begin
          n_limit_yields++;
          for (int t = 0; t < LANES; t++) begin
            if (grp[t]) begin
              tstate[w][t] = T_YIELD;
              tpc[w][t] = next[t];
            end
          end
          bcount[w] = 0;
          model_select(w);
        end else if (uniform) begin
          expect_redirect(w, lead, grp);
        end else begin
          n_divergent++;
          for (int t = 0; t < LANES; t++) begin
            if (grp[t]) begin
              tstate[w][t] = T_READY;
              tpc[w][t] = next[t];
            end
          end
          model_select(w);
        end
      end
      CTRL_YIELD: begin
        n_yields++;
        for (int t = 0; t < LANES; t++) begin
          if (grp[t]) begin
            tstate[w][t] = T_YIELD;
            tpc[w][t] = fall;
          end
        end
        bcount[w] = 0;
        model_select(w);
      end
      CTRL_EXIT: begin
        for (int t = 0; t < LANES; t++) if (grp[t]) tstate[w][t] = T_EXIT;
        exit_q.push_back((w << 8) | ones(grp));
        exited = state_mask(w, T_EXIT);
        for (int unsigned bb = 0; bb < NUM_CB; bb++) begin
          if ((part[w][bb] & ~exited & ~arrive[w][bb]) == '0) begin
            for (int t = 0; t < LANES; t++) begin
              if (arrive[w][bb][t] && tstate[w][t] == T_CB) begin
                tstate[w][t] = T_READY;
                n_exit_release++;
              end
            end
            part[w][bb]   = '0;
            arrive[w][bb] = '0;
          end
        end
        if (exited == launch_mask[w]) finish_q.push_back(w);
        else model_select(w);
      end
      CTRL_CB_ADD: begin
        part[w][b] = part[w][b] | grp;
        expect_redirect(w, fall, grp);
      end
      CTRL_CB_WAIT: begin
        arrive[w][b] = arrive[w][b] | grp;
        exited = state_mask(w, T_EXIT);
        if ((part[w][b] & ~exited & ~arrive[w][b]) == '0) begin
          n_cb_release++;
          grp = arrive[w][b] & ~exited;
          for (int t = 0; t < LANES; t++) if (grp[t]) tstate[w][t] = T_RUN;
          part[w][b]   = '0;
          arrive[w][b] = '0;
          expect_redirect(w, fall, grp);
        end else begin
          n_cb_block++;
          for (int t = 0; t < LANES; t++) begin
            if (grp[t]) begin
              tstate[w][t] = T_CB;
              tpc[w][t] = fall;
            end
          end
          model_select(w);
        end
      end
      CTRL_BAR_SYNC: begin
        n_bar++;
        for (int t = 0; t < LANES; t++) begin
          if (grp[t]) begin
            tstate[w][t] = T_BAR;
            tpc[w][t] = fall;
          end
        end
        bar_q.push_back((w << 8) | ones(grp));
        model_select(w);
      end
      default: fail("tb: bad transfer kind");
    endcase
  endfunction

  // TRANSFER GENERATION
  // The next transfer of warp w, whose group starts at pc with the given mask.
  ctrl_kind_e g_kind;
  logic [31:0] g_pc;
  logic [31:0] g_taken;
  logic [LANES-1:0][31:0] g_target;
  int unsigned g_barrier;

  function automatic void set_jump(logic [31:0] at, logic [31:0] mask, logic [31:0] to);
    g_kind = CTRL_JUMP;
    g_pc = at;
    g_taken = mask;
    for (int t = 0; t < LANES; t++) g_target[t] = to;
  endfunction

  function automatic void set_branch(logic [31:0] at, logic [31:0] taken, logic [31:0] to);
    g_kind = CTRL_BRANCH;
    g_pc = at;
    g_taken = taken;
    for (int t = 0; t < LANES; t++) g_target[t] = to;
  endfunction

  function automatic void set_plain(ctrl_kind_e kind, logic [31:0] at, int unsigned b);
    g_kind = kind;
    g_pc = at;
    g_barrier = b;
    g_taken = rand32();
    for (int t = 0; t < LANES; t++) g_target[t] = rand32();
  endfunction

  function automatic void gen_random(int unsigned w, logic [31:0] pc, logic [31:0] mask);
    int unsigned r;
    int unsigned exit_pct;
    logic [31:0] at;
    logic [31:0] to;
    logic [31:0] alt;

    at = pc + 32'(4 * below(3));
    to = REGION + 32'(4 * below(48));
    exit_pct = 1 + xfers[w] / 4;
    g_barrier = below(3);
    r = below(100);
    if (r < exit_pct) begin
      set_plain(CTRL_EXIT, at, 0);
      return;
    end
    r = below(100);
    if (r < 38) begin
      unique case (below(
          3
      ))
        0: set_branch(at, '0, to);
        1: set_branch(at, mask | rand32(), to);
        default: set_branch(at, rand32(), to);
      endcase
      // Garbage in lanes outside the group must be ignored.
      for (int t = 0; t < LANES; t++) if (!mask[t]) g_target[t] = rand32();
    end else if (r < 46) begin
      set_jump(at, mask, to);
    end else if (r < 54) begin
      set_jump(at, mask, to);
      alt = REGION + 32'(4 * below(48));
      for (int t = 0; t < LANES; t++) if (rand32() % 2 == 1) g_target[t] = alt;
    end else if (r < 64) begin
      set_plain(CTRL_CB_ADD, at, g_barrier);
    end else if (r < 73) begin
      set_plain(CTRL_CB_WAIT, at, g_barrier);
    end else if (r < 78) begin
      set_plain(CTRL_YIELD, at, 0);
    end else if (r < 86) begin
      set_plain(CTRL_BAR_SYNC, at, 0);
    end else begin
      set_branch(at, rand32() & mask, pc - 32'(4 * below(8)));
    end
  endfunction

  function automatic logic [31:0] take_lock(int unsigned w, logic [31:0] mask, bit long_loop);
    logic [31:0] got = '0;
    for (int t = 0; t < LANES; t++) begin
      if (mask[t] && !lock_held[w]) begin
        lock_held[w] = 1'b1;
        got[t] = 1'b1;
        entered[w][t]++;
        if (long_loop) iters[w][t] = LONG_ITERS;
      end
    end
    return got;
  endfunction

  function automatic void drop_lock(int unsigned w, logic [31:0] mask);
    if (ones(mask) != 1 || !lock_held[w]) begin
      fail($sformatf("tb: warp %0d critical section entered by %h without the lock", w, mask));
    end
    lock_held[w] = 1'b0;
  endfunction

  function automatic void gen_program(int unsigned w, logic [31:0] pc, logic [31:0] mask);
    logic [31:0] low;
    logic [31:0] odd;
    logic [31:0] more;
    low  = '0;
    odd  = '0;
    more = '0;
    for (int t = 0; t < LANES; t++) begin
      low[t]  = t < LANES / 2;
      odd[t]  = t % 2 == 1;
      more[t] = iters[w][t] != 0;
    end
    g_barrier = 0;
    unique case (prog)
      PROG_SPIN: begin
        unique case (pc)
          32'h100: set_branch(32'h104, take_lock(w, mask, 1'b0), 32'h110);
          32'h108: set_jump(32'h10C, mask, 32'h100);
          32'h110: begin
            drop_lock(w, mask);
            set_plain(CTRL_EXIT, 32'h114, 0);
          end
          default: fail($sformatf("tb: spin program has no block at %h", pc));
        endcase
      end
      PROG_INNER: begin
        unique case (pc)
          32'h100: set_branch(32'h104, take_lock(w, mask, 1'b0), 32'h140);
          32'h108: set_plain(CTRL_CB_ADD, 32'h108, 1);
          32'h10C: set_branch(32'h10C, mask & odd, 32'h118);
          32'h110: set_jump(32'h114, mask, 32'h118);
          32'h118: set_plain(CTRL_CB_WAIT, 32'h118, 1);
          32'h11C: set_jump(32'h11C, mask, 32'h100);
          32'h140: begin
            drop_lock(w, mask);
            set_plain(CTRL_EXIT, 32'h144, 0);
          end
          default: fail($sformatf("tb: inner program has no block at %h", pc));
        endcase
      end
      PROG_LONG: begin
        unique case (pc)
          32'h080: begin
            for (int t = 0; t < LANES; t++) begin
              if (mask[t]) begin
                iters[w][t]--;
                more[t] = iters[w][t] != 0;
              end
            end
            set_branch(32'h084, mask & more, 32'h080);
          end
          32'h088: begin
            drop_lock(w, mask);
            set_plain(CTRL_EXIT, 32'h08C, 0);
          end
          32'h100: set_branch(32'h104, take_lock(w, mask, 1'b1), 32'h080);
          32'h108: set_jump(32'h108, mask, 32'h100);
          default: fail($sformatf("tb: long-loop program has no block at %h", pc));
        endcase
      end
      PROG_CBADD: begin
        unique case (pc)
          32'h100: set_plain(CTRL_CB_ADD, 32'h100, 0);
          32'h104: set_branch(32'h104, mask & low, 32'h110);
          32'h108: set_jump(32'h10C, mask, 32'h120);
          32'h110: set_plain(CTRL_CB_ADD, 32'h110, 0);
          32'h114: set_jump(32'h114, mask, 32'h120);
          32'h120: set_plain(CTRL_CB_WAIT, 32'h120, 0);
          32'h124: begin
            if (mask != launch_mask[w]) begin
              fail($sformatf("tb: warp %0d left the barrier as %h, not whole", w, mask));
            end
            set_plain(CTRL_EXIT, 32'h124, 0);
          end
          default: fail($sformatf("tb: cb.add program has no block at %h", pc));
        endcase
      end
      default: fail("tb: no program");
    endcase
  endfunction

  // LAUNCH
  function automatic logic [31:0] entry_pc();
    return (prog == PROG_RANDOM) ? REGION : 32'h100;
  endfunction

  function automatic void queue_cta(int unsigned c);
    cta_live[c] = 0;
    cta_arrived[c] = 0;
    for (int unsigned w = c * CTA_WARPS; w < (c + 1) * CTA_WARPS; w++) launch_q.push_back(w);
  endfunction

  function automatic logic [31:0] pick_mask(int unsigned w);
    int unsigned n;
    if (prog == PROG_RANDOM && (w % CTA_WARPS) == CTA_WARPS - 1) n = 1 + below(LANES);
    else if (prog != PROG_RANDOM && w == WARPS - 1) n = 5 + below(LANES - 5);
    else n = LANES;
    return (n == LANES) ? '1 : (32'd1 << n) - 32'd1;
  endfunction

  function automatic void clear_tb();
    for (int unsigned w = 0; w < WARPS; w++) begin
      exp_valid[w] = 1'b0;
      running[w] = 1'b0;
      pend_release[w] = 1'b0;
      finished[w] = 1'b1;
      launch_mask[w] = '0;
      for (int t = 0; t < LANES; t++) tstate[w][t] = T_OFF;
    end
    for (int unsigned c = 0; c < CTAS; c++) begin
      relaunch_delay[c] = 0;
      quiet_cycles[c]   = 0;
    end
    exit_q.delete();
    bar_q.delete();
    finish_q.delete();
    launch_q.delete();
  endfunction

  // CYCLE
  bit in_flight;
  int unsigned in_flight_warp;

  always @(posedge clk) begin
    if (!rst_n || !active) begin
      in_flight = 1'b0;
    end else begin
      phase_cycles++;

      // Redirects
      for (int unsigned w = 0; w < WARPS; w++) begin
        if (exp_valid[w] && ++exp_age[w] > REDIRECT_TIMEOUT) begin
          fail($sformatf("warp %0d: redirect to %h mask %h never came", w, exp_pc[w], exp_mask[w]));
          exp_valid[w] = 1'b0;
        end
      end
      if (redirect.valid) begin
        int unsigned w;
        w = redirect.warp;
        if (trace)
          $display("%0t redirect w%0d pc %h mask %h", $time, w, redirect.pc, redirect.mask);
        n_redirects++;
        if (!exp_valid[w]) begin
          fail($sformatf(
               "warp %0d: unexpected redirect to %h mask %h", w, redirect.pc, redirect.mask));
        end else if (redirect.pc != exp_pc[w] || redirect.mask != exp_mask[w]) begin
          fail($sformatf(
               "warp %0d: redirect to %h mask %h, expected %h mask %h",
               w,
               redirect.pc,
               redirect.mask,
               exp_pc[w],
               exp_mask[w]
               ));
        end
        exp_valid[w] = 1'b0;
        running[w] = 1'b1;
        run_pc[w] = exp_pc[w];
        run_mask[w] = exp_mask[w];
        run_delay[w] = below(7);
      end

      // Reports to dispatch
      if (cta.exit_valid) begin
        int unsigned e;
        if (exit_q.size() == 0) begin
          fail($sformatf("warp %0d: unexpected exit report", cta.exit_warp));
        end else begin
          e = exit_q.pop_front();
          if (e != ((int'(cta.exit_warp) << 8) | cta.exit_count)) begin
            fail($sformatf(
                 "exit report warp %0d count %0d, expected warp %0d count %0d",
                 cta.exit_warp,
                 cta.exit_count,
                 e >> 8,
                 e & 8'hFF
                 ));
          end
        end
        cta_live[cta_of(cta.exit_warp)] -= int'(cta.exit_count);
      end
      if (cta.bar_valid) begin
        int unsigned e;
        if (bar_q.size() == 0) begin
          fail($sformatf("warp %0d: unexpected bar.sync report", cta.bar_warp));
        end else begin
          e = bar_q.pop_front();
          if (e != ((int'(cta.bar_warp) << 8) | cta.bar_count)) begin
            fail($sformatf(
                 "bar.sync report warp %0d count %0d, expected warp %0d count %0d",
                 cta.bar_warp,
                 cta.bar_count,
                 e >> 8,
                 e & 8'hFF
                 ));
          end
        end
        cta_arrived[cta_of(cta.bar_warp)] += int'(cta.bar_count);
      end
      if (cta.finish_valid) begin
        int unsigned e;
        n_finish++;
        if (finish_q.size() == 0) begin
          fail($sformatf("warp %0d: unexpected finish", cta.finish_warp));
        end else begin
          e = finish_q.pop_front();
          if (e != cta.finish_warp) begin
            fail($sformatf("finish of warp %0d, expected warp %0d", cta.finish_warp, e));
          end
        end
        finished[cta.finish_warp] = 1'b1;
      end
      if (cta.exit_valid || cta.bar_valid) begin
        for (int unsigned c = 0; c < CTAS; c++) begin
          if (cta_arrived[c] > 0 && cta_arrived[c] == cta_live[c]) begin
            cta_arrived[c] = 0;
            for (int unsigned w = 0; w < WARPS; w++) if (cta_of(w) == c) pend_release[w] = 1'b1;
          end
        end
      end

      // Inputs seen by the unit this cycle: release first, then launch and transfer
      for (int unsigned w = 0; w < WARPS; w++) begin
        if (cta.bar_release[w]) begin
          if (trace) $display("%0t release w%0d", $time, w);
          model_release(w);
        end
      end
      if (warp_ctl.init_valid) begin
        if (trace)
          $display("%0t launch w%0d mask %h", $time, warp_ctl.init_warp, warp_ctl.init_mask);
        model_launch(warp_ctl.init_warp, warp_ctl.init_pc, warp_ctl.init_mask);
        cta_live[cta_of(warp_ctl.init_warp)] += ones(warp_ctl.init_mask);
      end
      if (branch.valid && branch.ready) begin
        if (trace) begin
          $display("%0t transfer w%0d %s pc %h mask %h taken %h b%0d", $time, branch.warp,
                   branch.kind.name(), branch.pc, branch.mask, branch.taken, branch.barrier);
        end
        model_transfer(branch.warp, branch.kind, branch.pc, branch.mask, branch.taken,
                       branch.target, branch.barrier);
        xfers[branch.warp]++;
        in_flight = 1'b0;
      end

      // Next releases
      cta.bar_release <= '0;
      for (int unsigned w = 0; w < WARPS; w++) begin
        if (pend_release[w] && !exp_valid[w] && below(4) != 0) begin
          cta.bar_release[w] <= 1'b1;
          pend_release[w] = 1'b0;
        end
      end

      // Next launch
      warp_ctl.init_valid <= 1'b0;
      if (prog == PROG_RANDOM) begin
        for (int unsigned c = 0; c < CTAS; c++) begin
          bit done = 1'b1;
          for (int unsigned w = c * CTA_WARPS; w < (c + 1) * CTA_WARPS; w++) done &= finished[w];
          if (done && launch_q.size() == 0) begin
            if (relaunch_delay[c] == 0) relaunch_delay[c] = 1 + below(20);
            else if (--relaunch_delay[c] == 0) queue_cta(c);
          end
        end
      end
      if (launch_q.size() != 0) begin
        int unsigned w;
        w = launch_q.pop_front();
        warp_ctl.init_valid <= 1'b1;
        warp_ctl.init_warp <= warp_id_t'(w);
        warp_ctl.init_pc <= entry_pc();
        warp_ctl.init_mask <= pick_mask(w);
        finished[w] = 1'b0;
      end

      // Next transfer
      for (int unsigned w = 0; w < WARPS; w++) if (running[w] && run_delay[w] != 0) run_delay[w]--;
      if (!in_flight) begin
        int unsigned start;
        branch.valid <= 1'b0;
        start = below(WARPS);
        for (int unsigned k = 0; k < WARPS; k++) begin
          int unsigned w;
          w = (start + k) % WARPS;
          if (!in_flight && running[w] && run_delay[w] == 0 && !pend_release[w]) begin
            if (prog == PROG_RANDOM) gen_random(w, run_pc[w], run_mask[w]);
            else gen_program(w, run_pc[w], run_mask[w]);
            running[w] = 1'b0;
            in_flight = 1'b1;
            in_flight_warp = w;
            branch.valid <= 1'b1;
            branch.warp <= lwarp_id_t'(w);
            branch.kind <= g_kind;
            branch.pc <= g_pc;
            branch.mask <= run_mask[w];
            branch.taken <= g_taken;
            branch.target <= g_target;
            branch.barrier <= 4'(g_barrier);
          end
        end
      end

      // Deadlocked CTAs are relaunched, as after an abort
      for (int unsigned c = 0; c < CTAS; c++) begin
        bit quiet;
        bit done;
        quiet = 1'b1;
        done  = 1'b1;
        for (int unsigned w = 0; w < WARPS; w++) begin
          if (cta_of(w) == c) begin
            quiet &= !exp_valid[w] && !running[w] && !pend_release[w] && !(in_flight && in_flight_warp == w);
            done &= finished[w];
            foreach (launch_q[i]) quiet &= launch_q[i] != w;
            foreach (exit_q[i]) quiet &= (exit_q[i] >> 8) != w;
            foreach (bar_q[i]) quiet &= (bar_q[i] >> 8) != w;
            foreach (finish_q[i]) quiet &= finish_q[i] != w;
          end
        end
        quiet_cycles[c] = (quiet && !done) ? quiet_cycles[c] + 1 : 0;
        if (prog == PROG_RANDOM && quiet_cycles[c] == IDLE_LIMIT) begin
          n_stuck++;
          quiet_cycles[c] = 0;
          queue_cta(c);
        end
      end
    end
  end

  // PHASES
  task automatic run_phase(prog_e p, int unsigned limit, int unsigned seed, int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    active = 1'b0;
    branch.valid = 1'b0;
    warp_ctl.init_valid = 1'b0;
    cta.bar_release = '0;
    repeat (3) @(negedge clk);

    prog = p;
    limit_field = limit;
    limit_eff = (limit == 0) ? 1 : limit;
    ctrl.yield_limit = 16'(limit);
    rng = seed * 32'h9E37_79B9 + 32'h1234_5677;
    phase_cycles = 0;
    clear_tb();

    // The first launch lands in the first cycle out of reset.
    if (p == PROG_RANDOM) begin
      for (int unsigned c = 0; c < CTAS; c++) queue_cta(c);
    end else begin
      cta_live[0] = 0;
      cta_arrived[0] = 0;
      for (int unsigned w = 0; w < WARPS; w++) launch_q.push_back(w);
    end
    begin
      int unsigned w;
      w = launch_q.pop_front();
      warp_ctl.init_valid = 1'b1;
      warp_ctl.init_warp = warp_id_t'(w);
      warp_ctl.init_pc = entry_pc();
      warp_ctl.init_mask = pick_mask(w);
      finished[w] = 1'b0;
    end
    rst_n  = 1'b1;
    active = 1'b1;

    if (p == PROG_RANDOM) begin
      repeat (cycles) @(negedge clk);
      $display("phase random limit %0d seed %0d: %0d cycles, ended by reset under traffic", limit,
               seed, phase_cycles);
      $display("  so far: %0d finishes, %0d bar releases, %0d exit releases, %0d CTAs relaunched",
               n_finish, n_bar_release, n_exit_release, n_stuck);
    end else begin
      bit all_done;
      all_done = 1'b0;
      while (!all_done && phase_cycles < cycles) begin
        @(negedge clk);
        all_done = launch_q.size() == 0;
        for (int unsigned w = 0; w < WARPS; w++) all_done &= finished[w];
      end
      if (!all_done)
        fail($sformatf(
             "program %s limit %0d: warps not finished after %0d cycles",
             p.name(),
             limit,
             phase_cycles
             ));
      for (int unsigned w = 0; w < WARPS; w++) begin
        for (int t = 0; t < LANES; t++) begin
          if (p != PROG_CBADD && launch_mask[w][t] && entered[w][t] != 1) begin
            fail($sformatf(
                 "program %s: warp %0d thread %0d entered %0d times", p.name(), w, t, entered[w][t]
                 ));
          end
        end
      end
      $display("phase %s limit %0d: all warps finished in %0d cycles", p.name(), limit,
               phase_cycles);
    end
  endtask

  initial begin
    errors = 0;
    trace = $test$plusargs("trace");
    active = 1'b0;
    in_flight = 1'b0;
    ctrl.enable = 1'b1;
    ctrl.sched_mode = 1'b0;
    ctrl.icache_inval = 1'b0;
    warp_ctl.init_regs = 7'd8;
    warp_ctl.init_reg_base = '0;
    warp_ctl.abort = '0;
    n_redirects = 0;
    n_divergent = 0;
    n_limit_yields = 0;
    n_yields = 0;
    n_cb_release = 0;
    n_cb_block = 0;
    n_exit_release = 0;
    n_bar = 0;
    n_bar_release = 0;
    n_from_yield = 0;
    n_finish = 0;
    n_stuck = 0;

    run_phase(PROG_RANDOM, 3, 1, 30000);
    run_phase(PROG_RANDOM, 0, 2, 30000);
    run_phase(PROG_RANDOM, 64, 3, 30000);
    run_phase(PROG_RANDOM, 2, 4, 30000);
    run_phase(PROG_RANDOM, 5, 5, 30000);
    run_phase(PROG_SPIN, 8, 6, 400000);
    run_phase(PROG_SPIN, 64, 7, 800000);
    run_phase(PROG_INNER, 4, 8, 400000);
    run_phase(PROG_LONG, 64, 9, 800000);
    run_phase(PROG_LONG, 5, 10, 400000);
    run_phase(PROG_CBADD, 64, 11, 20000);

    @(negedge clk);
    active = 1'b0;
    $display("redirects %0d, divergent %0d, limit yields %0d, yields %0d, cb releases %0d,",
             n_redirects, n_divergent, n_limit_yields, n_yields, n_cb_release);
    $display("cb blocks %0d, exit releases %0d, bar.sync %0d, bar releases %0d,", n_cb_block,
             n_exit_release, n_bar, n_bar_release);
    $display("yielded groups resumed %0d, finishes %0d, deadlocked CTAs relaunched %0d",
             n_from_yield, n_finish, n_stuck);
    if (errors != 0 || n_limit_yields == 0 || n_cb_release == 0 || n_bar_release == 0 ||
        n_exit_release == 0 || n_from_yield == 0) begin
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
