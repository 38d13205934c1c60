// Unit testbench of the operand collector against a register-file model.
module tb_opc;

  import sct_cfg_pkg::*;
  import sct_pkg::*;

  localparam int unsigned NW = WARPS_PER_PARTITION;
  localparam int unsigned SLOTS = 64;
  localparam int unsigned PORTS = 5;
  localparam int unsigned BEAT_PORTS = 3;  // alu, fma and sfu send two beats
  localparam int unsigned PORT_MMA = 4;
  localparam int unsigned RANDOM_CYCLES = 20000;
  localparam int unsigned COLLECT_LIMIT = 400;
  localparam int unsigned STALL_CYCLES = 1500;
  localparam int unsigned DRAIN_LIMIT = 5000;
  localparam int unsigned PRESS_CYCLES = 1200;
  localparam int unsigned PRESS_WARP = 0;
  localparam int unsigned PRESS_BANK = 1;
  localparam int unsigned SFU_UNITS = 2;  // the scheduler's caps on units per pipe
  localparam int unsigned LSU_UNITS = 3;
  localparam int unsigned MOVE_TURN = NUM_CU - 1;  // moves of other units into one staging register
  localparam int unsigned READ_TURN = NUM_CU * 3 - 1;  // reads of other rows of one bank

  // CLOCK AND RESET
  logic clk;
  logic rst_n;
  int   cycle;

  initial clk = 1'b0;
  always #5 clk = !clk;

  // DUT
  sct_warp_ctl_if warp_ctl ();
  sct_issue_if issue ();
  sct_pipe_if pipe_port[BEAT_PORTS] ();
  sct_lsu_in_if lsu_port ();
  sct_mma_if mma_port ();
  sct_wb_if wb_port[PORTS] ();
  sct_retire_if retire ();
  sct_perf_part_if perf ();

  sct_opc #(
      .PARTITION(0)
  ) u_dut (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .warp_ctl(warp_ctl),
      .issue   (issue),
      .to_alu  (pipe_port[0]),
      .to_fma  (pipe_port[1]),
      .to_sfu  (pipe_port[2]),
      .to_lsu  (lsu_port),
      .to_mma  (mma_port),
      .wb_alu  (wb_port[0]),
      .wb_fma  (wb_port[1]),
      .wb_sfu  (wb_port[2]),
      .wb_lsu  (wb_port[3]),
      .wb_mma  (wb_port[4]),
      .retire  (retire),
      .perf    (perf)
  );

  // PORT MIRRORS
  logic                p_valid  [PORTS];
  logic                p_ready  [PORTS];
  logic                p_beat   [PORTS];
  lwarp_id_t           p_warp   [PORTS];
  uop_t                p_uop    [PORTS];
  word_t               p_pc     [PORTS];
  lane_mask_t          p_mask   [PORTS];
  logic                p_replay [PORTS];
  logic          [7:0] p_fcsr   [PORTS];
  fma_route_t          p_route  [PORTS];
  half_data_t          p_a      [PORTS];
  half_data_t          p_b      [PORTS];
  half_data_t          p_c      [PORTS];

  logic                w_valid  [PORTS];
  logic                w_ready  [PORTS];
  lwarp_id_t           w_warp   [PORTS];
  reg_t                w_rd     [PORTS];
  logic                w_rd_we  [PORTS];
  lane_mask_t          w_mask   [PORTS];
  logic                w_whole  [PORTS];
  warp_data_t          w_data   [PORTS];
  logic                w_last   [PORTS];
  retire_class_e       w_rclass [PORTS];
  logic          [4:0] w_fflags [PORTS];
  logic                w_fcsr_we[PORTS];
  logic          [7:0] w_fcsr   [PORTS];

  // The LSU port carries all 32 lanes in one transfer and no fcsr.
  assign p_valid[3]     = lsu_port.valid;
  assign p_beat[3]      = 1'b0;
  assign p_warp[3]      = lsu_port.warp;
  assign p_uop[3]       = lsu_port.uop;
  assign p_pc[3]        = lsu_port.pc;
  assign p_mask[3]      = lsu_port.mask;
  assign p_replay[3]    = lsu_port.replay;
  assign p_fcsr[3]      = '0;
  assign p_route[3]     = '0;
  assign p_a[3]         = lsu_port.a[HALF_LANES-1:0];
  assign p_b[3]         = lsu_port.b[HALF_LANES-1:0];
  assign p_c[3]         = '0;
  assign lsu_port.ready = p_ready[3];

  // The matrix port carries whole rows of a, b and c in one transfer.
  assign p_valid[4]     = mma_port.valid;
  assign p_beat[4]      = 1'b0;
  assign p_warp[4]      = mma_port.head.warp;
  assign p_uop[4]       = mma_port.head.uop;
  assign p_pc[4]        = mma_port.head.pc;
  assign p_mask[4]      = mma_port.head.mask;
  assign p_replay[4]    = mma_port.head.replay;
  assign p_fcsr[4]      = mma_port.head.fcsr;
  assign p_route[4]     = '0;
  assign p_a[4]         = mma_port.a[HALF_LANES-1:0];
  assign p_b[4]         = mma_port.b[HALF_LANES-1:0];
  assign p_c[4]         = mma_port.c[HALF_LANES-1:0];
  assign mma_port.ready = p_ready[4];

  for (genvar q = 0; q < PORTS; q++) begin : g_port
    if (q < BEAT_PORTS) begin : g_beats
      assign p_valid[q]         = pipe_port[q].valid;
      assign p_beat[q]          = pipe_port[q].beat;
      assign p_warp[q]          = pipe_port[q].head.warp;
      assign p_uop[q]           = pipe_port[q].head.uop;
      assign p_pc[q]            = pipe_port[q].head.pc;
      assign p_mask[q]          = pipe_port[q].head.mask;
      assign p_replay[q]        = pipe_port[q].head.replay;
      assign p_fcsr[q]          = pipe_port[q].head.fcsr;
      assign p_route[q]         = pipe_port[q].route;
      assign p_a[q]             = pipe_port[q].a;
      assign p_b[q]             = pipe_port[q].b;
      assign p_c[q]             = pipe_port[q].c;
      assign pipe_port[q].ready = p_ready[q];
    end

    assign wb_port[q].valid   = w_valid[q];
    assign wb_port[q].warp    = w_warp[q];
    assign wb_port[q].rd      = w_rd[q];
    assign wb_port[q].rd_we   = w_rd_we[q];
    assign wb_port[q].mask    = w_mask[q];
    assign wb_port[q].whole   = w_whole[q];
    assign wb_port[q].data    = w_data[q];
    assign wb_port[q].last    = w_last[q];
    assign wb_port[q].rclass  = w_rclass[q];
    assign wb_port[q].fflags  = w_fflags[q];
    assign wb_port[q].fcsr_we = w_fcsr_we[q];
    assign wb_port[q].fcsr    = w_fcsr[q];
    assign w_ready[q]         = wb_port[q].ready;
  end

  // BANK PORTS
  for (genvar k = 0; k < NUM_BANKS; k++) begin : g_bank_view
    assign bank_access[k] = u_dut.g_bank[k].u_ram.ce_i;
    assign bank_read[k] = u_dut.g_bank[k].u_ram.ce_i && !u_dut.g_bank[k].u_ram.we_i;
    assign bank_row[k] = int'(u_dut.g_bank[k].u_ram.addr_i);
  end

  // INSTRUCTIONS
  typedef struct {
    lwarp_id_t     warp;
    uop_t          uop;
    lane_mask_t    mask;
    logic          replay;
    mem_seq_t      seq;
    logic [7:0]    fcsr;
    int            pipe;
    int            chunks;    // writebacks, the last one retires
    lane_mask_t    chunk[4];
    bit            whole;
    bit            hold;      // writeback waits for release
    bit            trigger;   // its issue releases held writebacks
    retire_class_e rclass;
    logic [4:0]    fflags;
    logic          fcsr_we;
    logic [7:0]    new_fcsr;
  } inst_t;

  inst_t      insts             [int];
  mem_seq_t   mem_next          [WARPS_PER_PARTITION] = '{default: '0};  // next memory issue
  mem_seq_t   mem_sent          [WARPS_PER_PARTITION] = '{default: '0};  // next into the LSU
  int         mem_open          [WARPS_PER_PARTITION] = '{default: 0};  // not yet in the LSU
  int         lsu_in_order = 0;
  int         mem_waits = 0;  // cycles a memory instruction waited behind an older one
  warp_data_t exp_a             [int];
  warp_data_t exp_b             [int];
  warp_data_t exp_c             [int];
  int         wb_due            [int];
  int         next_id;

  // REGISTER FILE MODEL
  warp_data_t rf                [       NW]                                 [    SLOTS];
  lane_mask_t launch            [       NW];
  int         base              [       NW];
  int         nslots            [       NW];
  bit         live              [       NW];
  bit         pend              [       NW]                                 [    SLOTS];
  int         readers           [       NW]                                 [    SLOTS];
  int         in_flight         [       NW];

  // COLLECTOR AND PIPE STATE
  bit         cu_busy           [   NUM_CU];
  int         cu_inst           [   NUM_CU];
  int         cu_age            [   NUM_CU];
  int         cu_span           [   NUM_CU];  // every cycle since issue
  int         longest_span;
  int         wbq               [    PORTS]                                 [        $];
  bit         w_pres            [    PORTS];
  int         w_id              [    PORTS];
  int         w_chunk           [    PORTS];
  bit         rx_half           [    PORTS];
  int         rx_id             [    PORTS];
  half_data_t rx_a              [    PORTS];
  half_data_t rx_b              [    PORTS];
  half_data_t rx_c              [    PORTS];
  int         ready_pct         [    PORTS];
  bit         release_hold;

  // TURN ORDER
  // Operand reads are seen at the bank RAM ports and matched to the rows that the units wait
  // for, using the register layout (bank (n + l) mod 4, row 2g + fp).
  bit         bank_access       [NUM_BANKS];
  bit         bank_read         [NUM_BANKS];
  int         bank_row          [NUM_BANKS];
  bit         written           [       NW]                                 [    SLOTS];
  bit         op_wait           [   NUM_CU]                                 [        3];
  int         op_bank           [   NUM_CU]                                 [        3];
  int         op_row            [   NUM_CU]                                 [        3];
  int         op_passed         [   NUM_CU]                                 [        3];
  int         cu_done_at        [   NUM_CU];  // first complete cycle
  int         cu_passed         [   NUM_CU];
  int         most_reads_passed;
  int         most_moves_passed;
  bit         read_fresh        [NUM_BANKS];  // no operand read since reset
  bit         move_fresh        [    PORTS];  // no move since reset
  int         three_bank_reads;
  bit         banks_served      [   NUM_CU]                                 [NUM_BANKS];

  // ISSUE CONTROL
  bit         random_on;
  inst_t      directed_q        [        $];
  bit         issuing;
  inst_t      issuing_inst;
  int         issuing_id;
  int         issuing_cu;
  bit         init_on;
  int         init_warp_l;
  int         init_base;
  int         init_granules;
  lane_mask_t init_mask;

  // PIPE PRESSURE
  bit         press_on;
  int         press_pipe;
  bit         press_reads;
  int         press_moves;
  int         press_longest;

  // STATISTICS
  int         errors;
  int         operand_checks;
  int         mma_taken;  // matrix instructions checked on whole rows
  int         writes_done;
  int         partial_writes;
  int         zero_reads;
  int         conflicts;
  int         retired;
  int         same_cycle_reuse;
  int         read_after_retire;

  function automatic int slot_of(reg_t r);
    return {26'd0, r.fp, r.num};
  endfunction

  function automatic bit is_x0(reg_t r);
    return !r.fp && r.num == 5'd0;
  endfunction

  function automatic lane_mask_t random_subset(lane_mask_t from);
    lane_mask_t m;
    m = from & $urandom();
    if (m == '0) m = from & (from ^ (from - 1));  // lowest set lane
    return m;
  endfunction

  function automatic reg_t random_reg(int l);
    reg_t r;
    r.num = 5'($urandom_range(nslots[l] - 1));
    r.fp  = 1'($urandom_range(1));
    return r;
  endfunction

  task automatic fail(string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
  endtask

  // Operand routing of the FMA pipe's binary32 datapath, by the table of the FMA notes
  function automatic fma_route_t route_for(logic [5:0] func);
    bit fused;
    bit adds;
    bit muls;
    fused = func <= 6'd3;
    adds  = func inside {6'd4, 6'd5};
    muls  = func == 6'd6;
    return '{
        mul_a: fused || adds || muls,
        mul_b: fused || muls,
        mul_one: adds,
        add_a: !(fused || adds || muls),
        add_b: adds,
        add_c: fused
    };
  endfunction

  // HAZARD RULES
  // The testbench issues as the scheduler would: no source or destination with a write
  // outstanding, and no destination that an uncollected instruction still has to read.
  function automatic bit retiring_now(int l, reg_t r);
    for (int q = 0; q < PORTS; q++) begin
      if (retire.valid[q] && int'(retire.warp[q]) == l && retire.rd[q] == r && retire.rd_we[q])
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit src_blocked(int l, reg_t r);
    return pend[l][slot_of(r)] && !retiring_now(l, r);
  endfunction

  function automatic bit issue_ok(inst_t in);
    int l;
    l = int'(in.warp);
    if (!live[l]) return 1'b0;
    // The scheduler keeps at most four memory instructions of a warp before acceptance.
    if (in.pipe == 3 && mem_open[l] >= MEM_SLOTS) return 1'b0;
    if (in.uop.rs1_re && src_blocked(l, in.uop.rs1)) return 1'b0;
    if (in.uop.rs2_re && src_blocked(l, in.uop.rs2)) return 1'b0;
    if (in.uop.rs3_re && src_blocked(l, in.uop.rs3)) return 1'b0;
    if (in.uop.rd_we && !is_x0(in.uop.rd)) begin
      if (pend[l][slot_of(in.uop.rd)] || readers[l][slot_of(in.uop.rd)] != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic inst_t blank_inst();
    inst_t in;
    in.warp = '0;
    in.uop = '0;
    in.mask = '0;
    in.replay = 1'b0;
    in.seq = '0;
    in.fcsr = '0;
    in.pipe = 0;
    in.chunks = 0;
    for (int k = 0; k < 4; k++) in.chunk[k] = '0;
    in.whole = 1'b0;
    in.hold = 1'b0;
    in.trigger = 1'b0;
    in.rclass = RETIRE_OTHER;
    in.fflags = '0;
    in.fcsr_we = 1'b0;
    in.new_fcsr = '0;
    return in;
  endfunction

  function automatic inst_t random_inst();
    inst_t in;
    int l;
    int kind;
    do l = $urandom_range(NW - 1); while (!live[l]);
    in = blank_inst();
    in.warp = lwarp_id_t'(l);
    in.uop = uop_t'({$urandom(), $urandom(), $urandom(), $urandom()});
    kind = $urandom_range(99);
    in.pipe = kind < 35 ? 0 : kind < 65 ? 1 : kind < 75 ? 2 : kind < 90 ? 3 : 4;
    in.uop.pipe = pipe_e'(in.pipe);
    in.uop.trap = CAUSE_NONE;
    in.uop.rs1 = random_reg(l);
    in.uop.rs2 = random_reg(l);
    in.uop.rs3 = random_reg(l);
    in.uop.rs1_re = $urandom_range(99) < 85;
    in.uop.rs2_re = $urandom_range(99) < 70;
    in.uop.rs3_re = (in.pipe == 1 || in.pipe == PORT_MMA) && $urandom_range(99) < 60;
    if (in.uop.rs1_re && src_blocked(l, in.uop.rs1)) in.uop.rs1_re = 1'b0;
    if (in.uop.rs2_re && src_blocked(l, in.uop.rs2)) in.uop.rs2_re = 1'b0;
    if (in.uop.rs3_re && src_blocked(l, in.uop.rs3)) in.uop.rs3_re = 1'b0;
    in.uop.rd = random_reg(l);
    if ($urandom_range(99) < 5) in.uop.rd = '0;
    in.uop.rd_we = $urandom_range(99) < 85;
    if (in.uop.rd_we && !is_x0(
            in.uop.rd
        ) && (pend[l][slot_of(
            in.uop.rd
        )] || readers[l][slot_of(
            in.uop.rd
        )] != 0))
      in.uop.rd_we = 1'b0;
    kind = $urandom_range(99);
    in.mask = kind < 60 ? launch[l] : kind < 90 ? random_subset(launch[l]) :
        random_subset(launch[l] & ~(launch[l] - 1) | random_subset(launch[l]));
    in.replay = 1'($urandom_range(1));
    in.fcsr = 8'($urandom());
    in.rclass = retire_class_e'($urandom_range(3));
    in.fflags = 5'($urandom());
    in.fcsr_we = 1'($urandom_range(1));
    in.new_fcsr = 8'($urandom());
    in.whole = in.pipe != 3 || $urandom_range(1) == 1;
    in.chunks = 1;
    in.chunk[0] = in.mask;
    // Per-line load writebacks split the group into disjoint parts
    if (in.pipe == 3 && !in.whole) begin
      lane_mask_t rest;
      rest = in.mask;
      in.chunks = 0;
      while (rest != '0 && in.chunks < 3) begin
        in.chunk[in.chunks] = random_subset(rest);
        rest &= ~in.chunk[in.chunks];
        in.chunks++;
      end
      if (rest != '0) begin
        in.chunk[in.chunks] = rest;
        in.chunks++;
      end
    end
    return in;
  endfunction

  function automatic inst_t read_inst(int l, reg_t r1, reg_t r2, reg_t r3, int pipe);
    inst_t in;
    in = blank_inst();
    in.warp = lwarp_id_t'(l);
    in.pipe = pipe;
    in.uop.pipe = pipe_e'(pipe);
    in.uop.trap = CAUSE_NONE;
    in.uop.rs1 = r1;
    in.uop.rs2 = r2;
    in.uop.rs3 = r3;
    in.uop.rs1_re = 1'b1;
    in.uop.rs2_re = 1'b1;
    in.uop.rs3_re = pipe == 1 || pipe == PORT_MMA;
    in.mask = launch[l];
    in.whole = 1'b1;
    in.chunks = 1;
    in.chunk[0] = in.mask;
    return in;
  endfunction

  function automatic inst_t write_inst(int l, reg_t rd, lane_mask_t mask, int pipe, bit whole);
    inst_t in;
    in = blank_inst();
    in.warp = lwarp_id_t'(l);
    in.pipe = pipe;
    in.uop.pipe = pipe_e'(pipe);
    in.uop.trap = CAUSE_NONE;
    in.uop.rd = rd;
    in.uop.rd_we = 1'b1;
    in.mask = mask;
    in.whole = whole;
    in.chunks = 1;
    in.chunk[0] = mask;
    return in;
  endfunction

  function automatic reg_t xr(int n);
    reg_t r;
    r.fp  = 1'b0;
    r.num = 5'(n);
    return r;
  endfunction

  function automatic reg_t fr(int n);
    reg_t r;
    r.fp  = 1'b1;
    r.num = 5'(n);
    return r;
  endfunction

  // Registers of warp PRESS_WARP in one bank, four rows of its own for each unit, so that no
  // read of one unit is shared with another.
  function automatic reg_t bank_reg(int bank, int cu, int k);
    reg_t r;
    r.fp  = 1'(k >> 1);
    r.num = 5'(8 * cu + 4 * (k & 1) + ((bank - PRESS_WARP) & 3));
    return r;
  endfunction

  function automatic reg_t press_reg(int cu, int k);
    return bank_reg(PRESS_BANK, cu, k);
  endfunction

  // No result, so writebacks never take a bank from the reads.
  function automatic inst_t press_inst(int cu, int pipe, bit reads);
    inst_t in;
    in = blank_inst();
    in.warp = lwarp_id_t'(PRESS_WARP);
    in.uop = uop_t'({$urandom(), $urandom(), $urandom(), $urandom()});
    in.pipe = pipe;
    in.uop.pipe = pipe_e'(pipe);
    in.uop.trap = CAUSE_NONE;
    in.uop.rd_we = 1'b0;
    in.uop.rs1_re = 1'b0;
    in.uop.rs2_re = 1'b0;
    in.uop.rs3_re = 1'b0;
    if (reads) begin
      reg_t picks[$];
      int   skip;
      skip = $urandom_range(3);
      for (int k = 0; k < 4; k++) begin
        if (k != skip) picks.push_back(press_reg(cu, k));
      end
      picks.shuffle();
      in.uop.rs1 = picks[0];
      in.uop.rs2 = picks[1];
      in.uop.rs3 = picks[2];
      in.uop.rs1_re = 1'b1;
      in.uop.rs2_re = 1'b1;
      in.uop.rs3_re = pipe == 1 || pipe == PORT_MMA;
    end
    in.mask = launch[PRESS_WARP];
    in.replay = 1'($urandom_range(1));
    in.fcsr = 8'($urandom());
    in.rclass = retire_class_e'($urandom_range(3));
    in.fflags = 5'($urandom());
    in.fcsr_we = 1'($urandom_range(1));
    in.new_fcsr = 8'($urandom());
    in.whole = 1'b1;
    in.chunks = 1;
    in.chunk[0] = in.mask;
    return in;
  endfunction

  task automatic clear_state();
    insts.delete();
    exp_a.delete();
    exp_b.delete();
    exp_c.delete();
    wb_due.delete();
    directed_q.delete();
    for (int l = 0; l < NW; l++) begin
      live[l] = 1'b0;
      in_flight[l] = 0;
      mem_next[l] = '0;
      mem_sent[l] = '0;
      launch[l] = '0;
      base[l] = 0;
      nslots[l] = 0;
      for (int s = 0; s < SLOTS; s++) begin
        pend[l][s] = 1'b0;
        readers[l][s] = 0;
        written[l][s] = 1'b0;
        rf[l][s] = '0;
      end
    end
    for (int c = 0; c < NUM_CU; c++) begin
      cu_busy[c] = 1'b0;
      cu_age[c]  = 0;
      for (int o = 0; o < 3; o++) op_wait[c][o] = 1'b0;
    end
    for (int k = 0; k < NUM_BANKS; k++) read_fresh[k] = 1'b1;
    for (int q = 0; q < PORTS; q++) move_fresh[q] = 1'b1;
    for (int q = 0; q < PORTS; q++) begin
      wbq[q].delete();
      w_pres[q]  = 1'b0;
      rx_half[q] = 1'b0;
    end
    issuing = 1'b0;
    init_on = 1'b0;
    release_hold = 1'b0;
    press_on = 1'b0;
  endtask

  // DRIVER
  // Inputs change at the falling edge. The issue decision waits one step so that it sees
  // the retirements and collected strobes that the new writeback and ready values cause.
  always @(negedge clk) begin
    if (!rst_n) begin
      issue.valid = 1'b0;
      warp_ctl.init_valid = 1'b0;
      for (int q = 0; q < PORTS; q++) begin
        w_valid[q] = 1'b0;
        p_ready[q] = 1'b0;
      end
    end else begin
      warp_ctl.init_valid = init_on;
      warp_ctl.init_warp = global_of(0, lwarp_id_t'(init_warp_l));
      warp_ctl.init_mask = init_mask;
      warp_ctl.init_reg_base = GRANULE_W'(init_base);
      warp_ctl.init_regs = 7'(init_granules * 8);
      warp_ctl.init_pc = '0;

      for (int q = 0; q < PORTS; q++) p_ready[q] = $urandom_range(99) < ready_pct[q];

      for (int q = 0; q < PORTS; q++) begin
        if (!w_pres[q] && wbq[q].size() != 0) begin
          int id;
          id = wbq[q][0];
          if (wb_due[id] <= cycle && (!insts[id].hold || release_hold)) begin
            inst_t in;
            in = insts[id];
            w_pres[q] = 1'b1;
            w_id[q] = id;
            w_warp[q] = in.warp;
            w_rd[q] = in.uop.rd;
            w_rd_we[q] = in.uop.rd_we;
            w_mask[q] = in.chunk[w_chunk[q]];
            w_whole[q] = in.whole;
            for (int i = 0; i < WARP_SIZE; i++) w_data[q][i] = $urandom();
            w_last[q] = w_chunk[q] == in.chunks - 1;
            w_rclass[q] = in.rclass;
            w_fflags[q] = in.fflags;
            w_fcsr_we[q] = in.fcsr_we;
            w_fcsr[q] = in.new_fcsr;
          end
        end
        w_valid[q] = w_pres[q];
      end

      #1;
      issue.valid = 1'b0;
      begin
        int cu;
        cu = -1;
        for (int c = 0; c < NUM_CU; c++) begin
          if (cu < 0 && (!cu_busy[c] || issue.collected[c])) cu = c;
        end
        if (cu >= 0) begin
          inst_t in;
          bit    take;
          take = 1'b0;
          if (directed_q.size() != 0) begin
            in = directed_q[0];
            if (issue_ok(in)) begin
              take = 1'b1;
              void'(directed_q.pop_front());
            end
          end else if (press_on) begin
            in   = press_inst(cu, press_pipe, press_reads);
            take = issue_ok(in);
          end else if (random_on && $urandom_range(99) < 70) begin
            in   = random_inst();
            take = issue_ok(in);
          end
          if (take) begin
            issuing = 1'b1;
            issuing_inst = in;
            issuing_id = next_id;
            issuing_cu = cu;
            next_id++;
            issue.valid = 1'b1;
            issue.cu = cu_id_t'(cu);
            issue.warp = in.warp;
            issue.uop = in.uop;
            issue.pc = word_t'(issuing_id) << 2;
            issue.mask = in.mask;
            if (in.pipe == 3) begin
              in.seq = mem_next[int'(in.warp)];
              issuing_inst.seq = in.seq;
            end
            issue.replay = in.replay;
            issue.seq = in.seq;
            issue.fcsr = in.fcsr;
            if (cu_busy[cu]) same_cycle_reuse++;
          end
        end
      end
    end
  end

  // MONITOR
  function automatic bit complete(int c);
    for (int o = 0; o < 3; o++) begin
      if (op_wait[c][o]) return 1'b0;
    end
    return cycle >= cu_done_at[c];
  endfunction

  // A memory instruction waits while a unit or the issue register holds an older one of its warp.
  function automatic bit mem_behind(int c);
    inst_t in;
    if (!cu_busy[c]) return 1'b0;
    in = insts[cu_inst[c]];
    if (in.pipe != 3) return 1'b0;
    for (int d = 0; d < NUM_CU; d++) begin
      if (d != c && cu_busy[d] && insts[cu_inst[d]].pipe == 3 && insts[cu_inst[d]].warp == in.warp &&
          seq_older(insts[cu_inst[d]].seq, in.seq))
        return 1'b1;
    end
    return issue.valid && issue.uop.pipe == PIPE_LSU && issue.warp == in.warp &&
        seq_older(issue.seq, in.seq);
  endfunction

  // The staging register takes a unit when it is empty or sends its last beat.
  function automatic bit stage_free(int q);
    return !p_valid[q] || (p_ready[q] && (q >= BEAT_PORTS || p_beat[q]));
  endfunction

  task automatic check_operand(string name, int id, int q, warp_data_t got, warp_data_t want);
    lane_mask_t lanes;
    lanes = launch[int'(insts[id].warp)];
    for (int i = 0; i < WARP_SIZE; i++) begin
      if (lanes[i] && got[i] !== want[i])
        fail($sformatf(
             "pipe %0d inst %0d operand %s lane %0d: got %08x want %08x",
             q,
             id,
             name,
             i,
             got[i],
             want[i]
             ));
    end
    operand_checks++;
  endtask

  function automatic warp_data_t snapshot(int l, reg_t r, bit re);
    if (!re || is_x0(r)) return '0;
    return rf[l][slot_of(r)];
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      // Writebacks and retirements
      for (int q = 0; q < PORTS; q++) begin
        bit hs;
        hs = w_valid[q] && w_ready[q];
        if (w_ready[q] && !w_valid[q]) fail($sformatf("wb %0d ready without valid", q));
        if (retire.valid[q] !== (hs && w_last[q]))
          fail($sformatf(
               "wb %0d retire %0b for handshake %0b last %0b", q, retire.valid[q], hs, w_last[q]));
        if (hs) begin
          int id;
          inst_t in;
          int l;
          id = w_id[q];
          in = insts[id];
          l  = int'(in.warp);
          if (in.uop.rd_we && !is_x0(in.uop.rd)) begin
            lane_mask_t wmask;
            wmask = w_mask[q];
            for (int i = 0; i < WARP_SIZE; i++) begin
              if (wmask[i]) rf[l][slot_of(in.uop.rd)][i] = w_data[q][i];
            end
            writes_done++;
            if ((wmask | (w_whole[q] ? ~launch[l] : '0)) != '1) partial_writes++;
            if ((wmask | (w_whole[q] ? ~launch[l] : '0)) != '0)
              written[l][slot_of(in.uop.rd)] = 1'b1;
          end
          if (w_last[q]) begin
            if (retire.warp[q] != in.warp || retire.rd[q] != in.uop.rd ||
                retire.rd_we[q] != in.uop.rd_we || retire.rclass[q] != in.rclass ||
                retire.fflags[q] != in.fflags || retire.fcsr_we[q] != in.fcsr_we ||
                retire.fcsr[q] != in.new_fcsr)
              fail($sformatf("retire %0d fields differ for inst %0d", q, id));
            if (in.uop.rd_we && !is_x0(in.uop.rd)) pend[l][slot_of(in.uop.rd)] = 1'b0;
            in_flight[l]--;
            retired++;
            void'(wbq[q].pop_front());
            insts.delete(id);
            exp_a.delete(id);
            exp_b.delete(id);
            exp_c.delete(id);
            wb_due.delete(id);
            w_chunk[q] = 0;
          end else begin
            w_chunk[q]++;
          end
          w_pres[q] = 1'b0;
        end
      end

      // Bank reads in turn
      // A read that no operand waits for is the first cycle of a merge. The first operand read
      // after reset goes to the lowest waiting slot.
      for (int c = 0; c < NUM_CU; c++) begin
        for (int k = 0; k < NUM_BANKS; k++) banks_served[c][k] = 1'b0;
      end
      for (int k = 0; k < NUM_BANKS; k++) begin
        bit operand_read;
        int first_slot;
        operand_read = 1'b0;
        first_slot   = -1;
        for (int c = 0; c < NUM_CU; c++) begin
          for (int o = 0; o < 3; o++) begin
            if (cu_busy[c] && op_wait[c][o] && op_bank[c][o] == k) begin
              if (!bank_access[k])
                fail($sformatf("bank %0d idle while unit %0d operand %0d waits", k, c, o));
              if (bank_read[k] && op_row[c][o] == bank_row[k]) operand_read = 1'b1;
              if (first_slot < 0) first_slot = 3 * c + o;
            end
          end
        end
        if (operand_read && read_fresh[k]) begin
          read_fresh[k] = 1'b0;
          if (op_row[first_slot/3][first_slot%3] != bank_row[k])
            fail($sformatf("first read of bank %0d after reset skips slot %0d", k, first_slot));
        end
        if (operand_read) begin
          for (int c = 0; c < NUM_CU; c++) begin
            for (int o = 0; o < 3; o++) begin
              if (cu_busy[c] && op_wait[c][o] && op_bank[c][o] == k) begin
                if (op_row[c][o] == bank_row[k]) begin
                  op_wait[c][o] = 1'b0;
                  banks_served[c][k] = 1'b1;
                  if (cycle + 1 > cu_done_at[c]) cu_done_at[c] = cycle + 1;
                end else begin
                  op_passed[c][o]++;
                  if (op_passed[c][o] > most_reads_passed) most_reads_passed = op_passed[c][o];
                  if (op_passed[c][o] == READ_TURN + 1)
                    fail($sformatf(
                         "unit %0d operand %0d passed over by %0d reads of bank %0d",
                         c,
                         o,
                         op_passed[c][o],
                         k
                         ));
                end
              end
            end
          end
        end
      end

      for (int c = 0; c < NUM_CU; c++) begin
        int served;
        served = 0;
        for (int k = 0; k < NUM_BANKS; k++) served += int'(banks_served[c][k]);
        if (served == 3) three_bank_reads++;
      end

      // Moves in turn
      // The first move into a staging register after reset takes the lowest complete unit.
      for (int q = 0; q < PORTS; q++) begin
        int first_unit;
        first_unit = -1;
        for (int c = NUM_CU - 1; c >= 0; c--) begin
          if (cu_busy[c] && complete(c) && insts[cu_inst[c]].pipe == q && !mem_behind(c))
            first_unit = c;
        end
        if (move_fresh[q] && first_unit >= 0 && issue.collected != '0) begin
          for (int d = 0; d < NUM_CU; d++) begin
            if (issue.collected[d] && cu_busy[d] && insts[cu_inst[d]].pipe == q) begin
              move_fresh[q] = 1'b0;
              if (d != first_unit)
                fail($sformatf(
                     "first move into pipe %0d after reset takes unit %0d before %0d",
                     q,
                     d,
                     first_unit
                     ));
            end
          end
        end
      end

      for (int c = 0; c < NUM_CU; c++) begin
        if (mem_behind(c)) begin
          cu_passed[c] = 0;
          if (issue.collected[c]) fail($sformatf("unit %0d moved ahead of an older memory instruction", c));
          mem_waits++;
        end else if (cu_busy[c] && !issue.collected[c] && complete(c)) begin
          int q;
          bit moved;
          q = insts[cu_inst[c]].pipe;
          moved = 1'b0;
          for (int d = 0; d < NUM_CU; d++) begin
            if (issue.collected[d] && cu_busy[d] && insts[cu_inst[d]].pipe == q) begin
              moved = 1'b1;
              cu_passed[c]++;
              if (cu_passed[c] > most_moves_passed) most_moves_passed = cu_passed[c];
              if (cu_passed[c] == MOVE_TURN + 1)
                fail($sformatf("unit %0d passed over by %0d moves into pipe %0d", c, cu_passed[c], q
                     ));
            end
          end
          if (!moved && stage_free(q))
            fail($sformatf("unit %0d complete but not moved into the free pipe %0d", c, q));
        end
      end

      // Collected units
      for (int c = 0; c < NUM_CU; c++) begin
        if (issue.collected[c]) begin
          if (cu_busy[c] && !complete(c)) fail($sformatf("unit %0d moved before complete", c));
          if (!cu_busy[c]) begin
            fail($sformatf("collected strobe for idle unit %0d", c));
          end else begin
            int id;
            inst_t in;
            int l;
            id = cu_inst[c];
            in = insts[id];
            l = int'(in.warp);
            exp_a[id] = snapshot(l, in.uop.rs1, in.uop.rs1_re);
            exp_b[id] = snapshot(l, in.uop.rs2, in.uop.rs2_re);
            exp_c[id] = (in.pipe == 1 || in.pipe == PORT_MMA) ?
                snapshot(l, in.uop.rs3, in.uop.rs3_re) : '0;
            if (in.uop.rs1_re) readers[l][slot_of(in.uop.rs1)]--;
            if (in.uop.rs2_re) readers[l][slot_of(in.uop.rs2)]--;
            if (in.uop.rs3_re) readers[l][slot_of(in.uop.rs3)]--;
            cu_busy[c] = 1'b0;
            if (cu_span[c] > longest_span) longest_span = cu_span[c];
          end
        end

        // A full staging register that does not drain this cycle holds a unit of its pipe
        // legally, so the cycle does not count.
        if (cu_busy[c]) begin
          int q;
          q = insts[cu_inst[c]].pipe;
          cu_span[c]++;
          if (stage_free(q)) begin
            cu_age[c]++;
            if (cu_age[c] == COLLECT_LIMIT) fail($sformatf("unit %0d never collected", c));
          end
          if (press_on && cu_age[c] > press_longest) press_longest = cu_age[c];
        end
      end

      // Issue
      if (issue.valid) begin
        int l;
        inst_t in;
        in = issuing_inst;
        l  = int'(in.warp);
        if (cu_busy[issuing_cu]) fail("issue into a busy unit");
        cu_busy[issuing_cu] = 1'b1;
        cu_inst[issuing_cu] = issuing_id;
        cu_age[issuing_cu] = 0;
        cu_span[issuing_cu] = 0;
        cu_done_at[issuing_cu] = cycle + 1;
        cu_passed[issuing_cu] = 0;
        insts[issuing_id] = in;
        if (in.uop.rs1_re) readers[l][slot_of(in.uop.rs1)]++;
        if (in.uop.rs2_re) readers[l][slot_of(in.uop.rs2)]++;
        if (in.uop.rs3_re) readers[l][slot_of(in.uop.rs3)]++;
        for (int o = 0; o < 3; o++) begin
          reg_t r;
          bit   re;
          int   granule;
          r  = o == 0 ? in.uop.rs1 : o == 1 ? in.uop.rs2 : in.uop.rs3;
          re = o == 0 ? in.uop.rs1_re : o == 1 ? in.uop.rs2_re : in.uop.rs3_re;
          if (re && retiring_now(l, r)) read_after_retire++;
          granule = (base[l] + int'(r.num[4:2])) % (1 << GRANULE_W);
          op_wait[issuing_cu][o] = re && !is_x0(r) && written[l][slot_of(r)];
          op_bank[issuing_cu][o] = (int'(r.num) + l) % NUM_BANKS;
          op_row[issuing_cu][o] = 2 * granule + int'(r.fp);
          op_passed[issuing_cu][o] = 0;
        end
        if (in.uop.rd_we && !is_x0(in.uop.rd)) pend[l][slot_of(in.uop.rd)] = 1'b1;
        in_flight[l]++;
        if (in.pipe == 3) begin
          mem_next[l] = mem_seq_t'(mem_next[l] + 1'b1);
          mem_open[l]++;
        end
        if (in.trigger) release_hold = 1'b1;
        issuing = 1'b0;
      end

      // Pipe beats
      for (int q = 0; q < PORTS; q++) begin
        if (p_valid[q] && p_ready[q]) begin
          int id;
          id = int'(p_pc[q] >> 2);
          if (press_on && q == press_pipe && (q >= BEAT_PORTS || p_beat[q])) press_moves++;
          if (p_beat[q] != rx_half[q])
            fail($sformatf("pipe %0d beat %0b out of order", q, p_beat[q]));
          if (!insts.exists(id)) begin
            fail($sformatf("pipe %0d got unknown instruction %0d", q, id));
          end else begin
            inst_t in;
            in = insts[id];
            if (in.pipe != q || p_warp[q] != in.warp || p_uop[q] != in.uop ||
                p_mask[q] != in.mask || p_replay[q] != in.replay ||
                (q != 3 && p_fcsr[q] != in.fcsr))
              fail($sformatf("pipe %0d head of inst %0d differs", q, id));
            if (q == 1 && p_route[q] != route_for(in.uop.func))
              fail($sformatf("pipe %0d routing of inst %0d is %06b, want %06b", q, id, p_route[q],
                             route_for(in.uop.func)));
            if (!exp_a.exists(id))
              fail($sformatf("pipe %0d got inst %0d before collection", q, id));
          end
          if (q == 3) begin
            // A warp's memory instructions reach the LSU in issue order.
            if (lsu_port.seq != mem_sent[int'(lsu_port.warp)])
              fail($sformatf("LSU got number %0d of warp %0d, expected %0d", lsu_port.seq,
                             lsu_port.warp, mem_sent[int'(lsu_port.warp)]));
            if (insts.exists(id) && lsu_port.seq != insts[id].seq)
              fail($sformatf("LSU number of inst %0d differs", id));
            mem_sent[int'(lsu_port.warp)] = mem_seq_t'(lsu_port.seq + 1'b1);
            mem_open[int'(lsu_port.warp)]--;
            lsu_in_order++;
            if (insts.exists(id) && exp_a.exists(id)) begin
              check_operand("a", id, q, lsu_port.a, exp_a[id]);
              check_operand("b", id, q, lsu_port.b, exp_b[id]);
              if (exp_a[id] == '0 && insts[id].uop.rs1_re) zero_reads++;
              wbq[q].push_back(id);
              wb_due[id] = cycle + $urandom_range(4);
            end
          end else if (q == PORT_MMA) begin
            if (insts.exists(id) && exp_a.exists(id)) begin
              check_operand("a", id, q, mma_port.a, exp_a[id]);
              check_operand("b", id, q, mma_port.b, exp_b[id]);
              check_operand("c", id, q, mma_port.c, exp_c[id]);
              if (exp_a[id] == '0 && insts[id].uop.rs1_re) zero_reads++;
              mma_taken++;
              wbq[q].push_back(id);
              wb_due[id] = cycle + $urandom_range(4);
            end
          end else if (!p_beat[q]) begin
            rx_half[q] = 1'b1;
            rx_id[q] = id;
            rx_a[q] = p_a[q];
            rx_b[q] = p_b[q];
            rx_c[q] = p_c[q];
          end else begin
            rx_half[q] = 1'b0;
            if (rx_id[q] != id) fail($sformatf("pipe %0d beats of two instructions", q));
            if (insts.exists(id) && exp_a.exists(id)) begin
              check_operand("a", id, q, {p_a[q], rx_a[q]}, exp_a[id]);
              check_operand("b", id, q, {p_b[q], rx_b[q]}, exp_b[id]);
              check_operand("c", id, q, {p_c[q], rx_c[q]}, exp_c[id]);
              if (exp_a[id] == '0 && insts[id].uop.rs1_re) zero_reads++;
              wbq[q].push_back(id);
              wb_due[id] = cycle + $urandom_range(4);
            end
          end
        end
      end

      // Warp launch
      if (warp_ctl.init_valid) begin
        int l;
        l = init_warp_l;
        launch[l] = init_mask;
        base[l] = init_base;
        nslots[l] = init_granules * 4;
        for (int s = 0; s < SLOTS; s++) begin
          rf[l][s] = '0;
          written[l][s] = 1'b0;
        end
        init_on = 1'b0;
      end

      if (perf.bank_conflict) conflicts++;
    end
  end

  // SEQUENCES
  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic launch_warp(int l, int granule, int granules, lane_mask_t mask);
    live[l] = 1'b0;
    @(negedge clk);
    while (in_flight[l] != 0) @(negedge clk);
    init_warp_l   = l;
    init_base     = granule;
    init_granules = granules;
    init_mask     = mask;
    init_on       = 1'b1;
    while (init_on) @(posedge clk);
    live[l] = 1'b1;
  endtask

  task automatic drain();
    int waited;
    waited = 0;
    while (directed_q.size() != 0 || insts.size() != 0 || issuing) begin
      @(posedge clk);
      waited++;
      if (waited == DRAIN_LIMIT) begin
        fail($sformatf("drain stuck with %0d instructions", insts.size()));
        break;
      end
    end
  endtask

  task automatic read_all();
    for (int l = 0; l < NW; l++) begin
      if (live[l]) begin
        for (int s = 0; s < nslots[l]; s++) begin
          directed_q.push_back(read_inst(l, xr(s), fr(s), fr((s + 1) % nslots[l]), 1));
        end
      end
    end
    drain();
  endtask

  // Every unit that may hold an instruction of pipe q keeps asking for it while the stream
  // lasts. Below the scheduler's cap for the pipe, the lowest units are first parked on a
  // stalled ALU, so the highest unit always takes part.
  task automatic press(int q, bit reads);
    int eligible;
    int waited;
    eligible = q == 2 ? SFU_UNITS : q == 3 ? LSU_UNITS : NUM_CU;
    drain();
    for (int p = 0; p < PORTS; p++) ready_pct[p] = 100;
    ready_pct[q] = 0;
    if (eligible < NUM_CU) begin
      ready_pct[0] = 0;
      for (int i = 0; i <= NUM_CU - eligible; i++) directed_q.push_back(press_inst(0, 0, 1'b0));
    end
    for (int i = 0; i <= eligible; i++) directed_q.push_back(press_inst(0, q, 1'b0));

    waited = 0;
    while (directed_q.size() != 0 || issuing || cu_busy.and() == 1'b0) begin
      @(posedge clk);
      waited++;
      if (waited == DRAIN_LIMIT) break;
    end
    for (int c = 0; c < NUM_CU; c++) begin
      if (!cu_busy[c] || insts[cu_inst[c]].pipe != (c < NUM_CU - eligible ? 0 : q))
        fail($sformatf("pipe %0d pressure setup left unit %0d wrong", q, c));
    end

    press_pipe = q;
    press_reads = reads;
    press_moves = 0;
    press_longest = 0;
    press_on = 1'b1;
    ready_pct[q] = 100;
    wait_cycles(PRESS_CYCLES);
    press_on = 1'b0;
    ready_pct[0] = 100;
    drain();
    $display("pipe %0d pressure, reads %0b: %0d instructions, longest counted wait %0d cycles", q,
             reads, press_moves, press_longest);
    if (press_moves < PRESS_CYCLES / 4)
      fail($sformatf("pipe %0d pressure moved only %0d instructions", q, press_moves));
  endtask

  // Merges on the writeback ports hold a bank while four FMA instructions issue, so that every
  // operand waits when the bank opens. No merge goes to the FMA pipe, so the first FMA moves
  // after reset are the four units. With one_row every operand names the same register and one
  // read completes all four units at once.
  task automatic hold_and_read(int bank, bit one_row);
    int pipes[NUM_CU] = '{0, 2, 3, 0};
    for (int q = 0; q < PORTS; q++) ready_pct[q] = 100;
    release_hold = 1'b0;
    for (int c = 0; c < NUM_CU; c++) begin
      inst_t wr;
      wr = write_inst(PRESS_WARP, bank_reg(bank, c, 3), 32'h0000_ffff, pipes[c], 1'b1);
      wr.hold = 1'b1;
      directed_q.push_back(wr);
    end
    while (wbq[0].size() + wbq[1].size() + wbq[2].size() + wbq[3].size() < NUM_CU) @(posedge clk);
    for (int c = 0; c < NUM_CU; c++) begin
      inst_t rd;
      if (one_row) begin
        rd = read_inst(PRESS_WARP, bank_reg(bank, 0, 0), bank_reg(bank, 0, 0), bank_reg(bank, 0, 0),
                       1);
      end else begin
        rd = read_inst(PRESS_WARP, bank_reg(bank, c, 0), bank_reg(bank, c, 1), bank_reg(bank, c, 2),
                       1);
      end
      rd.trigger = c == 0;
      directed_q.push_back(rd);
    end
    drain();
    release_hold = 1'b0;
  endtask

  // Granules per warp, 32 for every eight warps, the base granules running upwards.
  int granule_plan[8] = '{8, 4, 4, 2, 4, 4, 2, 4};

  task automatic launch_all();
    int g;
    g = 0;
    for (int l = 0; l < NW; l++) begin
      int n;
      lane_mask_t mask;
      n = granule_plan[l%8];
      mask = '1;
      if (l == NW - 1) mask = 32'h0001_ffff;
      else if (l == 2) mask = 32'h7fff_ffff;
      launch_warp(l, g, n, mask);
      g += n;
    end
  endtask

  // Reset ends just after a rising edge, so the launch driven at the next falling edge
  // lands in the first cycle out of reset.
  task automatic first_launch();
    init_warp_l   = 0;
    init_base     = 0;
    init_granules = granule_plan[0];
    init_mask     = '1;
    init_on       = 1'b1;
    @(posedge clk);
    #1 rst_n = 1'b1;
    while (init_on) @(posedge clk);
    live[0] = 1'b1;
  endtask

  int conflicts_before;

  initial begin
    rst_n = 1'b0;
    cycle = 0;
    next_id = 1;
    errors = 0;
    most_reads_passed = 0;
    most_moves_passed = 0;
    three_bank_reads = 0;
    for (int q = 0; q < PORTS; q++) begin
      ready_pct[q] = 70;
      w_chunk[q]   = 0;
      w_valid[q]   = 1'b0;
      p_ready[q]   = 1'b0;
    end
    clear_state();
    issue.valid = 1'b0;
    warp_ctl.init_valid = 1'b0;
    warp_ctl.abort = '0;
    random_on = 1'b0;
    wait_cycles(4);
    first_launch();
    launch_all();

    // Random traffic with backpressure
    $display("random traffic");
    random_on = 1'b1;
    wait_cycles(RANDOM_CYCLES / 2);
    for (int q = 0; q < PORTS; q++) ready_pct[q] = 100;
    wait_cycles(RANDOM_CYCLES / 4);
    for (int q = 0; q < PORTS; q++) ready_pct[q] = 30 + 20 * q;
    wait_cycles(RANDOM_CYCLES / 4);
    random_on = 1'b0;
    drain();
    for (int q = 0; q < PORTS; q++) ready_pct[q] = 80;
    read_all();

    // An LSU that refuses its input for longer than the collection bound
    $display("long LSU stall");
    longest_span = 0;
    random_on = 1'b1;
    ready_pct[3] = 0;
    wait_cycles(STALL_CYCLES);
    ready_pct[3] = 80;
    wait_cycles(200);
    random_on = 1'b0;
    drain();
    read_all();
    $display("longest unit wait behind the stalled LSU %0d cycles", longest_span);
    if (longest_span < STALL_CYCLES / 2)
      fail($sformatf("longest unit wait %0d cycles behind the stalled LSU", longest_span));

    // Relaunch idle warps in mid-traffic
    $display("relaunch under traffic");
    random_on = 1'b1;
    for (int n = 0; n < 6; n++) begin
      int l;
      wait_cycles(300);
      l = $urandom_range(NW - 1);
      launch_warp(l, base[l], nslots[l] / 4, n[0] ? 32'hffff_ffff : 32'h0000_0fff);
    end
    wait_cycles(500);
    random_on = 1'b0;
    drain();
    read_all();

    // Three sources in one bank while a writeback targets it
    $display("three sources in one bank");
    launch_warp(0, 0, 8, '1);
    directed_q.push_back(write_inst(0, xr(4), '1, 0, 1'b1));
    directed_q.push_back(write_inst(0, xr(8), '1, 1, 1'b1));
    directed_q.push_back(write_inst(0, fr(12), '1, 2, 1'b1));
    directed_q.push_back(write_inst(0, xr(16), '1, 0, 1'b1));
    drain();
    for (int q = 0; q < PORTS; q++) ready_pct[q] = 100;
    begin
      inst_t wr;
      inst_t rd3;
      wr = write_inst(0, xr(16), 32'h00ff_ff00, 0, 1'b1);
      wr.hold = 1'b1;
      release_hold = 1'b0;
      directed_q.push_back(wr);
      while (wbq[0].size() == 0) @(posedge clk);
      conflicts_before = conflicts;
      rd3 = read_inst(0, xr(4), xr(8), fr(12), 1);
      rd3.trigger = 1'b1;
      directed_q.push_back(rd3);
      drain();
      // Bank 0 serves the merge for two cycles and then one read per cycle.
      if (conflicts - conflicts_before < 4)
        fail($sformatf("expected at least 4 conflict cycles, saw %0d", conflicts - conflicts_before
             ));
      release_hold = 1'b0;
    end
    directed_q.push_back(read_inst(0, xr(16), xr(4), fr(12), 1));
    drain();

    // One register as every source
    $display("one register as every source");
    conflicts_before = conflicts;
    directed_q.push_back(read_inst(0, xr(4), xr(4), xr(4), 1));
    drain();
    if (conflicts != conflicts_before)
      fail($sformatf(
           "one bank access should serve all three sources, saw %0d conflict cycles",
           conflicts - conflicts_before
           ));

    // Back-to-back merges into one row
    $display("back-to-back merges");
    launch_warp(1, 8, 4, '1);
    directed_q.push_back(write_inst(1, xr(5), '1, 0, 1'b1));
    drain();
    begin
      inst_t ld;
      ld = write_inst(1, xr(5), '1, 3, 1'b0);
      ld.chunks = 4;
      ld.chunk[0] = 32'h0000_00ff;
      ld.chunk[1] = 32'h0000_ff00;
      ld.chunk[2] = 32'h00ff_0000;
      ld.chunk[3] = 32'hff00_0000;
      directed_q.push_back(ld);
      ld.uop.rd   = fr(5);
      ld.chunk[0] = 32'h8000_0001;
      ld.chunk[1] = 32'h4000_0002;
      ld.chunk[2] = 32'h3fff_fffc;
      ld.chunks   = 3;
      directed_q.push_back(write_inst(1, fr(5), '1, 1, 1'b1));
      directed_q.push_back(ld);
    end
    drain();
    directed_q.push_back(read_inst(1, xr(5), fr(5), xr(5), 1));
    drain();

    // First partial write of an unwritten register
    $display("first partial write");
    launch_warp(2, 12, 4, '1);
    directed_q.push_back(write_inst(2, xr(6), '1, 0, 1'b1));
    directed_q.push_back(write_inst(2, fr(6), '1, 1, 1'b1));
    drain();
    launch_warp(2, 12, 4, '1);
    directed_q.push_back(write_inst(2, xr(6), 32'h0000_00f0, 0, 1'b1));
    directed_q.push_back(write_inst(2, fr(6), 32'h8000_0000, 3, 1'b0));
    drain();
    directed_q.push_back(read_inst(2, xr(6), fr(6), fr(6), 1));
    drain();

    // Partial last warp
    $display("partial last warp");
    launch_warp(3, 16, 2, 32'h0000_07ff);
    directed_q.push_back(write_inst(3, xr(7), 32'h0000_07ff, 0, 1'b1));
    directed_q.push_back(write_inst(3, xr(3), 32'h0000_0003, 3, 1'b0));
    drain();
    directed_q.push_back(write_inst(3, xr(3), 32'h0000_07f0, 3, 1'b0));
    directed_q.push_back(write_inst(3, fr(7), 32'h0000_0001, 2, 1'b1));
    drain();
    directed_q.push_back(read_inst(3, xr(7), xr(3), fr(7), 1));
    drain();

    // Every unit of a pipe always asking
    $display("pipe pressure");
    launch_warp(PRESS_WARP, 0, 8, '1);
    for (int c = 0; c < NUM_CU; c++) begin
      for (int k = 0; k < 4; k++) begin
        directed_q.push_back(write_inst(PRESS_WARP, press_reg(c, k), '1, 0, 1'b1));
      end
    end
    for (int q = 0; q < PORTS; q++) press(q, 1'b0);
    press(1, 1'b1);
    press(0, 1'b1);

    // Twelve operands waiting for one bank, so the last one served sees the other 11 reads
    $display("full bank turn");
    begin
      int most_before;
      most_before = most_reads_passed;
      most_reads_passed = 0;
      hold_and_read(PRESS_BANK, 1'b0);
      $display("full bank turn: last operand passed over by %0d reads", most_reads_passed);
      if (most_reads_passed != READ_TURN)
        fail($sformatf("full bank turn reached %0d reads of other rows", most_reads_passed));
      if (most_before > most_reads_passed) most_reads_passed = most_before;
    end
    for (int q = 0; q < PORTS; q++) ready_pct[q] = 80;
    read_all();

    // Picks after reset
    // Four units of one pipe complete together, then twelve slots of a second bank wait at once.
    $display("picks after reset");
    @(negedge clk);
    rst_n = 1'b0;
    wait_cycles(3);
    clear_state();
    for (int q = 0; q < PORTS; q++) w_chunk[q] = 0;
    first_launch();
    for (int b = PRESS_BANK; b <= PRESS_BANK + 1; b++) begin
      for (int c = 0; c < NUM_CU; c++) begin
        for (int k = 0; k < 4; k++) begin
          directed_q.push_back(write_inst(PRESS_WARP, bank_reg(b, c, k), '1, 0, 1'b1));
        end
      end
    end
    drain();
    hold_and_read(PRESS_BANK, 1'b1);
    hold_and_read(PRESS_BANK + 1, 1'b0);
    for (int p = 0; p < 2; p++) begin
      if (read_fresh[PRESS_BANK+p])
        fail($sformatf("no read of bank %0d after reset", PRESS_BANK + p));
    end
    if (move_fresh[1]) fail("no move into the FMA pipe after reset");
    launch_all();
    for (int q = 0; q < PORTS; q++) ready_pct[q] = 80;
    read_all();

    // Reset in mid-traffic
    $display("reset under traffic");
    random_on = 1'b1;
    for (int q = 0; q < PORTS; q++) ready_pct[q] = 60;
    wait_cycles(700);
    @(negedge clk);
    rst_n = 1'b0;
    wait_cycles(3);
    random_on = 1'b0;
    clear_state();
    for (int q = 0; q < PORTS; q++) w_chunk[q] = 0;
    first_launch();
    launch_all();
    read_all();
    random_on = 1'b1;
    wait_cycles(3000);
    random_on = 1'b0;
    drain();
    read_all();

    $display("operand checks %0d, writes %0d (partial %0d), retired %0d", operand_checks,
             writes_done, partial_writes, retired);
    $display("zero reads %0d, conflict cycles %0d, unit reuse in collected cycle %0d", zero_reads,
             conflicts, same_cycle_reuse);
    $display("reads issued in their source's retire cycle %0d", read_after_retire);
    $display("most passed over: %0d reads of other rows, %0d moves of other units",
             most_reads_passed, most_moves_passed);
    $display("units read from three banks in one cycle %0d", three_bank_reads);
    $display("memory instructions into the LSU %0d, cycles behind an older one %0d", lsu_in_order,
             mem_waits);
    $display("matrix instructions checked on whole rows %0d", mma_taken);
    if (most_moves_passed != MOVE_TURN)
      fail($sformatf("no unit waited out a full turn of %0d moves", MOVE_TURN));
    if (operand_checks < 1000 || partial_writes < 100 || conflicts < 100 || retired < 1000 ||
        same_cycle_reuse == 0 || read_after_retire == 0 || three_bank_reads == 0 ||
        lsu_in_order == 0 || mem_waits == 0 || mma_taken < 100)
      fail("traffic too thin to trust the result");
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
