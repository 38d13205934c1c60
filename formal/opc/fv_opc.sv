// Formal harness of the operand collector at two warps.
module fv_opc
  import sct_cfg_pkg::*;
  import sct_pkg::*;
  import sct_opc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic       init_valid_i,
    input warp_id_t   init_warp_i,
    input lane_mask_t init_mask_i,
    input logic       init_base_i,

    input logic      issue_valid_i,
    input cu_id_t    issue_cu_i,
    input lwarp_id_t issue_warp_i,
    input uop_t      issue_uop_i,

    input logic       [NUM_WB-1:0] wb_valid_i,
    input lwarp_id_t               wb_warp_i [NUM_WB],
    input reg_t                    wb_rd_i   [NUM_WB],
    input logic       [NUM_WB-1:0] wb_rd_we_i,
    input lane_mask_t              wb_mask_i [NUM_WB],
    input logic       [NUM_WB-1:0] wb_whole_i,
    input logic       [NUM_WB-1:0] wb_last_i,

    input logic [NUM_PIPES-1:0] pipe_ready_i
);

  sct_warp_ctl_if warp_ctl ();
  sct_issue_if issue ();
  sct_pipe_if to_pipe[3] ();
  sct_lsu_in_if to_lsu ();
  sct_mma_if to_mma ();
  sct_wb_if wb[NUM_WB] ();
  sct_retire_if retire ();
  sct_perf_part_if perf ();

  assign warp_ctl.init_valid    = init_valid_i;
  assign warp_ctl.init_warp     = init_warp_i;
  assign warp_ctl.init_pc       = '0;
  assign warp_ctl.init_mask     = init_mask_i;
  assign warp_ctl.init_regs     = 7'd8;
  assign warp_ctl.init_reg_base = GRANULE_W'(init_base_i);
  assign warp_ctl.abort         = '0;

  assign issue.valid            = issue_valid_i;
  assign issue.cu               = issue_cu_i;
  assign issue.warp             = issue_warp_i;
  assign issue.uop              = issue_uop_i;
  assign issue.pc               = '0;
  assign issue.mask             = '1;
  assign issue.replay           = 1'b0;
  assign issue.fcsr             = '0;

  for (genvar q = 0; q < 3; q++) begin : g_pipe
    assign to_pipe[q].ready = pipe_ready_i[q];
  end

  assign to_lsu.ready = pipe_ready_i[PIPE_LSU];
  assign to_mma.ready = pipe_ready_i[PIPE_MMA];

  for (genvar p = 0; p < NUM_WB; p++) begin : g_wb
    assign wb[p].valid   = wb_valid_i[p];
    assign wb[p].warp    = wb_warp_i[p];
    assign wb[p].rd      = wb_rd_i[p];
    assign wb[p].rd_we   = wb_rd_we_i[p];
    assign wb[p].mask    = wb_mask_i[p];
    assign wb[p].whole   = wb_whole_i[p];
    assign wb[p].data    = '0;
    assign wb[p].last    = wb_last_i[p];
    assign wb[p].rclass  = RETIRE_OTHER;
    assign wb[p].fflags  = '0;
    assign wb[p].fcsr_we = 1'b0;
    assign wb[p].fcsr    = '0;
  end

  sct_opc #(
      .PARTITION(0)
  ) u_opc (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .warp_ctl(warp_ctl),
      .issue   (issue),
      .to_alu  (to_pipe[0]),
      .to_fma  (to_pipe[1]),
      .to_sfu  (to_pipe[2]),
      .to_lsu  (to_lsu),
      .to_mma  (to_mma),
      .wb_alu  (wb[0]),
      .wb_fma  (wb[1]),
      .wb_sfu  (wb[2]),
      .wb_lsu  (wb[3]),
      .wb_mma  (wb[4]),
      .retire  (retire),
      .perf    (perf)
  );

  // ENVIRONMENT
  // The scheduler issues only into a free unit and only to a known pipe, and a pipe holds
  // a writeback until it is taken.
  logic       [NUM_CU-1:0] busy_q;
  logic       [NUM_WB-1:0] wb_wait_q;
  lwarp_id_t               wb_warp_q        [NUM_WB];
  reg_t                    wb_rd_q          [NUM_WB];
  logic       [NUM_WB-1:0] wb_rd_we_q;
  lane_mask_t              wb_mask_q        [NUM_WB];
  logic       [NUM_WB-1:0] wb_whole_q;
  logic       [NUM_WB-1:0] wb_last_q;
  logic       [NUM_WB-1:0] wb_ready;

  // RESET
  logic                    started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb if (!started_q) assume (!rst_ni);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      busy_q    <= '0;
      wb_wait_q <= '0;
    end else begin
      busy_q <= (busy_q & ~issue.collected) | (issue_valid_i ? NUM_CU'(1) << issue_cu_i : '0);
      for (int p = 0; p < NUM_WB; p++) wb_wait_q[p] <= wb_valid_i[p] && !wb_ready[p];
    end
    wb_warp_q  <= wb_warp_i;
    wb_rd_q    <= wb_rd_i;
    wb_rd_we_q <= wb_rd_we_i;
    wb_mask_q  <= wb_mask_i;
    wb_whole_q <= wb_whole_i;
    wb_last_q  <= wb_last_i;
  end

  for (genvar p = 0; p < NUM_WB; p++) begin : g_hold
    assign wb_ready[p] = wb[p].ready;

    always_comb begin
      if (rst_ni && wb_wait_q[p]) begin
        assume (wb_valid_i[p]);
        assume (wb_warp_i[p] == wb_warp_q[p]);
        assume (wb_rd_i[p] == wb_rd_q[p]);
        assume (wb_rd_we_i[p] == wb_rd_we_q[p]);
        assume (wb_mask_i[p] == wb_mask_q[p]);
        assume (wb_whole_i[p] == wb_whole_q[p]);
        assume (wb_last_i[p] == wb_last_q[p]);
      end
    end
  end

  always_comb begin
    if (issue_valid_i) begin
      assume (!busy_q[issue_cu_i] || issue.collected[issue_cu_i]);
      assume (issue_uop_i.pipe inside {PIPE_ALU, PIPE_FMA, PIPE_SFU, PIPE_LSU, PIPE_MMA});
      assume (issue_uop_i.rs1.num[4:2] == '0);
      assume (issue_uop_i.rs2.num[4:2] == '0);
      assume (issue_uop_i.rs3.num[4:2] == '0);
    end
    for (int p = 0; p < NUM_WB; p++) assume (wb_rd_i[p].num[4:2] == '0);
  end

endmodule
