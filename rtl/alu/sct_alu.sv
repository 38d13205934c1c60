// Integer pipe of one partition: 16 lanes, a warp in two beats.
module sct_alu
  import sct_cfg_pkg::*;
  import sct_pkg::*;
  import sct_alu_pkg::*;
#(
    parameter int unsigned PARTITION = 0
) (
    input logic clk_i,
    input logic rst_ni,

    sct_pipe_if.pipe     pipe,
    sct_wb_if.pipe       wb,
    sct_branch_if.alu    branch,
    sct_ctx_if.reader    ctx,
    sct_trap_if.source   trap,
    sct_perf_part_if.alu perf,
    sct_issue_if.alu     credit
);

  // Partial products of one lane. The 33-bit signed operands are split into two pieces of a and
  // four of b, so that each product's own carry chain stays short.
  localparam int unsigned A_PART_W = 16;
  localparam int unsigned B_PART_W = 8;
  localparam int unsigned A_PARTS = 2;
  localparam int unsigned B_PARTS = 4;
  localparam int unsigned ROWS = A_PARTS * B_PARTS;
  localparam int unsigned PRODUCT_W = A_PART_W + B_PART_W + 2;  // signed 17 x 9 product

  typedef logic signed [PRODUCT_W-1:0] partial_t;
  typedef partial_t [ROWS-1:0] partial_lane_t;
  typedef partial_lane_t [HALF_LANES-1:0] partial_half_t;

  // Carries into bits 32 and 48 of a high product, added as it enters the join register. The
  // carry into bit 48 covers the lower half of the high word alone.
  typedef struct packed {
    logic bit_48;
    logic bit_32;
  } high_carry_t;

  // INPUT
  alu_head_t   in_head;
  alu_select_t in_select;
  logic        in_div;
  logic        in_ready;
  logic        accept;
  logic        accept_main;
  warp_id_t    in_slot;
  word_t       pc_imm;
  word_t       csr;
  alu_half_t   in_lanes;
  logic        stall;
  logic        div_ready;

  assign in_head.warp    = pipe.head.warp;
  assign in_head.func    = alu_func_e'(pipe.head.uop.func);
  assign in_head.pc      = pipe.head.pc;
  assign in_head.imm     = pipe.head.uop.imm;
  assign in_head.mask    = pipe.head.mask;
  assign in_head.rd      = pipe.head.uop.rd;
  assign in_head.rd_we   = pipe.head.uop.rd_we;
  assign in_head.use_imm = pipe.head.uop.use_imm;
  assign in_head.rs1     = pipe.head.uop.rs1;
  assign in_head.fcsr    = pipe.head.fcsr;

  assign in_div          = is_div(in_head.func);
  assign in_ready        = rst_ni && (in_div ? div_ready : !stall);
  assign accept          = pipe.valid && in_ready;
  assign accept_main     = accept && !in_div;
  assign pipe.ready      = in_ready;
  assign perf.alu_busy   = accept;

  assign in_slot         = global_of(PARTITION, pipe.head.warp);
  assign pc_imm          = pipe.head.pc + pipe.head.uop.imm;
  assign csr             = word_t'(csr_old(pipe.head.uop.imm[11:0], pipe.head.fcsr));
  assign in_select       = select_of(in_head.func, in_head.use_imm);

  for (genvar i = 0; i < HALF_LANES; i++) begin : g_in_lane
    word_t id;

    assign id = id_value(
        pipe.head.uop.imm[11:0],
        ctx.ctx[in_slot].cta,
        ctx.ctx[in_slot].cta_threads,
        ctx.ctx[in_slot].warp_in_cta,
        ctx.ctx[in_slot].param,
        {
          pipe.beat, 4'(i)
        }
    );
    assign in_lanes[i] = lane_exec(
        in_select, in_head.use_imm, in_head.imm, pipe.a[i], pipe.b[i], pc_imm, id, csr
    );
  end

  // EXECUTE STAGES
  // The three stages advance together and hold while the join buffer is full.
  logic          r1_valid_q;
  logic          r1_beat_q;
  alu_head_t     r1_head_q;
  alu_half_t     r1_lanes_q;
  logic          r2_valid_q;
  logic          r2_beat_q;
  alu_head_t     r2_head_q;
  alu_half_t     r2_lanes_q;
  partial_half_t r2_partial_q;
  logic          r3_valid_q;
  logic          r3_beat_q;
  alu_head_t     r3_head_q;
  alu_half_t     r3_lanes_q;
  partial_half_t r1_partial;
  alu_half_t     r2_lanes;
  high_carry_t   r2_carry     [HALF_LANES];
  high_carry_t   r3_carry_q   [HALF_LANES];

  // MULTIPLY
  localparam int unsigned LOW_W = B_PART_W;  // product bits that need no add
  localparam int unsigned UPPER_W = 64 - LOW_W;
  localparam int unsigned HALF_W = 16;

  typedef logic [UPPER_W-1:0] upper_t;

  typedef struct packed {
    upper_t total;
    upper_t carries;
  } saved_t;

  function automatic saved_t carry_save(input upper_t x, input upper_t y, input upper_t z);
    logic [UPPER_W-2:0] majority;
    majority = (x[UPPER_W-2:0] & y[UPPER_W-2:0]) | (x[UPPER_W-2:0] & z[UPPER_W-2:0]) |
        (y[UPPER_W-2:0] & z[UPPER_W-2:0]);
    return '{total: x ^ y ^ z, carries: {majority, 1'b0}};
  endfunction

  logic sign_a;
  logic sign_b;

  assign sign_a = r1_head_q.func inside {ALU_MULH, ALU_MULHSU};
  assign sign_b = r1_head_q.func == ALU_MULH;

  for (genvar i = 0; i < HALF_LANES; i++) begin : g_mul
    logic [63:0] product;

    for (genvar x = 0; x < A_PARTS; x++) begin : g_a
      for (genvar y = 0; y < B_PARTS; y++) begin : g_b
        logic signed [A_PART_W:0] a_part;
        logic signed [B_PART_W:0] b_part;

        assign a_part = {
          x == A_PARTS - 1 && sign_a && r1_lanes_q[i].a[31], r1_lanes_q[i].a[x*A_PART_W+:A_PART_W]
        };
        assign b_part = {
          y == B_PARTS - 1 && sign_b && r1_lanes_q[i].b[31], r1_lanes_q[i].b[y*B_PART_W+:B_PART_W]
        };
        assign r1_partial[i][x*B_PARTS+y] = a_part * b_part;
      end
    end

    // Rows above the low bits, each sign-extended from its place, reduced to two by carry-save
    // adders in four levels.
    upper_t rows[ROWS];
    saved_t level_1a;
    saved_t level_1b;
    saved_t level_2a;
    saved_t level_2b;
    saved_t level_3;
    saved_t level_4;

    for (genvar x = 0; x < A_PARTS; x++) begin : g_row_a
      for (genvar y = 0; y < B_PARTS; y++) begin : g_row_b
        assign rows[x*B_PARTS+y] = upper_t'((64'($signed(
            r2_partial_q[i][x*B_PARTS+y]
        )) << (x * A_PART_W + y * B_PART_W)) >> LOW_W);
      end
    end

    assign level_1a = carry_save(rows[0], rows[1], rows[2]);
    assign level_1b = carry_save(rows[3], rows[4], rows[5]);
    assign level_2a = carry_save(level_1a.total, level_1a.carries, level_1b.total);
    assign level_2b = carry_save(level_1b.carries, rows[6], rows[7]);
    assign level_3  = carry_save(level_2a.total, level_2a.carries, level_2b.total);
    assign level_4  = carry_save(level_3.total, level_3.carries, level_2b.carries);

    // Synthesis builds ripple-carry adders and merges any carry select back into one chain, too
    // slow over 56 bits in this stage. The low word and the two halves of the high word are
    // therefore summed apart, and the carries into the high word wait for the join register.
    logic [UPPER_W-1:0] total;
    logic [UPPER_W-1:0] carries;
    logic [ HALF_W-1:0] high_lower;
    logic [ HALF_W-1:0] high_upper;
    logic [       31:0] low_word;
    logic               carry_32;
    logic               carry_48;

    assign total = level_4.total;
    assign carries = level_4.carries;
    assign {carry_32, low_word[31:LOW_W]} = {1'b0, total[31-LOW_W:0]} + {1'b0, carries[31-LOW_W:0]};
    assign low_word[LOW_W-1:0] = r2_partial_q[i][0][LOW_W-1:0];
    assign {carry_48, high_lower} = {1'b0, total[32-LOW_W+:HALF_W]} +
        {1'b0, carries[32-LOW_W+:HALF_W]};
    assign high_upper = total[48-LOW_W+:HALF_W] + carries[48-LOW_W+:HALF_W];
    assign product = {high_upper, high_lower, low_word};

    always_comb begin
      r2_lanes[i] = r2_lanes_q[i];
      r2_carry[i] = '0;
      if (r2_head_q.func == ALU_MUL) r2_lanes[i].res = product[31:0];
      else if (is_mul(r2_head_q.func)) begin
        r2_lanes[i].res = product[63:32];
        r2_carry[i] = '{bit_48: carry_48, bit_32: carry_32};
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      r1_valid_q <= 1'b0;
      r2_valid_q <= 1'b0;
      r3_valid_q <= 1'b0;
    end else if (!stall) begin
      r1_valid_q <= accept_main;
      r2_valid_q <= r1_valid_q;
      r3_valid_q <= r2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!stall) begin
      r1_beat_q    <= pipe.beat;
      r1_head_q    <= in_head;
      r1_lanes_q   <= in_lanes;
      r2_beat_q    <= r1_beat_q;
      r2_head_q    <= r1_head_q;
      r2_lanes_q   <= r1_lanes_q;
      r2_partial_q <= r1_partial;
      r3_beat_q    <= r2_beat_q;
      r3_head_q    <= r2_head_q;
      r3_lanes_q   <= r2_lanes;
      r3_carry_q   <= r2_carry;
    end
  end

  // HIGH PRODUCT CARRIES
  alu_half_t r3_joined;

  for (genvar i = 0; i < HALF_LANES; i++) begin : g_high_carry
    logic upper_carry;

    assign upper_carry = r3_carry_q[i].bit_48 ||
        (r3_carry_q[i].bit_32 && &r3_lanes_q[i].res[HALF_W-1:0]);

    always_comb begin
      r3_joined[i] = r3_lanes_q[i];
      r3_joined[i].res = {
        r3_lanes_q[i].res[31:HALF_W] + HALF_W'(upper_carry),
        r3_lanes_q[i].res[HALF_W-1:0] + HALF_W'(r3_carry_q[i].bit_32)
      };
    end
  end

  // JOIN
  logic      join_low_q;
  logic      join_high_q;
  alu_head_t join_head_q;
  alu_warp_t join_lanes_q;
  logic      join_full;
  logic      join_move;
  logic      o_valid_q;
  logic      div_valid;

  // The divider has priority into the output register, so it never waits behind a stream
  // of main-pipe results.
  assign join_full = join_low_q && join_high_q;
  assign join_move = join_full && !o_valid_q && !div_valid;
  assign stall     = r3_valid_q && join_full && !join_move;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      join_low_q  <= 1'b0;
      join_high_q <= 1'b0;
    end else if (r3_valid_q && !stall) begin
      join_low_q  <= 1'b1;
      join_high_q <= r3_beat_q;
    end else if (join_move) begin
      join_low_q  <= 1'b0;
      join_high_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r3_valid_q && !stall) begin
      if (!r3_beat_q) begin
        join_head_q <= r3_head_q;
        join_lanes_q[HALF_LANES-1:0] <= r3_joined;
      end else begin
        join_lanes_q[WARP_SIZE-1:HALF_LANES] <= r3_joined;
      end
    end
  end

  // WARP-WIDE RESULTS
  warp_data_t       join_data;
  lane_mask_t       join_taken;
  lane_mask_t       join_misaligned;
  logic             join_fcsr_we;
  logic       [7:0] join_fcsr;

  sct_alu_warp u_warp (
      .func_i      (join_head_q.func),
      .mask_i      (join_head_q.mask),
      .imm_i       (join_head_q.imm[16:0]),
      .use_imm_i   (join_head_q.use_imm),
      .rs1_i       (join_head_q.rs1),
      .fcsr_i      (join_head_q.fcsr),
      .lanes_i     (join_lanes_q),
      .data_o      (join_data),
      .taken_o     (join_taken),
      .misaligned_o(join_misaligned),
      .fcsr_we_o   (join_fcsr_we),
      .fcsr_o      (join_fcsr)
  );

  // DIVIDER
  logic       div_take;
  lwarp_id_t  div_warp;
  lane_mask_t div_mask;
  reg_t       div_rd;
  logic       div_rd_we;
  warp_data_t div_data;

  sct_alu_div u_div (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (pipe.valid && in_div && rst_ni),
      .in_beat_i  (pipe.beat),
      .in_func_i  (in_head.func),
      .in_warp_i  (in_head.warp),
      .in_mask_i  (in_head.mask),
      .in_rd_i    (in_head.rd),
      .in_rd_we_i (in_head.rd_we),
      .in_a_i     (pipe.a),
      .in_b_i     (pipe.b),
      .in_ready_o (div_ready),
      .start_o    (credit.div_start),
      .out_valid_o(div_valid),
      .out_warp_o (div_warp),
      .out_mask_o (div_mask),
      .out_rd_o   (div_rd),
      .out_rd_we_o(div_rd_we),
      .out_data_o (div_data),
      .out_take_i (div_take)
  );

  assign div_take = div_valid && !o_valid_q;

  // OUTPUT REGISTER
  // It is refilled only from empty, one cycle after its writeback leaves, which still
  // matches the rate of one warp every two cycles.
  lwarp_id_t        o_warp_q;
  ctrl_kind_e       o_kind_q;
  word_t            o_pc_q;
  lane_mask_t       o_mask_q;
  logic       [3:0] o_barrier_q;
  reg_t             o_rd_q;
  logic             o_rd_we_q;
  warp_data_t       o_data_q;
  lane_mask_t       o_taken_q;
  logic             o_ctrl_q;
  logic             o_jump_q;
  logic             o_trapped_q;
  logic             o_fcsr_we_q;
  logic       [7:0] o_fcsr_q;
  word_t            o_link_q;
  logic             o_sent_q;  // branch transfer taken
  logic             wb_done;
  logic             branch_done;

  assign wb_done     = wb.valid && wb.ready;
  assign branch_done = branch.valid && branch.ready;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      o_valid_q <= 1'b0;
      o_sent_q  <= 1'b0;
    end else begin
      if (div_take || join_move) o_valid_q <= 1'b1;
      else if (wb_done) o_valid_q <= 1'b0;
      if (wb_done) o_sent_q <= 1'b0;
      else if (branch_done) o_sent_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (div_take) begin
      o_warp_q    <= div_warp;
      o_kind_q    <= CTRL_BRANCH;
      o_pc_q      <= '0;
      o_mask_q    <= div_mask;
      o_barrier_q <= '0;
      o_rd_q      <= div_rd;
      o_rd_we_q   <= div_rd_we;
      o_data_q    <= div_data;
      o_taken_q   <= '0;
      o_ctrl_q    <= 1'b0;
      o_jump_q    <= 1'b0;
      o_trapped_q <= 1'b0;
      o_fcsr_we_q <= 1'b0;
      o_fcsr_q    <= '0;
      o_link_q    <= '0;
    end else if (join_move) begin
      o_warp_q    <= join_head_q.warp;
      o_kind_q    <= ctrl_kind(join_head_q.func);
      o_pc_q      <= join_head_q.pc;
      o_mask_q    <= join_head_q.mask;
      o_barrier_q <= join_head_q.imm[3:0];
      o_rd_q      <= join_head_q.rd;
      o_rd_we_q   <= join_head_q.rd_we;
      o_data_q    <= join_data;
      o_taken_q   <= join_taken;
      o_ctrl_q    <= is_ctrl(join_head_q.func);
      o_jump_q    <= is_jump(join_head_q.func);
      o_trapped_q <= join_misaligned != '0;
      o_fcsr_we_q <= join_fcsr_we;
      o_fcsr_q    <= join_fcsr;
      o_link_q    <= join_head_q.pc + 32'd4;
    end
  end

  // BRANCH TRANSFER
  assign branch.valid   = o_valid_q && o_ctrl_q && !o_trapped_q && !o_sent_q;
  assign branch.warp    = o_warp_q;
  assign branch.kind    = o_kind_q;
  assign branch.pc      = o_pc_q;
  assign branch.mask    = o_mask_q;
  assign branch.taken   = o_taken_q;
  assign branch.target  = o_data_q;
  assign branch.barrier = o_barrier_q;

  // WRITEBACK
  assign wb.valid       = o_valid_q && (!o_ctrl_q || o_trapped_q || o_sent_q);
  assign wb.warp        = o_warp_q;
  assign wb.rd          = o_rd_q;
  assign wb.rd_we       = o_rd_we_q && !o_trapped_q;
  assign wb.mask        = o_mask_q;
  assign wb.whole       = 1'b1;
  assign wb.data        = o_jump_q ? {WARP_SIZE{o_link_q}} : o_data_q;
  assign wb.last        = 1'b1;
  assign wb.rclass      = RETIRE_OTHER;
  assign wb.fflags      = '0;
  assign wb.fcsr_we     = o_fcsr_we_q;
  assign wb.fcsr        = o_fcsr_q;

  // MISALIGNED TARGET TRAP
  warp_id_t   trap_warp_q;
  lane_mask_t trap_mask_q;
  word_t      trap_pc_q;

  always_ff @(posedge clk_i) begin
    if (join_move) begin
      trap_warp_q <= global_of(PARTITION, join_head_q.warp);
      trap_mask_q <= join_misaligned;
      trap_pc_q   <= join_head_q.pc;
    end
  end

  // The report goes out with the collector's take of the writeback, which is the jump's
  // retirement. Dispatch registers it.
  assign trap.valid = wb_done && o_trapped_q;
  assign trap.warp  = trap_warp_q;
  assign trap.mask  = trap_mask_q;
  assign trap.pc    = trap_pc_q;
  assign trap.cause = CAUSE_FETCH_MISALIGNED;

endmodule
