// Four-lane special function unit of one partition.
module sct_sfu
  import sct_cfg_pkg::*;
  import sct_pkg::*;
  import sct_fp_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
          sct_pipe_if.pipe     pipe,
          sct_wb_if.pipe       wb,
          sct_perf_part_if.sfu perf
);

  localparam int unsigned LANES = 4;
  localparam int unsigned GROUPS = WARP_SIZE / LANES;
  localparam int unsigned GROUP_W = $clog2(GROUPS);
  localparam int unsigned APPROX_DEPTH = 16;
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_W = $clog2(QUEUE_DEPTH);

  typedef logic [LANES-1:0] group_mask_t;
  typedef word_t [LANES-1:0] group_data_t;

  typedef struct packed {
    logic               valid;
    logic [GROUP_W-1:0] group;
    logic               last;
    group_mask_t        mask;
  } tag_t;

  typedef struct packed {
    lwarp_id_t  warp;
    reg_t       rd;
    logic       rd_we;
    lane_mask_t mask;
  } meta_t;

  // INPUT BUFFER
  // Beat 0 and beat 1 fill one instruction. Its groups issue as soon as the
  // beat that carries them is held, and the buffer frees with the last group.
  warp_data_t in_a_q;
  warp_data_t in_b_q;
  logic in_have0_q;
  logic in_have1_q;
  sfu_func_e in_func_q;
  logic [2:0] in_rm_q;
  meta_t in_meta_q;
  logic [GROUP_W-1:0] group_q;
  logic accept;
  logic issue;
  logic issue_last;

  assign pipe.ready = rst_ni && (!in_have1_q || (issue && issue_last));
  assign accept = pipe.valid && pipe.ready;

  always_ff @(posedge clk_i) begin
    if (accept) begin
      for (int l = 0; l < HALF_LANES; l++) begin
        in_a_q[pipe.beat*HALF_LANES+l] <= pipe.a[l];
        in_b_q[pipe.beat*HALF_LANES+l] <= pipe.b[l];
      end
      if (!pipe.beat) begin
        in_func_q <= sfu_func_e'(pipe.head.uop.func);
        in_rm_q <= (pipe.head.uop.rm == RM_DYN) ? pipe.head.fcsr[7:5] : pipe.head.uop.rm;
        in_meta_q <= '{
            warp: pipe.head.warp,
            rd: pipe.head.uop.rd,
            rd_we: pipe.head.uop.rd_we,
            mask: pipe.head.mask
        };
      end
    end
  end

  // Group order: every group with an active lane, then group 7, which closes
  // the instruction even when it has no active lane.
  logic [GROUPS-1:0] group_active;
  logic [GROUP_W-1:0] first_group;
  logic [GROUP_W-1:0] next_group;
  logic group_held;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) group_active[g] = in_meta_q.mask[g*LANES+:LANES] != '0;
    first_group = GROUP_W'(GROUPS - 1);
    for (int g = GROUPS - 2; g >= 0; g--)
    if (pipe.head.mask[g*LANES+:LANES] != '0) first_group = GROUP_W'(g);
    next_group = GROUP_W'(GROUPS - 1);
    for (int g = GROUPS - 2; g >= 0; g--) begin
      if (g > int'(group_q) && group_active[g]) next_group = GROUP_W'(g);
    end
  end

  assign group_held = (int'(group_q) < GROUPS / 2) ? in_have0_q : in_have1_q;
  assign issue_last = group_q == GROUP_W'(GROUPS - 1);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      in_have0_q <= 1'b0;
      in_have1_q <= 1'b0;
      group_q <= '0;
    end else begin
      // The last issue frees the buffer in the cycle that beat 0 of the next
      // instruction may arrive, so the accept below must win.
      if (issue) begin
        group_q <= next_group;
        if (issue_last) begin
          in_have0_q <= 1'b0;
          in_have1_q <= 1'b0;
        end
      end
      if (accept && !pipe.beat) begin
        in_have0_q <= 1'b1;
        group_q <= first_group;
      end
      if (accept && pipe.beat) in_have1_q <= 1'b1;
    end
  end

  // ISSUE
  logic is_recurrence;
  logic approx_advance;
  logic approx_empty;
  logic units_idle;
  logic queue_full;
  tag_t issue_tag;
  group_data_t issue_a;
  group_data_t issue_b;

  assign is_recurrence = in_func_q inside {SFU_FDIV, SFU_FSQRT};
  assign issue = in_have0_q && group_held && !(issue_last && queue_full) &&
      (is_recurrence ? (units_idle && approx_empty) : (approx_advance && units_idle));

  always_comb begin
    issue_tag.valid = issue;
    issue_tag.group = group_q;
    issue_tag.last  = issue_last;
    issue_tag.mask  = in_meta_q.mask[group_q*LANES+:LANES];
    for (int l = 0; l < LANES; l++) begin
      issue_a[l] = in_a_q[group_q*LANES+l];
      issue_b[l] = in_b_q[group_q*LANES+l];
    end
  end

  // RESULT BUFFER
  logic complete_q;
  warp_data_t result_q;
  logic [4:0] flags_q;
  logic land_ok;
  logic land;
  /* verilator lint_off UNUSEDSIGNAL */
  // Landing is qualified by its source, not by the tag's own valid bit.
  tag_t land_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  group_data_t land_data;
  logic [LANES-1:0][4:0] land_flags;
  logic [4:0] land_flags_or;
  logic wb_fire;

  assign wb_fire = wb.valid && wb.ready;
  assign land_ok = !complete_q || wb.ready;

  // APPROXIMATE FUNCTIONS
  tag_t approx_tag_q[APPROX_DEPTH];
  group_data_t approx_result;
  logic approx_pending;

  assign approx_advance = !(approx_tag_q[APPROX_DEPTH-1].valid && !land_ok);

  always_comb begin
    approx_pending = 1'b0;
    for (int s = 0; s < APPROX_DEPTH; s++) approx_pending |= approx_tag_q[s].valid;
  end
  assign approx_empty = !approx_pending;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int s = 0; s < APPROX_DEPTH; s++) approx_tag_q[s] <= '0;
    end else if (approx_advance) begin
      approx_tag_q[0] <= (issue && !is_recurrence) ? issue_tag : '0;
      for (int s = 1; s < APPROX_DEPTH; s++) approx_tag_q[s] <= approx_tag_q[s-1];
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : g_approx
    sct_sfu_approx u_approx (
        .clk_i    (clk_i),
        .advance_i(approx_advance),
        .func_i   (in_func_q),
        .x_i      (issue_a[l]),
        .result_o (approx_result[l])
    );
  end

  // DIVIDE AND SQUARE ROOT
  // The four units start together on one group and finish together.
  logic [LANES-1:0] unit_idle;
  logic [LANES-1:0] unit_done;
  group_data_t unit_result;
  logic [LANES-1:0][4:0] unit_flags;
  tag_t unit_tag_q;
  logic unit_start;
  logic unit_ack;
  logic units_done;

  assign unit_start = issue && is_recurrence;
  assign units_done = &unit_done;
  assign unit_ack   = units_done && land_ok;
  assign units_idle = &unit_idle;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) unit_tag_q <= '0;
    else if (unit_start) unit_tag_q <= issue_tag;
  end

  for (genvar l = 0; l < LANES; l++) begin : g_unit
    sct_sfu_divsqrt u_divsqrt (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .start_i (unit_start),
        .sqrt_i  (in_func_q == SFU_FSQRT),
        .rm_i    (in_rm_q),
        .a_i     (issue_a[l]),
        .b_i     (issue_b[l]),
        .idle_o  (unit_idle[l]),
        .done_o  (unit_done[l]),
        .ack_i   (unit_ack),
        .result_o(unit_result[l]),
        .flags_o (unit_flags[l])
    );
  end

  // LANDING
  always_comb begin
    if (units_done) begin
      land_tag   = unit_tag_q;
      land_data  = unit_result;
      land_flags = unit_flags;
    end else begin
      land_tag   = approx_tag_q[APPROX_DEPTH-1];
      land_data  = approx_result;
      land_flags = '0;
    end
    land = (units_done || approx_tag_q[APPROX_DEPTH-1].valid) && land_ok;
    land_flags_or = '0;
    for (int l = 0; l < LANES; l++) if (land_tag.mask[l]) land_flags_or |= land_flags[l];
  end

  always_ff @(posedge clk_i) begin
    if (land) begin
      for (int l = 0; l < LANES; l++) result_q[land_tag.group*LANES+l] <= land_data[l];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      complete_q <= 1'b0;
      flags_q <= '0;
    end else begin
      if (land) begin
        flags_q <= (wb_fire ? '0 : flags_q) | land_flags_or;
        complete_q <= land_tag.last;
      end else if (wb_fire) begin
        flags_q <= '0;
        complete_q <= 1'b0;
      end
    end
  end

  // INSTRUCTION QUEUE
  // Holds each instruction from its last issue to its writeback, in order.
  meta_t queue_q[QUEUE_DEPTH];
  logic [QUEUE_W-1:0] queue_head_q;
  logic [QUEUE_W-1:0] queue_tail_q;
  logic [QUEUE_W:0] queue_count_q;
  logic queue_push;

  assign queue_push = issue && issue_last;
  assign queue_full = queue_count_q == (QUEUE_W + 1)'(QUEUE_DEPTH);

  always_ff @(posedge clk_i) begin
    if (queue_push) queue_q[queue_tail_q] <= in_meta_q;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      queue_head_q  <= '0;
      queue_tail_q  <= '0;
      queue_count_q <= '0;
    end else begin
      if (queue_push) queue_tail_q <= queue_tail_q + 1'b1;
      if (wb_fire) queue_head_q <= queue_head_q + 1'b1;
      queue_count_q <= queue_count_q + (QUEUE_W + 1)'(queue_push) - (QUEUE_W + 1)'(wb_fire);
    end
  end

  // WRITEBACK
  meta_t head;

  assign head = queue_q[queue_head_q];
  assign wb.valid = complete_q;
  assign wb.warp = head.warp;
  assign wb.rd = head.rd;
  assign wb.rd_we = head.rd_we;
  assign wb.mask = head.mask;
  assign wb.whole = 1'b1;
  assign wb.data = result_q;
  assign wb.last = 1'b1;
  assign wb.rclass = RETIRE_OTHER;
  assign wb.fflags = flags_q;
  assign wb.fcsr_we = 1'b0;
  assign wb.fcsr = '0;

  assign perf.sfu_busy = in_have0_q || (queue_count_q != '0);

endmodule
