// Self-checking testbench of the SFU against softfloat and NumPy vectors.
module tb_sfu;
  import sct_cfg_pkg::*;
  import sct_pkg::*;

  localparam int unsigned MAX_WARPS = 4000;
  localparam int unsigned TIMEOUT_CYCLES = 4000;
  localparam int unsigned LONG_STALL_PERIOD = 64;

  logic clk;
  logic rst_n;

  sct_pipe_if pipe_if ();
  sct_wb_if wb_if ();
  sct_perf_part_if perf_if ();

  sct_sfu dut (
      .clk_i (clk),
      .rst_ni(rst_n),
      .pipe  (pipe_if),
      .wb    (wb_if),
      .perf  (perf_if)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // VECTORS
  int unsigned num_warps;
  logic [5:0] vec_func[MAX_WARPS];
  logic [2:0] vec_rm[MAX_WARPS];
  logic [2:0] vec_frm[MAX_WARPS];
  lane_mask_t vec_mask[MAX_WARPS];
  logic [4:0] vec_rd[MAX_WARPS];
  logic vec_rd_we[MAX_WARPS];
  lwarp_id_t vec_warp[MAX_WARPS];
  logic [4:0] vec_flags[MAX_WARPS];
  warp_data_t vec_a[MAX_WARPS];
  warp_data_t vec_b[MAX_WARPS];
  lane_mask_t vec_exact[MAX_WARPS];
  warp_data_t vec_low[MAX_WARPS];
  warp_data_t vec_high[MAX_WARPS];

  task automatic load_vectors();
    string dir;
    int fd;
    int n;
    logic [31:0] f[8];
    logic [31:0] lane[5];
    if (!$value$plusargs("vectors=%s", dir)) $fatal(1, "missing +vectors=DIR");
    fd = $fopen({dir, "/sfu_vectors.hex"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/sfu_vectors.hex", dir);
    n = $fscanf(fd, "%h", num_warps);
    if (n != 1 || num_warps == 0 || num_warps > MAX_WARPS) $fatal(1, "bad vector count");
    for (int w = 0; w < int'(num_warps); w++) begin
      n = $fscanf(fd, "%h %h %h %h %h %h %h %h", f[0], f[1], f[2], f[3], f[4], f[5], f[6], f[7]);
      if (n != 8) $fatal(1, "bad warp header %0d", w);
      vec_func[w] = f[0][5:0];
      vec_rm[w] = f[1][2:0];
      vec_frm[w] = f[2][2:0];
      vec_mask[w] = f[3];
      vec_rd[w] = f[4][4:0];
      vec_rd_we[w] = f[5][0];
      vec_warp[w] = lwarp_id_t'(f[6]);
      vec_flags[w] = f[7][4:0];
      for (int l = 0; l < WARP_SIZE; l++) begin
        n = $fscanf(fd, "%h %h %h %h %h", lane[0], lane[1], lane[2], lane[3], lane[4]);
        if (n != 5) $fatal(1, "bad lane %0d of warp %0d", l, w);
        vec_a[w][l] = lane[0];
        vec_b[w][l] = lane[1];
        vec_exact[w][l] = lane[2] == 0;
        vec_low[w][l] = lane[3];
        vec_high[w][l] = lane[4];
      end
    end
    $fclose(fd);
  endtask

  // STIMULUS AND CHECKING
  // Inputs change on the falling edge, and a transfer is judged one time unit
  // later, when everything the rising edge will sample has settled.
  int unsigned errors;
  int unsigned checked_lanes;
  int unsigned sent;
  int unsigned beat_index;
  int unsigned expect_q[$];
  int unsigned stall_cycles;
  int unsigned idle_pct;
  int unsigned stall_pct;
  logic wb_hold;
  warp_data_t held_data;
  logic [4:0] held_flags;
  int unsigned reset_at;
  int unsigned dropped;
  int unsigned held;  // instructions with beat 0 taken and no writeback yet
  logic long_stall;
  int unsigned cycle;

  always @(posedge clk) cycle <= rst_n ? cycle + 1 : 0;

  task automatic drive_beat(input int unsigned w, input logic beat);
    uop_t uop;
    uop = '0;
    uop.pipe = PIPE_SFU;
    uop.func = vec_func[w];
    uop.rm = vec_rm[w];
    uop.rd = '{fp: 1'b1, num: vec_rd[w]};
    uop.rd_we = vec_rd_we[w];
    pipe_if.valid = 1'b1;
    pipe_if.beat = beat;
    pipe_if.head.warp = vec_warp[w];
    pipe_if.head.uop = uop;
    pipe_if.head.pc = 32'h1000 + 32'(w) * 4;
    pipe_if.head.mask = vec_mask[w];
    pipe_if.head.replay = 1'b0;
    pipe_if.head.fcsr = {vec_frm[w], 5'(w)};
    for (int l = 0; l < HALF_LANES; l++) begin
      pipe_if.a[l] = vec_a[w][beat*HALF_LANES+l];
      pipe_if.b[l] = vec_b[w][beat*HALF_LANES+l];
      pipe_if.c[l] = 32'(w);
    end
  endtask

  task automatic idle_inputs();
    pipe_if.valid = 1'b0;
    pipe_if.beat = 1'($urandom_range(0, 1));
    pipe_if.head.uop = uop_t'({$urandom(), $urandom(), $urandom(), $urandom()});
    for (int l = 0; l < HALF_LANES; l++) begin
      pipe_if.a[l] = $urandom();
      pipe_if.b[l] = $urandom();
      pipe_if.c[l] = $urandom();
    end
  endtask

  // Binary32 values in order on the integers; both zeros map to 0.
  function automatic longint ordered(input word_t x);
    return x[31] ? -longint'(x[30:0]) : longint'(x[30:0]);
  endfunction

  function automatic logic lane_ok(input word_t got, input logic exact, input word_t low,
                                   input word_t high);
    if (exact) return got == low;
    if (got[30:23] == 8'hFF && got[22:0] != '0) return 1'b0;
    return ordered(got) >= ordered(low) && ordered(got) <= ordered(high);
  endfunction

  task automatic check_writeback();
    int unsigned w;
    reg_t expect_rd;
    if (expect_q.size() == 0) begin
      $error("writeback with no instruction outstanding");
      errors++;
      return;
    end
    w = expect_q.pop_front();
    expect_rd = '{fp: 1'b1, num: vec_rd[w]};
    if (wb_if.warp !== vec_warp[w] || wb_if.rd !== expect_rd || wb_if.rd_we !== vec_rd_we[w] ||
        wb_if.mask !== vec_mask[w] || wb_if.whole !== 1'b1 || wb_if.last !== 1'b1 ||
        wb_if.rclass !== RETIRE_OTHER || wb_if.fcsr_we !== 1'b0) begin
      $error("warp %0d: writeback fields wrong (warp %0d rd %0h we %0b mask %08h)", w, wb_if.warp,
             wb_if.rd, wb_if.rd_we, wb_if.mask);
      errors++;
    end
    if (wb_if.fflags !== vec_flags[w]) begin
      $error("warp %0d func %0d rm %0d frm %0d: fflags %05b, expected %05b", w, vec_func[w],
             vec_rm[w], vec_frm[w], wb_if.fflags, vec_flags[w]);
      errors++;
    end
    for (int l = 0; l < WARP_SIZE; l++) begin
      if (vec_mask[w][l]) begin
        checked_lanes++;
        if (!lane_ok(wb_if.data[l], vec_exact[w][l], vec_low[w][l], vec_high[w][l])) begin
          $error(
              "warp %0d lane %0d func %0d rm %0d frm %0d: %08h %08h gave %08h, expected %s %08h..%08h",
              w, l, vec_func[w], vec_rm[w], vec_frm[w], vec_a[w][l], vec_b[w][l], wb_if.data[l],
              vec_exact[w][l] ? "exactly" : "within", vec_low[w][l], vec_high[w][l]);
          errors++;
        end
      end
    end
  endtask

  // GROUP SKIPPING
  // The SFU issues only the groups of four lanes that hold an active lane, and group 7 last
  // to close the instruction. A divide whose active lanes are all in group 7 therefore takes
  // one recurrence, and one with lanes in group 0 only takes two.
  localparam logic [31:0] ONE = 32'h3F80_0000;
  localparam logic [31:0] THREE = 32'h4040_0000;
  localparam logic [31:0] THIRD = 32'h3EAA_AAAB;  // 1/3 rounded to nearest even

  task automatic divide_latency(input lane_mask_t mask, output int unsigned cycles);
    uop_t uop;
    uop = '0;
    uop.pipe = PIPE_SFU;
    uop.func = 6'(SFU_FDIV);
    uop.rm = 3'd0;
    uop.rd = '{fp: 1'b1, num: 5'd1};
    uop.rd_we = 1'b1;
    wb_if.ready = 1'b1;
    for (int beat = 0; beat < 2; beat++) begin
      @(negedge clk);
      pipe_if.valid = 1'b1;
      pipe_if.beat = 1'(beat);
      pipe_if.head.warp = '0;
      pipe_if.head.uop = uop;
      pipe_if.head.mask = mask;
      pipe_if.head.fcsr = '0;
      for (int l = 0; l < HALF_LANES; l++) begin
        pipe_if.a[l] = ONE;
        pipe_if.b[l] = THREE;
      end
      #1;
      while (pipe_if.ready !== 1'b1) begin
        @(negedge clk);
        #1;
      end
    end
    cycles = 0;
    @(negedge clk);
    idle_inputs();
    #1;
    while (wb_if.valid !== 1'b1 && cycles < TIMEOUT_CYCLES) begin
      @(negedge clk);
      #1;
      cycles++;
    end
    if (wb_if.valid !== 1'b1) begin
      $error("directed divide with mask %08h never wrote back", mask);
      errors++;
      return;
    end
    for (int l = 0; l < WARP_SIZE; l++) begin
      if (mask[l] && wb_if.data[l] !== THIRD) begin
        $error("directed divide lane %0d gave %08h, expected %08h", l, wb_if.data[l], THIRD);
        errors++;
      end
    end
    if (wb_if.fflags !== 5'b00001) begin
      $error("directed divide gave fflags %05b, expected inexact only", wb_if.fflags);
      errors++;
    end
    @(negedge clk);
  endtask

  task automatic check_group_skipping();
    int unsigned first_only;
    int unsigned last_only;
    divide_latency(32'h0000_000F, first_only);
    divide_latency(32'hF000_0000, last_only);
    $display("tb_sfu: divide with lanes 0-3 took %0d cycles, with lanes 28-31 %0d", first_only,
             last_only);
    if (last_only >= first_only) begin
      $error("a divide with only group 7 active is not faster than one with group 0 active");
      errors++;
    end
  endtask

  initial begin
    load_vectors();
    errors = 0;
    checked_lanes = 0;
    sent = 0;
    beat_index = 0;
    stall_cycles = 0;
    wb_hold = 1'b0;
    dropped = 0;
    held = 0;
    reset_at = num_warps / 3;
    rst_n = 1'b0;
    idle_inputs();
    wb_if.ready = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    while (sent < num_warps || expect_q.size() != 0) begin
      @(negedge clk);
      // Traffic phases: streaming, sparse input, heavy backpressure, long stalls
      idle_pct   = (sent % 600 < 300) ? 0 : 30;
      stall_pct  = (sent % 900 < 450) ? 10 : 60;
      long_stall = sent % 900 >= 780;

      // Reset in mid-traffic, then an instruction in the first cycle after it
      if (sent == reset_at && beat_index == 0 && rst_n && expect_q.size() != 0) begin
        rst_n   = 1'b0;
        dropped = expect_q.size();
        expect_q.delete();
        held = 0;
        wb_hold = 1'b0;
        idle_inputs();
        pipe_if.valid = 1'b1;
        #1;
        if (pipe_if.ready !== 1'b0) begin
          $error("pipe ready while in reset");
          errors++;
        end
        repeat (2) @(negedge clk);
        if (wb_if.valid !== 1'b0) begin
          $error("writeback valid during reset");
          errors++;
        end
        rst_n = 1'b1;
        reset_at = 0;
      end

      // Writeback refused for longer than a divide, so recurrence results finish while the
      // result register is still full
      if (long_stall) wb_if.ready = cycle % LONG_STALL_PERIOD >= LONG_STALL_PERIOD - 3;
      else wb_if.ready = ($urandom_range(0, 99) >= stall_pct);
      if (sent < num_warps && (beat_index == 1 || pipe_if.valid || $urandom_range(
              0, 99
          ) >= idle_pct))
        drive_beat(sent, beat_index[0]);
      else idle_inputs();

      #1;
      if (perf_if.sfu_busy !== (held != 0)) begin
        $error("sfu_busy %0b with %0d instructions held", perf_if.sfu_busy, held);
        errors++;
      end
      if (wb_if.valid && wb_if.ready) held--;
      if (pipe_if.valid && pipe_if.ready && beat_index == 0) held++;
      if (wb_if.valid) begin
        if (wb_hold && (wb_if.data !== held_data || wb_if.fflags !== held_flags)) begin
          $error("writeback changed while stalled");
          errors++;
        end
        if (wb_if.ready) begin
          check_writeback();
          wb_hold = 1'b0;
        end else begin
          wb_hold = 1'b1;
          held_data = wb_if.data;
          held_flags = wb_if.fflags;
          stall_cycles++;
        end
      end
      if (pipe_if.valid && pipe_if.ready) begin
        if (beat_index == 1) begin
          expect_q.push_back(sent);
          sent++;
          beat_index = 0;
        end else beat_index = 1;
      end
      if (errors > 20) $fatal(1, "too many errors");
    end

    repeat (10) @(negedge clk);
    if (wb_if.valid) begin
      $error("writeback after the last instruction");
      errors++;
    end
    check_group_skipping();
    $display("tb_sfu: %0d warps, %0d lanes checked, %0d dropped by the reset, %0d stall cycles",
             num_warps, checked_lanes, dropped, stall_cycles);
    if (errors != 0) $fatal(1, "TEST FAILED with %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  // Watchdog
  int unsigned quiet_cycles;
  always @(posedge clk) begin
    if (wb_if.valid && wb_if.ready || pipe_if.valid && pipe_if.ready) quiet_cycles <= 0;
    else quiet_cycles <= quiet_cycles + 1;
    if (quiet_cycles > TIMEOUT_CYCLES) $fatal(1, "no progress for %0d cycles", TIMEOUT_CYCLES);
  end

endmodule
