// Self-checking testbench of the FMA pipe against softfloat vectors.
module tb_fma;
  import sct_cfg_pkg::*;
  import sct_pkg::*;

  localparam int unsigned MAX_WARPS = 32768;
  localparam int unsigned TIMEOUT_CYCLES = 2000;

  logic clk;
  logic rst_n;

  sct_pipe_if pipe_if ();
  sct_wb_if wb_if ();
  sct_perf_part_if perf_if ();

  sct_fma dut (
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
  logic vec_rd_fp[MAX_WARPS];
  logic vec_rd_we[MAX_WARPS];
  lwarp_id_t vec_warp[MAX_WARPS];
  logic [4:0] vec_flags[MAX_WARPS];
  logic [1:0] vec_imm[MAX_WARPS];  // packed format and element
  warp_data_t vec_a[MAX_WARPS];
  warp_data_t vec_b[MAX_WARPS];
  warp_data_t vec_c[MAX_WARPS];
  warp_data_t vec_result[MAX_WARPS];

  task automatic load_vectors();
    string dir;
    int fd;
    int n;
    logic [31:0] f[10];
    logic [31:0] lane[4];
    if (!$value$plusargs("vectors=%s", dir)) $fatal(1, "missing +vectors=DIR");
    fd = $fopen({dir, "/fma_vectors.hex"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/fma_vectors.hex", dir);
    n = $fscanf(fd, "%h", num_warps);
    if (n != 1 || num_warps == 0 || num_warps > MAX_WARPS) $fatal(1, "bad vector count");
    for (int w = 0; w < int'(num_warps); w++) begin
      n = $fscanf(fd, "%h %h %h %h %h %h %h %h %h %h", f[0], f[1], f[2], f[3], f[4], f[5], f[6],
                  f[7], f[8], f[9]);
      if (n != 10) $fatal(1, "bad warp header %0d", w);
      vec_func[w] = f[0][5:0];
      vec_rm[w] = f[1][2:0];
      vec_frm[w] = f[2][2:0];
      vec_mask[w] = f[3];
      vec_rd[w] = f[4][4:0];
      vec_rd_fp[w] = f[5][0];
      vec_rd_we[w] = f[6][0];
      vec_warp[w] = lwarp_id_t'(f[7]);
      vec_flags[w] = f[8][4:0];
      vec_imm[w] = f[9][1:0];
      for (int l = 0; l < WARP_SIZE; l++) begin
        n = $fscanf(fd, "%h %h %h %h", lane[0], lane[1], lane[2], lane[3]);
        if (n != 4) $fatal(1, "bad lane %0d of warp %0d", l, w);
        vec_a[w][l] = lane[0];
        vec_b[w][l] = lane[1];
        vec_c[w][l] = lane[2];
        vec_result[w][l] = lane[3];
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

  // The staging register's routing, from the table of the FMA notes
  function automatic fma_route_t route_for(input logic [5:0] func);
    fma_route_t route;
    route = '0;
    if (func inside {FMA_FMADD, FMA_FMSUB, FMA_FNMSUB, FMA_FNMADD}) begin
      route.mul_a = 1'b1;
      route.mul_b = 1'b1;
      route.add_c = 1'b1;
    end else if (func inside {FMA_FADD, FMA_FSUB}) begin
      route.mul_a   = 1'b1;
      route.mul_one = 1'b1;
      route.add_b   = 1'b1;
    end else if (func == FMA_FMUL) begin
      route.mul_a = 1'b1;
      route.mul_b = 1'b1;
    end else begin
      route.add_a = 1'b1;
    end
    return route;
  endfunction

  task automatic drive_beat(input int unsigned w, input logic beat);
    uop_t uop;
    uop = '0;
    uop.pipe = PIPE_FMA;
    uop.func = vec_func[w];
    uop.rm = vec_rm[w];
    uop.imm = 32'(vec_imm[w]);
    uop.rd = '{fp: vec_rd_fp[w], num: vec_rd[w]};
    uop.rd_we = vec_rd_we[w];
    pipe_if.valid = 1'b1;
    pipe_if.beat = beat;
    pipe_if.head.warp = vec_warp[w];
    pipe_if.head.uop = uop;
    pipe_if.head.pc = 32'h1000 + 32'(w) * 4;
    pipe_if.head.mask = vec_mask[w];
    pipe_if.head.replay = 1'b0;
    pipe_if.head.fcsr = {vec_frm[w], 5'(w)};
    pipe_if.route = route_for(vec_func[w]);
    for (int l = 0; l < HALF_LANES; l++) begin
      pipe_if.a[l] = vec_a[w][beat*HALF_LANES+l];
      pipe_if.b[l] = vec_b[w][beat*HALF_LANES+l];
      pipe_if.c[l] = vec_c[w][beat*HALF_LANES+l];
    end
  endtask

  task automatic idle_inputs();
    pipe_if.valid = 1'b0;
    pipe_if.beat  = 1'($urandom_range(0, 1));
    pipe_if.head.uop   = uop_t'({$urandom(), $urandom(), $urandom(), $urandom()});
    pipe_if.route = fma_route_t'($urandom());
    for (int l = 0; l < HALF_LANES; l++) begin
      pipe_if.a[l] = $urandom();
      pipe_if.b[l] = $urandom();
      pipe_if.c[l] = $urandom();
    end
  endtask

  task automatic check_writeback();
    int unsigned w;
    reg_t expect_rd;
    if (expect_q.size() == 0) begin
      $error("writeback with no instruction outstanding");
      errors++;
      return;
    end
    w = expect_q.pop_front();
    expect_rd = '{fp: vec_rd_fp[w], num: vec_rd[w]};
    if (wb_if.warp !== vec_warp[w] || wb_if.rd !== expect_rd || wb_if.rd_we !== vec_rd_we[w] ||
        wb_if.mask !== vec_mask[w] || wb_if.whole !== 1'b1 || wb_if.last !== 1'b1 ||
        wb_if.rclass !== RETIRE_OTHER || wb_if.fcsr_we !== 1'b0) begin
      $error("warp %0d: writeback fields wrong (warp %0d rd %0h we %0b mask %08h)", w, wb_if.warp,
             wb_if.rd, wb_if.rd_we, wb_if.mask);
      errors++;
    end
    if (wb_if.fflags !== vec_flags[w]) begin
      $error("warp %0d func %0d imm %0d rm %0d frm %0d: fflags %05b, expected %05b", w,
             vec_func[w], vec_imm[w], vec_rm[w], vec_frm[w], wb_if.fflags, vec_flags[w]);
      errors++;
    end
    for (int l = 0; l < WARP_SIZE; l++) begin
      if (vec_mask[w][l]) begin
        checked_lanes++;
        if (wb_if.data[l] !== vec_result[w][l]) begin
          $error(
              "warp %0d lane %0d func %0d imm %0d rm %0d frm %0d: %08h %08h %08h gave %08h, expected %08h",
              w, l, vec_func[w], vec_imm[w], vec_rm[w], vec_frm[w], vec_a[w][l], vec_b[w][l],
              vec_c[w][l], wb_if.data[l], vec_result[w][l]);
          errors++;
        end
      end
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
    reset_at = num_warps / 2;
    rst_n = 1'b0;
    idle_inputs();
    wb_if.ready = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    while (sent < num_warps || expect_q.size() != 0) begin
      @(negedge clk);
      // Traffic phases: streaming, sparse input, heavy backpressure
      idle_pct  = (sent % 600 < 300) ? 0 : 30;
      stall_pct = (sent % 900 < 450) ? 10 : 60;

      // Reset in mid-traffic, then an instruction in the first cycle after it
      if (sent == reset_at && beat_index == 0 && rst_n && expect_q.size() != 0) begin
        rst_n   = 1'b0;
        dropped = expect_q.size();
        expect_q.delete();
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

      wb_if.ready = ($urandom_range(0, 99) >= stall_pct);
      if (sent < num_warps && (beat_index == 1 || pipe_if.valid || $urandom_range(
              0, 99
          ) >= idle_pct))
        drive_beat(sent, beat_index[0]);
      else idle_inputs();

      #1;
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
        if (perf_if.fma_busy !== 1'b1) begin
          $error("fma_busy low on an accepted beat");
          errors++;
        end
        if (beat_index == 1) begin
          expect_q.push_back(sent);
          sent++;
          beat_index = 0;
        end else beat_index = 1;
      end else if (perf_if.fma_busy !== 1'b0) begin
        $error("fma_busy high without an accepted beat");
        errors++;
      end
      if (errors > 20) $fatal(1, "too many errors");
    end

    repeat (10) @(negedge clk);
    if (wb_if.valid) begin
      $error("writeback after the last instruction");
      errors++;
    end
    $display("tb_fma: %0d warps, %0d lanes checked, %0d dropped by the reset, %0d stall cycles",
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
