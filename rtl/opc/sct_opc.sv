// Register banks, collector units and writeback of one scheduler partition.
module sct_opc
  import sct_cfg_pkg::*;
  import sct_pkg::*;
  import sct_opc_pkg::*;
#(
    parameter int unsigned PARTITION = 0
) (
    input logic clk_i,
    input logic rst_ni,

    sct_warp_ctl_if.unit warp_ctl,
    sct_issue_if.opc     issue,

    sct_pipe_if.opc   to_alu,
    sct_pipe_if.opc   to_fma,
    sct_pipe_if.opc   to_sfu,
    sct_lsu_in_if.opc to_lsu,
    sct_mma_if.opc    to_mma,

    sct_wb_if.opc wb_alu,
    sct_wb_if.opc wb_fma,
    sct_wb_if.opc wb_sfu,
    sct_wb_if.opc wb_lsu,
    sct_wb_if.opc wb_mma,

    sct_retire_if.opc    retire,
    sct_perf_part_if.opc perf
);

  localparam int unsigned STAGE_ALU = 32'(PIPE_ALU);
  localparam int unsigned STAGE_FMA = 32'(PIPE_FMA);
  localparam int unsigned STAGE_SFU = 32'(PIPE_SFU);
  localparam int unsigned STAGE_LSU = 32'(PIPE_LSU);
  localparam int unsigned STAGE_MMA = 32'(PIPE_MMA);

  typedef logic [GRANULE_W-1:0] granule_t;
  typedef logic [REG_SLOTS-1:0] slot_mask_t;

  // WARP TABLE
  granule_t   base_q     [WARPS_PER_PARTITION];
  lane_mask_t launch_q   [WARPS_PER_PARTITION];
  slot_mask_t written_q  [WARPS_PER_PARTITION];

  logic       init_here;
  lwarp_id_t  init_local;

  assign init_here  = warp_ctl.init_valid && part_of(warp_ctl.init_warp) == PART_W'(PARTITION);
  assign init_local = local_of(warp_ctl.init_warp);

  // WRITEBACK PORTS
  logic                wb_valid  [NUM_WB];
  lwarp_id_t           wb_warp   [NUM_WB];
  reg_t                wb_rd     [NUM_WB];
  logic                wb_rd_we  [NUM_WB];
  lane_mask_t          wb_mask   [NUM_WB];
  logic                wb_whole  [NUM_WB];
  warp_data_t          wb_data   [NUM_WB];
  logic                wb_last   [NUM_WB];
  retire_class_e       wb_rclass [NUM_WB];
  logic          [4:0] wb_fflags [NUM_WB];
  logic                wb_fcsr_we[NUM_WB];
  logic          [7:0] wb_fcsr   [NUM_WB];
  logic                wb_ready  [NUM_WB];

  `define SCT_OPC_WB_PORT(IDX, PORT) \
    assign wb_valid[IDX] = PORT.valid; \
    assign wb_warp[IDX] = PORT.warp; \
    assign wb_rd[IDX] = PORT.rd; \
    assign wb_rd_we[IDX] = PORT.rd_we; \
    assign wb_mask[IDX] = PORT.mask; \
    assign wb_whole[IDX] = PORT.whole; \
    assign wb_data[IDX] = PORT.data; \
    assign wb_last[IDX] = PORT.last; \
    assign wb_rclass[IDX] = PORT.rclass; \
    assign wb_fflags[IDX] = PORT.fflags; \
    assign wb_fcsr_we[IDX] = PORT.fcsr_we; \
    assign wb_fcsr[IDX] = PORT.fcsr; \
    assign PORT.ready = wb_ready[IDX];

  `SCT_OPC_WB_PORT(0, wb_alu)
  `SCT_OPC_WB_PORT(1, wb_fma)
  `SCT_OPC_WB_PORT(2, wb_sfu)
  `SCT_OPC_WB_PORT(3, wb_lsu)
  `SCT_OPC_WB_PORT(4, wb_mma)
  `undef SCT_OPC_WB_PORT

  // WRITE CLASSIFICATION
  // A write is direct (one bank cycle) when its widened mask covers the row or the register
  // has never been written; otherwise it reads, merges and writes the row.
  lane_mask_t                 wr_mask                                [NUM_WB];
  bank_t                      wr_bank                                [NUM_WB];
  row_t                       wr_row                                 [NUM_WB];
  logic       [   NUM_WB-1:0] wr_none;
  logic       [   NUM_WB-1:0] wr_direct;
  logic       [   NUM_WB-1:0] wr_merge;
  logic       [   NUM_WB-1:0] merge_q;  // read done, write phase now
  bank_t                      merge_bank_q                           [NUM_WB];
  logic       [NUM_BANKS-1:0] reserved;

  always_comb begin
    for (int p = 0; p < NUM_WB; p++) begin
      logic active;
      logic written;
      active       = wb_rd_we[p] && !is_x0(wb_rd[p]);
      wr_mask[p]   = wb_mask[p] | (wb_whole[p] ? ~launch_q[wb_warp[p]] : '0);
      wr_bank[p]   = bank_of(bank_t'(wb_warp[p]), wb_rd[p].num[BANK_W-1:0]);
      wr_row[p]    = row_of(base_q[wb_warp[p]], wb_rd[p]);
      written      = written_q[wb_warp[p]][wb_rd[p]];
      wr_none[p]   = !active || wr_mask[p] == '0;
      wr_direct[p] = !wr_none[p] && (&wr_mask[p] || !written);
      wr_merge[p]  = !wr_none[p] && !wr_direct[p];
    end
  end

  always_comb begin
    reserved = '0;
    for (int p = 0; p < NUM_WB; p++) begin
      if (merge_q[p]) reserved[merge_bank_q[p]] = 1'b1;
    end
  end

  // WRITE ARBITRATION
  // Requests are held off in reset, so no transfer is taken and no row is written.
  logic [NUM_WB-1:0] write_req   [NUM_BANKS];
  logic [NUM_WB-1:0] write_grant [NUM_BANKS];
  logic [NUM_WB-1:0] wb_granted;
  logic [NUM_WB-1:0] wb_accept;
  logic [NUM_WB-1:0] wb_writes;  // bank write of this port in this cycle

  always_comb begin
    for (int k = 0; k < NUM_BANKS; k++) begin
      for (int p = 0; p < NUM_WB; p++) begin
        write_req[k][p] = rst_ni && wb_valid[p] && !merge_q[p] && !wr_none[p] && !reserved[k] &&
            wr_bank[p] == bank_t'(k);
      end
    end
  end

  for (genvar k = 0; k < NUM_BANKS; k++) begin : g_write_arb
    sct_opc_arb #(
        .N(NUM_WB)
    ) u_arb (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .req_i    (write_req[k]),
        .advance_i(1'b1),
        .grant_o  (write_grant[k])
    );
  end

  always_comb begin
    wb_granted = '0;
    for (int k = 0; k < NUM_BANKS; k++) wb_granted |= write_grant[k];
    for (int p = 0; p < NUM_WB; p++) begin
      wb_writes[p] = merge_q[p] || (wb_granted[p] && wr_direct[p]);
      wb_accept[p] = rst_ni && wb_valid[p] && (wr_none[p] || wb_writes[p]);
      wb_ready[p]  = wb_accept[p];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      merge_q <= '0;
    end else begin
      for (int p = 0; p < NUM_WB; p++) begin
        if (merge_q[p]) merge_q[p] <= 1'b0;
        else if (wb_granted[p] && wr_merge[p]) merge_q[p] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NUM_WB; p++) begin
      if (!merge_q[p]) merge_bank_q[p] <= wr_bank[p];
    end
  end

  // RETIRE
  for (genvar p = 0; p < NUM_WB; p++) begin : g_retire
    assign retire.valid[p]   = wb_accept[p] && wb_last[p];
    assign retire.warp[p]    = wb_warp[p];
    assign retire.rd[p]      = wb_rd[p];
    assign retire.rd_we[p]   = wb_rd_we[p];
    assign retire.rclass[p]  = wb_rclass[p];
    assign retire.fflags[p]  = wb_fflags[p];
    assign retire.fcsr_we[p] = wb_fcsr_we[p];
    assign retire.fcsr[p]    = wb_fcsr[p];
  end

  // WRITTEN BITS
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int l = 0; l < WARPS_PER_PARTITION; l++) begin
        base_q[l]    <= '0;
        launch_q[l]  <= '0;
        written_q[l] <= '0;
      end
    end else begin
      for (int p = 0; p < NUM_WB; p++) begin
        if (wb_writes[p]) written_q[wb_warp[p]][wb_rd[p]] <= 1'b1;
      end
      if (init_here) begin
        base_q[init_local]    <= warp_ctl.init_reg_base;
        launch_q[init_local]  <= warp_ctl.init_mask;
        written_q[init_local] <= '0;
      end
    end
  end

  // ISSUE DECODE
  // A register written in this very cycle already counts as written, so an issue that
  // follows its retirement without a gap reads the bank.
  opc_head_t               issue_head;
  reg_t                    issue_rs   [NUM_OPS];
  logic      [NUM_OPS-1:0] issue_re;
  logic      [NUM_OPS-1:0] issue_need;
  bank_t                   issue_bank [NUM_OPS];
  row_t                    issue_row  [NUM_OPS];

  assign issue_head.instr.warp   = issue.warp;
  assign issue_head.instr.uop    = issue.uop;
  assign issue_head.instr.pc     = issue.pc;
  assign issue_head.instr.mask   = issue.mask;
  assign issue_head.instr.replay = issue.replay;
  assign issue_head.instr.fcsr   = issue.fcsr;
  assign issue_head.seq          = issue.seq;

  assign issue_rs[0]       = issue.uop.rs1;
  assign issue_rs[1]       = issue.uop.rs2;
  assign issue_rs[2]       = issue.uop.rs3;
  assign issue_re          = {issue.uop.rs3_re, issue.uop.rs2_re, issue.uop.rs1_re};

  always_comb begin
    for (int o = 0; o < NUM_OPS; o++) begin
      logic written;
      written = written_q[issue.warp][issue_rs[o]];
      for (int p = 0; p < NUM_WB; p++) begin
        if (wb_writes[p] && wb_warp[p] == issue.warp && wb_rd[p] == issue_rs[o]) written = 1'b1;
      end
      issue_need[o] = issue_re[o] && !is_x0(issue_rs[o]) && written;
      issue_bank[o] = bank_of(bank_t'(issue.warp), issue_rs[o].num[BANK_W-1:0]);
      issue_row[o]  = row_of(base_q[issue.warp], issue_rs[o]);
    end
  end

  // COLLECTOR UNITS
  logic       [   NUM_CU-1:0] cu_load;
  logic       [   NUM_CU-1:0] cu_move;
  logic       [   NUM_CU-1:0] cu_complete;
  opc_head_t                  cu_head     [   NUM_CU];
  logic       [  NUM_OPS-1:0] cu_need     [   NUM_CU];
  logic       [  NUM_OPS-1:0] cu_grant    [   NUM_CU];
  bank_t                      cu_bank     [   NUM_CU] [NUM_OPS];
  row_t                       cu_row      [   NUM_CU] [NUM_OPS];
  warp_data_t                 cu_data     [   NUM_CU] [NUM_OPS];
  warp_data_t                 bank_rdata  [NUM_BANKS];

  /* verilator lint_off UNUSEDSIGNAL */
  // Observed by the bound checker only
  logic       [   NUM_CU-1:0] cu_valid;
  logic       [  NUM_OPS-1:0] cu_inflight [   NUM_CU];
  opc_head_t                  pipe_head   [NUM_PIPES];
  logic       [NUM_PIPES-1:0] pipe_valid;
  logic       [NUM_PIPES-1:0] pipe_ready;
  logic       [NUM_PIPES-1:0] pipe_beat;
  half_data_t                 pipe_a      [NUM_PIPES];
  half_data_t                 pipe_b      [NUM_PIPES];
  half_data_t                 pipe_c      [NUM_PIPES];
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar c = 0; c < NUM_CU; c++) begin : g_cu
    assign cu_load[c] = issue.valid && issue.cu == cu_id_t'(c);

    sct_opc_cu u_cu (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .load_i    (cu_load[c]),
        .head_i    (issue_head),
        .need_i    (issue_need),
        .bank_i    (issue_bank),
        .row_i     (issue_row),
        .grant_i   (cu_grant[c]),
        .rdata_i   (bank_rdata),
        .move_i    (cu_move[c]),
        .valid_o   (cu_valid[c]),
        .complete_o(cu_complete[c]),
        .head_o    (cu_head[c]),
        .need_o    (cu_need[c]),
        .inflight_o(cu_inflight[c]),
        .bank_o    (cu_bank[c]),
        .row_o     (cu_row[c]),
        .data_o    (cu_data[c])
    );
  end

  // READ ARBITRATION
  // A bank that any writeback asks for serves no operand read in that cycle.
  logic [     NUM_BANKS-1:0] read_open;
  logic [NUM_CU*NUM_OPS-1:0] read_grant[NUM_BANKS];
  logic [     NUM_BANKS-1:0] read_any;

  always_comb begin
    for (int k = 0; k < NUM_BANKS; k++) read_open[k] = rst_ni && !reserved[k] && write_req[k] == '0;
  end

  sct_opc_read u_read (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .open_i    (read_open),
      .need_i    (cu_need),
      .bank_i    (cu_bank),
      .row_i     (cu_row),
      .grant_o   (read_grant),
      .cu_grant_o(cu_grant),
      .read_o    (read_any),
      .conflict_o(perf.bank_conflict)
  );

  // REGISTER BANKS
  logic       bank_ce   [NUM_BANKS];
  logic       bank_we   [NUM_BANKS];
  row_t       bank_addr [NUM_BANKS];
  warp_data_t bank_wdata[NUM_BANKS];
  warp_data_t wr_data   [   NUM_WB];

  // Lanes outside the mask keep the row read in the first cycle of a merge, or become zero
  // when the register has never been written.
  always_comb begin
    for (int p = 0; p < NUM_WB; p++) begin
      for (int i = 0; i < WARP_SIZE; i++) begin
        if (wr_mask[p][i]) wr_data[p][i] = wb_data[p][i];
        else if (merge_q[p]) wr_data[p][i] = bank_rdata[merge_bank_q[p]][i];
        else wr_data[p][i] = '0;
      end
    end
  end

  always_comb begin
    for (int k = 0; k < NUM_BANKS; k++) begin
      bank_ce[k]    = read_any[k];
      bank_we[k]    = 1'b0;
      bank_addr[k]  = '0;
      bank_wdata[k] = '0;
      for (int c = 0; c < NUM_CU; c++) begin
        for (int o = 0; o < NUM_OPS; o++) begin
          if (read_grant[k][c*NUM_OPS+o]) bank_addr[k] = cu_row[c][o];
        end
      end
      for (int p = 0; p < NUM_WB; p++) begin
        if (write_grant[k][p] || (merge_q[p] && merge_bank_q[p] == bank_t'(k))) begin
          bank_ce[k]    = 1'b1;
          bank_we[k]    = wb_writes[p];
          bank_addr[k]  = wr_row[p];
          bank_wdata[k] = wr_data[p];
        end
      end
      if (!rst_ni) bank_ce[k] = 1'b0;
    end
  end

  for (genvar k = 0; k < NUM_BANKS; k++) begin : g_bank
    sct_ram_sp #(
        .DEPTH(RF_BANK_ROWS),
        .WIDTH(WARP_SIZE * 32)
    ) u_ram (
        .clk_i  (clk_i),
        .ce_i   (bank_ce[k]),
        .we_i   (bank_we[k]),
        .addr_i (bank_addr[k]),
        .wdata_i(bank_wdata[k]),
        .rdata_o(bank_rdata[k])
    );
  end

  // MEMORY ORDER
  // A unit with a memory instruction waits while another unit holds an older one of its warp,
  // so that the warp's memory instructions reach the LSU in issue order.
  logic [NUM_CU-1:0] lsu_behind;

  always_comb begin
    for (int c = 0; c < NUM_CU; c++) begin
      lsu_behind[c] = 1'b0;
      for (int d = 0; d < NUM_CU; d++) begin
        if ((d != c) && cu_valid[d] && (cu_head[d].instr.uop.pipe == PIPE_LSU) &&
            (cu_head[d].instr.warp == cu_head[c].instr.warp) &&
            seq_older(cu_head[d].seq, cu_head[c].seq))
          lsu_behind[c] = 1'b1;
      end
      if (issue.valid && (issue.uop.pipe == PIPE_LSU) && (issue.warp == cu_head[c].instr.warp) &&
          seq_older(issue.seq, cu_head[c].seq))
        lsu_behind[c] = 1'b1;
    end
  end

  // STAGING
  logic       [NUM_PIPES-1:0] stage_free;
  logic       [   NUM_CU-1:0] move_req   [NUM_PIPES];
  logic       [   NUM_CU-1:0] move_grant [NUM_PIPES];
  logic       [NUM_PIPES-1:0] stage_load;
  opc_head_t                  stage_head [NUM_PIPES];
  warp_data_t                 stage_data [NUM_PIPES] [NUM_OPS];

  always_comb begin
    for (int q = 0; q < NUM_PIPES; q++) begin
      for (int c = 0; c < NUM_CU; c++) begin
        move_req[q][c] = cu_complete[c] && cu_head[c].instr.uop.pipe == pipe_e'(q);
      end
    end
    for (int c = 0; c < NUM_CU; c++) begin
      if (lsu_behind[c]) move_req[STAGE_LSU][c] = 1'b0;
    end
  end

  for (genvar q = 0; q < NUM_PIPES; q++) begin : g_move_arb
    sct_opc_arb #(
        .N(NUM_CU)
    ) u_arb (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .req_i    (move_req[q]),
        .advance_i(stage_free[q]),
        .grant_o  (move_grant[q])
    );
  end

  always_comb begin
    cu_move = '0;
    for (int q = 0; q < NUM_PIPES; q++) begin
      stage_load[q] = stage_free[q] && move_grant[q] != '0;
      stage_head[q] = '0;
      for (int o = 0; o < NUM_OPS; o++) stage_data[q][o] = '0;
      for (int c = 0; c < NUM_CU; c++) begin
        if (move_grant[q][c]) begin
          stage_head[q] = cu_head[c];
          for (int o = 0; o < NUM_OPS; o++) stage_data[q][o] = cu_data[c][o];
        end
      end
      if (stage_free[q]) cu_move |= move_grant[q];
    end
  end

  assign issue.collected = cu_move;

  `define SCT_OPC_PIPE_VIEW(IDX, PORT) \
    assign pipe_head[IDX] = '{instr: PORT.head, seq: '0}; \
    assign pipe_valid[IDX] = PORT.valid; \
    assign pipe_ready[IDX] = PORT.ready; \
    assign pipe_beat[IDX] = PORT.beat; \
    assign pipe_a[IDX] = PORT.a; \
    assign pipe_b[IDX] = PORT.b; \
    assign pipe_c[IDX] = PORT.c;

  `SCT_OPC_PIPE_VIEW(STAGE_ALU, to_alu)
  `SCT_OPC_PIPE_VIEW(STAGE_FMA, to_fma)
  `SCT_OPC_PIPE_VIEW(STAGE_SFU, to_sfu)
  `undef SCT_OPC_PIPE_VIEW

  // The matrix transfer is a single one of whole rows, shown like the LSU's with its low lanes.
  assign pipe_head[STAGE_MMA]  = '{instr: to_mma.head, seq: '0};
  assign pipe_valid[STAGE_MMA] = to_mma.valid;
  assign pipe_ready[STAGE_MMA] = to_mma.ready;
  assign pipe_beat[STAGE_MMA]  = 1'b1;
  assign pipe_a[STAGE_MMA]     = to_mma.a[HALF_LANES-1:0];
  assign pipe_b[STAGE_MMA]     = to_mma.b[HALF_LANES-1:0];
  assign pipe_c[STAGE_MMA]     = to_mma.c[HALF_LANES-1:0];

  // The LSU transfer is a single beat, shown to the checker as a final beat with its low lanes.
  assign pipe_head[STAGE_LSU].instr.warp   = to_lsu.warp;
  assign pipe_head[STAGE_LSU].instr.uop    = to_lsu.uop;
  assign pipe_head[STAGE_LSU].instr.pc     = to_lsu.pc;
  assign pipe_head[STAGE_LSU].instr.mask   = to_lsu.mask;
  assign pipe_head[STAGE_LSU].instr.replay = to_lsu.replay;
  assign pipe_head[STAGE_LSU].instr.fcsr   = '0;
  assign pipe_head[STAGE_LSU].seq          = to_lsu.seq;
  assign pipe_valid[STAGE_LSU]       = to_lsu.valid;
  assign pipe_ready[STAGE_LSU]       = to_lsu.ready;
  assign pipe_beat[STAGE_LSU]        = 1'b1;
  assign pipe_a[STAGE_LSU]           = to_lsu.a[HALF_LANES-1:0];
  assign pipe_b[STAGE_LSU]           = to_lsu.b[HALF_LANES-1:0];
  assign pipe_c[STAGE_LSU]           = '0;

  sct_opc_stage #(
      .HAS_C(1'b0)
  ) u_stage_alu (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .load_i(stage_load[STAGE_ALU]),
      .head_i(stage_head[STAGE_ALU]),
      .a_i   (stage_data[STAGE_ALU][0]),
      .b_i   (stage_data[STAGE_ALU][1]),
      .c_i   (stage_data[STAGE_ALU][2]),
      .free_o(stage_free[STAGE_ALU]),
      .pipe  (to_alu)
  );

  sct_opc_stage #(
      .HAS_C(1'b1)
  ) u_stage_fma (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .load_i(stage_load[STAGE_FMA]),
      .head_i(stage_head[STAGE_FMA]),
      .a_i   (stage_data[STAGE_FMA][0]),
      .b_i   (stage_data[STAGE_FMA][1]),
      .c_i   (stage_data[STAGE_FMA][2]),
      .free_o(stage_free[STAGE_FMA]),
      .pipe  (to_fma)
  );

  sct_opc_stage #(
      .HAS_C(1'b0)
  ) u_stage_sfu (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .load_i(stage_load[STAGE_SFU]),
      .head_i(stage_head[STAGE_SFU]),
      .a_i   (stage_data[STAGE_SFU][0]),
      .b_i   (stage_data[STAGE_SFU][1]),
      .c_i   (stage_data[STAGE_SFU][2]),
      .free_o(stage_free[STAGE_SFU]),
      .pipe  (to_sfu)
  );

  sct_opc_stage_mma u_stage_mma (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .load_i(stage_load[STAGE_MMA]),
      .head_i(stage_head[STAGE_MMA]),
      .a_i   (stage_data[STAGE_MMA][0]),
      .b_i   (stage_data[STAGE_MMA][1]),
      .c_i   (stage_data[STAGE_MMA][2]),
      .free_o(stage_free[STAGE_MMA]),
      .pipe  (to_mma)
  );

  // LSU STAGING
  // The whole warp goes in one transfer, so the register frees in the cycle it is taken.
  logic       lsu_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // fcsr is not sent to the LSU
  opc_head_t  lsu_head_q;
  /* verilator lint_on UNUSEDSIGNAL */
  warp_data_t lsu_a_q;
  warp_data_t lsu_b_q;

  assign stage_free[STAGE_LSU] = !lsu_valid_q || to_lsu.ready;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      lsu_valid_q <= 1'b0;
    end else if (stage_load[STAGE_LSU]) begin
      lsu_valid_q <= 1'b1;
    end else if (to_lsu.ready) begin
      lsu_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_load[STAGE_LSU]) begin
      lsu_head_q <= stage_head[STAGE_LSU];
      lsu_a_q    <= stage_data[STAGE_LSU][0];
      lsu_b_q    <= stage_data[STAGE_LSU][1];
    end
  end

  assign to_lsu.valid  = lsu_valid_q;
  assign to_lsu.warp   = lsu_head_q.instr.warp;
  assign to_lsu.uop    = lsu_head_q.instr.uop;
  assign to_lsu.pc     = lsu_head_q.instr.pc;
  assign to_lsu.mask   = lsu_head_q.instr.mask;
  assign to_lsu.replay = lsu_head_q.instr.replay;
  assign to_lsu.seq    = lsu_head_q.seq;
  assign to_lsu.a      = lsu_a_q;
  assign to_lsu.b      = lsu_b_q;

endmodule
