// Self-checking testbench of the matrix multiply-accumulate pipe against the integer model.
module tb_mma
  import sct_cfg_pkg::*;
  import sct_pkg::*;
#(
    parameter int unsigned PARTITION = 1
);

  localparam int unsigned MAX_INSNS = 4096;
  localparam int unsigned TIMEOUT_CYCLES = 2000;
  localparam int unsigned STREAM_INSNS = 200;  // first instructions, sent back to back
  localparam int unsigned NUM_TAGS = 21;

  // Cover tags, the bit order of the vector file
  typedef enum int unsigned {
    TAG_FP16,
    TAG_BF16,
    TAG_RNE,
    TAG_RTZ,
    TAG_RDN,
    TAG_RUP,
    TAG_RMM,
    TAG_DYNAMIC,
    TAG_DROPPED,
    TAG_CANCELLED,
    TAG_OVERFLOW,
    TAG_SUBNORMAL,
    TAG_UNDERFLOW,
    TAG_QNAN,
    TAG_SNAN,
    TAG_INF_ZERO,
    TAG_INF_CANCEL,
    TAG_INF_RESULT,
    TAG_ALL_ZERO,
    TAG_TRAP,
    TAG_HALF_HI
  } tag_e;

  logic clk;
  logic rst_n;

  sct_mma_if mma_if ();
  sct_wb_if wb_if ();
  sct_trap_if trap_if ();
  sct_perf_part_if perf_if ();

  sct_mma #(
      .PARTITION(PARTITION)
  ) dut (
      .clk_i (clk),
      .rst_ni(rst_n),
      .pipe  (mma_if),
      .wb    (wb_if),
      .trap  (trap_if),
      .perf  (perf_if)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // VECTORS
  int unsigned num_insns;
  logic vec_bf16[MAX_INSNS];
  logic vec_half[MAX_INSNS];
  logic [2:0] vec_rm[MAX_INSNS];
  logic [2:0] vec_frm[MAX_INSNS];
  lane_mask_t vec_mask[MAX_INSNS];
  lwarp_id_t vec_warp[MAX_INSNS];
  logic [4:0] vec_rd[MAX_INSNS];
  logic [4:0] vec_rs1[MAX_INSNS];
  logic [4:0] vec_rs2[MAX_INSNS];
  logic [4:0] vec_flags[MAX_INSNS];
  logic [NUM_TAGS-1:0] vec_tags[MAX_INSNS];
  warp_data_t vec_a[MAX_INSNS];
  warp_data_t vec_b[MAX_INSNS];
  warp_data_t vec_c[MAX_INSNS];
  warp_data_t vec_d[MAX_INSNS];

  task automatic load_vectors();
    string dir;
    int fd;
    int n;
    logic [31:0] f[11];
    logic [31:0] lane[4];
    if (!$value$plusargs("vectors=%s", dir)) $fatal(1, "missing +vectors=DIR");
    fd = $fopen({dir, "/mma_vectors.hex"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/mma_vectors.hex", dir);
    n = $fscanf(fd, "%h", num_insns);
    if (n != 1 || num_insns <= STREAM_INSNS || num_insns > MAX_INSNS) $fatal(1, "bad vector count");
    for (int i = 0; i < int'(num_insns); i++) begin
      n = $fscanf(
          fd,
          "%h %h %h %h %h %h %h %h %h %h %h",
          f[0],
          f[1],
          f[2],
          f[3],
          f[4],
          f[5],
          f[6],
          f[7],
          f[8],
          f[9],
          f[10]
      );
      if (n != 11) $fatal(1, "bad header of instruction %0d", i);
      vec_bf16[i] = f[0][0];
      vec_half[i] = f[1][0];
      vec_rm[i] = f[2][2:0];
      vec_frm[i] = f[3][2:0];
      vec_mask[i] = f[4];
      vec_warp[i] = lwarp_id_t'(f[5]);
      vec_rd[i] = f[6][4:0];
      vec_rs1[i] = f[7][4:0];
      vec_rs2[i] = f[8][4:0];
      vec_flags[i] = f[9][4:0];
      vec_tags[i] = f[10][NUM_TAGS-1:0];
      for (int t = 0; t < WARP_SIZE; t++) begin
        n = $fscanf(fd, "%h %h %h %h", lane[0], lane[1], lane[2], lane[3]);
        if (n != 4) $fatal(1, "bad thread %0d of instruction %0d", t, i);
        vec_a[i][t] = lane[0];
        vec_b[i][t] = lane[1];
        vec_c[i][t] = lane[2];
        vec_d[i][t] = lane[3];
      end
    end
    $fclose(fd);
  endtask

  function automatic logic is_trap(input int unsigned i);
    return vec_mask[i] != '1;
  endfunction

  // STIMULUS AND CHECKING
  // Inputs change on the falling edge, and a transfer is judged one time unit
  // later, when everything the rising edge will sample has settled.
  int unsigned errors;
  int unsigned cycle;
  int unsigned sent;
  int unsigned expect_q[$];
  int unsigned checked_words;
  int unsigned checked_traps;
  int unsigned stall_cycles;
  int unsigned held_input_cycles;
  int unsigned busy_cycles;
  int unsigned last_accept;
  int unsigned stream_first;
  int unsigned stream_last;
  int unsigned idle_pct;
  int unsigned stall_pct;
  int unsigned reset_at;
  int unsigned dropped;
  int unsigned tag_hits[NUM_TAGS];
  logic wb_hold;
  logic force_offer;
  logic [NUM_TAGS-1:0] taken_tags;
  warp_data_t held_data;
  logic [4:0] held_flags;
  logic held_rd_we;
  lane_mask_t held_mask;
  lwarp_id_t held_warp;

  task automatic drive(input int unsigned i);
    uop_t uop;
    uop = '0;
    uop.pipe = PIPE_MMA;
    uop.func = '0;
    uop.imm[MMA_IMM_BF16] = vec_bf16[i];
    uop.imm[MMA_IMM_HALF] = vec_half[i];
    uop.rm = vec_rm[i];
    uop.rd = '{fp: 1'b1, num: vec_rd[i]};
    uop.rd_we = 1'b1;
    uop.rs1 = '{fp: 1'b1, num: vec_rs1[i]};
    uop.rs1_re = 1'b1;
    uop.rs2 = '{fp: 1'b1, num: vec_rs2[i]};
    uop.rs2_re = 1'b1;
    uop.rs3 = uop.rd;
    uop.rs3_re = 1'b1;
    uop.trap = CAUSE_NONE;
    mma_if.valid = 1'b1;
    mma_if.head.warp = vec_warp[i];
    mma_if.head.uop = uop;
    mma_if.head.pc = 32'h2000 + 32'(i) * 4;
    mma_if.head.mask = vec_mask[i];
    mma_if.head.replay = 1'b0;
    mma_if.head.fcsr = {vec_frm[i], 5'(i * 7)};
    mma_if.a = vec_a[i];
    mma_if.b = vec_b[i];
    mma_if.c = vec_c[i];
  endtask

  task automatic idle_inputs();
    mma_if.valid       = 1'b0;
    mma_if.head.warp   = lwarp_id_t'($urandom());
    mma_if.head.uop    = uop_t'({$urandom(), $urandom(), $urandom(), $urandom()});
    mma_if.head.pc     = $urandom();
    mma_if.head.mask   = $urandom();
    mma_if.head.replay = 1'($urandom());
    mma_if.head.fcsr   = 8'($urandom());
    for (int t = 0; t < WARP_SIZE; t++) begin
      mma_if.a[t] = $urandom();
      mma_if.b[t] = $urandom();
      mma_if.c[t] = $urandom();
    end
  endtask

  task automatic check_writeback();
    int unsigned i;
    i = expect_q.pop_front();
    if (wb_if.warp !== vec_warp[i] || wb_if.last !== 1'b1 || wb_if.rclass !== RETIRE_OTHER ||
        wb_if.fcsr_we !== 1'b0) begin
      $display("ERROR: insn %0d: writeback fields wrong (warp %0d last %b rclass %0d fcsr_we %b)",
               i, wb_if.warp, wb_if.last, wb_if.rclass, wb_if.fcsr_we);
      errors++;
    end
    if (is_trap(i)) begin
      checked_traps++;
      if (wb_if.rd_we !== 1'b0 || wb_if.mask !== '0 || wb_if.fflags !== '0) begin
        $display("ERROR: insn %0d mask %08h: trapping writeback has rd_we %b mask %08h fflags %05b",
                 i, vec_mask[i], wb_if.rd_we, wb_if.mask, wb_if.fflags);
        errors++;
      end
    end else begin
      if (wb_if.rd !== {1'b1, vec_rd[i]} || wb_if.rd_we !== 1'b1 ||
          wb_if.mask !== '1 || wb_if.whole !== 1'b1) begin
        $display("ERROR: insn %0d: writeback rd %0h rd_we %b mask %08h whole %b", i, wb_if.rd,
                 wb_if.rd_we, wb_if.mask, wb_if.whole);
        errors++;
      end
      if (wb_if.fflags !== vec_flags[i]) begin
        $display("ERROR: insn %0d %s half %0d rm %0d frm %0d: fflags %05b, expected %05b", i,
                 vec_bf16[i] ? "BF16" : "FP16", vec_half[i], vec_rm[i], vec_frm[i], wb_if.fflags,
                 vec_flags[i]);
        errors++;
      end
      for (int t = 0; t < WARP_SIZE; t++) begin
        checked_words++;
        if (wb_if.data[t] !== vec_d[i][t]) begin
          $display(
              "ERROR: insn %0d %s half %0d rm %0d frm %0d thread %0d: C %08h gave %08h, expected %08h",
              i, vec_bf16[i] ? "BF16" : "FP16", vec_half[i], vec_rm[i], vec_frm[i], t, vec_c[i][t],
              wb_if.data[t], vec_d[i][t]);
          errors++;
        end
      end
    end
    taken_tags = vec_tags[i];
    for (int k = 0; k < NUM_TAGS; k++) if (vec_tags[i][k]) tag_hits[k]++;
  endtask

  // The trap report must come in the cycle that its final writeback is taken.
  task automatic check_trap_report();
    logic expected;
    int unsigned i;
    expected = 1'b0;
    if (wb_if.valid === 1'b1 && wb_if.ready === 1'b1 && expect_q.size() != 0) begin
      i = expect_q[0];
      expected = is_trap(i);
    end
    if (trap_if.valid !== expected) begin
      $display("ERROR: trap valid %b, expected %b", trap_if.valid, expected);
      errors++;
    end else if (expected) begin
      if (trap_if.warp !== global_of(
              PARTITION, vec_warp[i]
          ) || trap_if.mask !== vec_mask[i] || trap_if.pc !== 32'h2000 + 32'(i) * 4 ||
              trap_if.cause !== CAUSE_ILLEGAL_INSN) begin
        $display("ERROR: insn %0d: trap warp %0d mask %08h pc %08h cause %0d", i, trap_if.warp,
                 trap_if.mask, trap_if.pc, trap_if.cause);
        errors++;
      end
    end
  endtask

  task automatic reset_in_traffic();
    rst_n   = 1'b0;
    dropped = expect_q.size();
    expect_q.delete();
    wb_hold = 1'b0;
    drive(sent);
    #1;
    if (mma_if.ready !== 1'b0) begin
      $display("ERROR: pipe ready while in reset");
      errors++;
    end
    repeat (2) begin
      @(negedge clk);
      cycle++;
      #1;
      if (wb_if.valid !== 1'b0 || trap_if.valid !== 1'b0 || mma_if.ready !== 1'b0) begin
        $display("ERROR: reset: wb valid %b trap valid %b ready %b", wb_if.valid, trap_if.valid,
                 mma_if.ready);
        errors++;
      end
    end
    rst_n = 1'b1;
    force_offer = 1'b1;
    reset_at = 0;
  endtask

  initial begin
    load_vectors();
    errors = 0;
    cycle = 0;
    sent = 0;
    checked_words = 0;
    checked_traps = 0;
    stall_cycles = 0;
    held_input_cycles = 0;
    busy_cycles = 0;
    last_accept = 0;
    stream_first = 0;
    stream_last = 0;
    dropped = 0;
    wb_hold = 1'b0;
    force_offer = 1'b0;
    taken_tags = '0;
    foreach (tag_hits[k]) tag_hits[k] = 0;
    reset_at = (num_insns * 2) / 3;
    rst_n = 1'b0;
    idle_inputs();
    wb_if.ready = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    while (sent < num_insns || expect_q.size() != 0) begin
      @(negedge clk);
      cycle++;
      taken_tags = '0;

      // Traffic phases: a back-to-back stream first, then sparse input and backpressure
      if (sent < STREAM_INSNS) begin
        idle_pct  = 0;
        stall_pct = 0;
      end else begin
        idle_pct  = (sent % 400 < 200) ? 0 : 40;
        stall_pct = (sent % 600 < 300) ? 15 : 60;
      end

      // Reset in mid-traffic, then an instruction in the first cycle after it
      if (sent == reset_at && rst_n && expect_q.size() != 0) reset_in_traffic();

      wb_if.ready = ($urandom_range(0, 99) >= stall_pct);
      if (sent < num_insns && (mma_if.valid || force_offer || $urandom_range(0, 99) >= idle_pct))
        drive(sent);
      else idle_inputs();
      force_offer = 1'b0;

      #1;
      if ($isunknown(
              wb_if.valid
          ) || $isunknown(
              trap_if.valid
          ) || $isunknown(
              mma_if.ready
          ) || $isunknown(
              perf_if.mma_busy
          )) begin
        $display("ERROR: unknown handshake: wb valid %b trap valid %b ready %b busy %b",
                 wb_if.valid, trap_if.valid, mma_if.ready, perf_if.mma_busy);
        errors++;
      end
      check_trap_report();

      // Writeback, held stable under backpressure
      if (wb_if.valid) begin
        if (expect_q.size() == 0) begin
          $display("ERROR: writeback with no instruction outstanding");
          errors++;
        end else if (wb_hold && (wb_if.data !== held_data || wb_if.fflags !== held_flags ||
                                 wb_if.rd_we !== held_rd_we || wb_if.mask !== held_mask ||
                                 wb_if.warp !== held_warp)) begin
          $display("ERROR: writeback changed while held");
          errors++;
        end
        if (wb_if.ready && expect_q.size() != 0) begin
          check_writeback();
          wb_hold = 1'b0;
        end else begin
          wb_hold = 1'b1;
          held_data = wb_if.data;
          held_flags = wb_if.fflags;
          held_rd_we = wb_if.rd_we;
          held_mask = wb_if.mask;
          held_warp = wb_if.warp;
          stall_cycles++;
          if (mma_if.valid) held_input_cycles++;
        end
      end else if (wb_hold) begin
        $display("ERROR: writeback withdrawn while held");
        errors++;
        wb_hold = 1'b0;
      end

      // Busy and rate
      if (perf_if.mma_busy) begin
        busy_cycles++;
        if (expect_q.size() == 0 && !(mma_if.valid && mma_if.ready)) begin
          $display("ERROR: mma_busy with no accepted instruction in the pipe");
          errors++;
        end
      end else if (sent >= 2 && sent < STREAM_INSNS && expect_q.size() != 0) begin
        $display("ERROR: mma_busy low while instructions stream back to back");
        errors++;
      end
      if (mma_if.valid && mma_if.ready) begin
        if (sent != 0 && cycle - last_accept < 2) begin
          $display("ERROR: instructions accepted %0d cycles apart", cycle - last_accept);
          errors++;
        end
        if (sent >= 1 && sent < STREAM_INSNS && cycle - last_accept != 2 && last_accept != 0) begin
          $display(
              "ERROR: insn %0d accepted %0d cycles after the one before in the back-to-back stream",
              sent, cycle - last_accept);
          errors++;
        end
        if (sent == 0) stream_first = cycle;
        if (sent == STREAM_INSNS - 1) stream_last = cycle;
        last_accept = cycle;
        expect_q.push_back(sent);
        sent++;
      end
      if (errors > 20) $fatal(1, "too many errors");
    end

    repeat (20) @(negedge clk);
    #1;
    if (wb_if.valid || trap_if.valid || perf_if.mma_busy) begin
      $display("ERROR: activity after the last instruction");
      errors++;
    end
    // The mid-traffic reset may cut short the beats of the one instruction in them.
    if (busy_cycles > 2 * sent || busy_cycles + 2 < 2 * sent) begin
      $display("ERROR: mma_busy high in %0d cycles for %0d instructions", busy_cycles, sent);
      errors++;
    end
    for (int k = 0; k < NUM_TAGS; k++) begin
      if (tag_hits[k] == 0) begin
        $display("ERROR: cover tag %0d never checked", k);
        errors++;
      end
    end
    if (held_input_cycles == 0) begin
      $display("ERROR: no writeback was held with an instruction waiting");
      errors++;
    end
    $display(
        "tb_mma: %0d instructions, %0d words and %0d trap reports checked, %0d dropped by the reset",
        num_insns, checked_words, checked_traps, dropped);
    $display("tb_mma: %0d back-to-back instructions accepted in %0d cycles, %0d busy cycles",
             STREAM_INSNS, stream_last - stream_first + 1, busy_cycles);
    $display("tb_mma: %0d writeback stall cycles, %0d of them with an instruction waiting",
             stall_cycles, held_input_cycles);
    if (errors != 0) $fatal(1, "TEST FAILED with %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  // COVER POINTS
  logic wb_take;
  assign wb_take = wb_if.valid && wb_if.ready;

  c_fp16 :
  cover property (@(posedge clk) wb_take && taken_tags[TAG_FP16]);
  c_bf16 :
  cover property (@(posedge clk) wb_take && taken_tags[TAG_BF16]);
  c_rne :
  cover property (@(posedge clk) wb_take && taken_tags[TAG_RNE]);
  c_rtz :
  cover property (@(posedge clk) wb_take && taken_tags[TAG_RTZ]);
  c_rdn :
  cover property (@(posedge clk) wb_take && taken_tags[TAG_RDN]);
  c_rup :
  cover property (@(posedge clk) wb_take && taken_tags[TAG_RUP]);
  c_rmm :
  cover property (@(posedge clk) wb_take && taken_tags[TAG_RMM]);
  c_dynamic :
  cover property (@(posedge clk) wb_take && taken_tags[TAG_DYNAMIC]);
  c_dropped :
  cover property (@(posedge clk) wb_take && taken_tags[TAG_DROPPED]);
  c_cancelled :
  cover property (@(posedge clk) wb_take && taken_tags[TAG_CANCELLED]);
  c_overflow :
  cover property (@(posedge clk) wb_take && taken_tags[TAG_OVERFLOW]);
  c_subnormal :
  cover property (@(posedge clk) wb_take && taken_tags[TAG_SUBNORMAL]);
  c_underflow :
  cover property (@(posedge clk) wb_take && taken_tags[TAG_UNDERFLOW]);
  c_qnan :
  cover property (@(posedge clk) wb_take && taken_tags[TAG_QNAN]);
  c_snan :
  cover property (@(posedge clk) wb_take && taken_tags[TAG_SNAN]);
  c_inf_zero :
  cover property (@(posedge clk) wb_take && taken_tags[TAG_INF_ZERO]);
  c_inf_cancel :
  cover property (@(posedge clk) wb_take && taken_tags[TAG_INF_CANCEL]);
  c_inf_result :
  cover property (@(posedge clk) wb_take && taken_tags[TAG_INF_RESULT]);
  c_all_zero :
  cover property (@(posedge clk) wb_take && taken_tags[TAG_ALL_ZERO]);
  c_trap :
  cover property (@(posedge clk) trap_if.valid);
  c_half_hi :
  cover property (@(posedge clk) wb_take && taken_tags[TAG_HALF_HI]);
  c_held_stream :
  cover property (@(posedge clk) wb_if.valid && !wb_if.ready && mma_if.valid);

  // Watchdog
  int unsigned quiet_cycles;
  always @(posedge clk) begin
    if (wb_if.valid && wb_if.ready || mma_if.valid && mma_if.ready) quiet_cycles <= 0;
    else quiet_cycles <= quiet_cycles + 1;
    if (quiet_cycles > TIMEOUT_CYCLES) $fatal(1, "no progress for %0d cycles", TIMEOUT_CYCLES);
  end

endmodule
