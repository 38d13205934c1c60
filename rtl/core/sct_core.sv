// Scoter-SM shader core top level.
module sct_core
  import sct_cfg_pkg::*;
  import sct_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // LAUNCH
    input  logic        launch_valid_i,
    output logic        launch_ready_o,
    input  logic [31:0] launch_pc_i,
    input  logic [31:0] launch_cta_i,
    input  logic [10:0] launch_threads_i,
    input  logic [ 6:0] launch_regs_i,
    input  logic [16:0] launch_smem_i,
    input  logic [31:0] launch_param_i,

    // COMPLETION
    output logic        done_valid_o,
    input  logic        done_ready_i,
    output logic [31:0] done_cta_o,
    output logic [ 1:0] done_status_o,
    output logic [ 4:0] done_warp_o,
    output logic [31:0] done_mask_o,
    output logic [31:0] done_pc_o,
    output logic [ 3:0] done_cause_o,

    // AXI4 MASTER
    output logic                  m_axi_awvalid_o,
    input  logic                  m_axi_awready_i,
    output logic [  AXI_ID_W-1:0] m_axi_awid_o,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr_o,
    output logic [           7:0] m_axi_awlen_o,
    output logic [           2:0] m_axi_awsize_o,
    output logic [           1:0] m_axi_awburst_o,
    output logic                  m_axi_wvalid_o,
    input  logic                  m_axi_wready_i,
    output logic [AXI_DATA_W-1:0] m_axi_wdata_o,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb_o,
    output logic                  m_axi_wlast_o,
    input  logic                  m_axi_bvalid_i,
    output logic                  m_axi_bready_o,
    input  logic [  AXI_ID_W-1:0] m_axi_bid_i,
    input  logic [           1:0] m_axi_bresp_i,
    output logic                  m_axi_arvalid_o,
    input  logic                  m_axi_arready_i,
    output logic [  AXI_ID_W-1:0] m_axi_arid_o,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr_o,
    output logic [           7:0] m_axi_arlen_o,
    output logic [           2:0] m_axi_arsize_o,
    output logic [           1:0] m_axi_arburst_o,
    input  logic                  m_axi_rvalid_i,
    output logic                  m_axi_rready_o,
    input  logic [  AXI_ID_W-1:0] m_axi_rid_i,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata_i,
    input  logic [           1:0] m_axi_rresp_i,
    input  logic                  m_axi_rlast_i,

    // ATOMIC PORT
    output logic                 atom_req_valid_o,
    input  logic                 atom_req_ready_i,
    output logic [          3:0] atom_req_op_o,
    output logic [         31:0] atom_req_addr_o,
    output logic [         31:0] atom_req_data_o,
    output logic [ATOM_ID_W-1:0] atom_req_id_o,
    input  logic                 atom_rsp_valid_i,
    output logic                 atom_rsp_ready_o,
    input  logic [         31:0] atom_rsp_data_i,
    input  logic                 atom_rsp_err_i,

    // APB SLAVE
    input  logic        apb_psel_i,
    input  logic        apb_penable_i,
    input  logic        apb_pwrite_i,
    input  logic [11:0] apb_paddr_i,
    input  logic [31:0] apb_pwdata_i,
    output logic [31:0] apb_prdata_o,
    output logic        apb_pready_o,
    output logic        apb_pslverr_o
);

  logic rst_n;

  sct_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // SHARED CONNECTIONS
  sct_warp_ctl_if warp_ctl ();
  sct_ctx_if ctx ();
  sct_ctrl_if ctrl ();
  sct_status_if status ();
  sct_perf_mem_if perf_mem ();
  sct_refill_if refill ();
  sct_axi_if axi ();
  sct_atom_if atom ();
  sct_dmem_if dmem ();
  sct_trap_if trap_lsu ();

  sct_trap_if trap_sched[NUM_PARTITIONS] ();
  sct_trap_if trap_alu[NUM_PARTITIONS] ();
  sct_trap_if trap_mma[NUM_PARTITIONS] ();
  sct_cta_if cta[NUM_PARTITIONS] ();
  sct_redirect_if redirect[NUM_PARTITIONS] ();
  sct_ibuf_if ibuf[NUM_PARTITIONS] ();
  sct_lsu_in_if to_lsu[NUM_PARTITIONS] ();
  sct_wb_if wb_lsu[NUM_PARTITIONS] ();
  sct_lsu_evt_if lsu_evt[NUM_PARTITIONS] ();
  sct_perf_part_if perf_part[NUM_PARTITIONS] ();

  logic [NUM_WARPS-1:0] warp_idle;

  // DISPATCH
  launch_t launch;
  done_t done;

  assign launch.pc = launch_pc_i;
  assign launch.cta = launch_cta_i;
  assign launch.threads = launch_threads_i;
  assign launch.regs = launch_regs_i;
  assign launch.smem_bytes = launch_smem_i;
  assign launch.param = launch_param_i;

  sct_dispatch u_dispatch (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .launch_valid_i(launch_valid_i),
      .launch_ready_o(launch_ready_o),
      .launch_i      (launch),
      .done_valid_o  (done_valid_o),
      .done_ready_i  (done_ready_i),
      .done_o        (done),
      .warp_idle_i   (warp_idle),
      .warp_ctl      (warp_ctl),
      .ctx           (ctx),
      .cta           (cta),
      .trap_sched    (trap_sched),
      .trap_alu      (trap_alu),
      .trap_mma      (trap_mma),
      .trap_lsu      (trap_lsu),
      .ctrl          (ctrl),
      .status        (status)
  );

  assign done_cta_o = done.cta;
  assign done_status_o = done.status;
  assign done_warp_o = done.warp;
  assign done_mask_o = done.mask;
  assign done_pc_o = done.pc;
  assign done_cause_o = done.cause;

  // FRONT END
  sct_fetch u_fetch (
      .clk_i   (clk_i),
      .rst_ni  (rst_n),
      .warp_ctl(warp_ctl),
      .redirect(redirect),
      .ibuf    (ibuf),
      .refill  (refill),
      .ctrl    (ctrl),
      .perf    (perf_mem)
  );

  // PARTITIONS
  for (genvar p = 0; p < NUM_PARTITIONS; p++) begin : g_part
    sct_issue_if issue ();
    sct_retire_if retire ();
    sct_branch_if branch ();
    sct_pipe_if to_alu ();
    sct_pipe_if to_fma ();
    sct_pipe_if to_sfu ();
    sct_mma_if to_mma ();
    sct_wb_if wb_alu ();
    sct_wb_if wb_fma ();
    sct_wb_if wb_sfu ();
    sct_wb_if wb_mma ();

    sct_converge #(
        .PARTITION(p)
    ) u_converge (
        .clk_i   (clk_i),
        .rst_ni  (rst_n),
        .warp_ctl(warp_ctl),
        .branch  (branch),
        .redirect(redirect[p]),
        .cta     (cta[p]),
        .ctrl    (ctrl)
    );

    sct_sched #(
        .PARTITION(p)
    ) u_sched (
        .clk_i      (clk_i),
        .rst_ni     (rst_n),
        .warp_ctl   (warp_ctl),
        .ibuf       (ibuf[p]),
        .issue      (issue),
        .retire     (retire),
        .lsu_evt    (lsu_evt[p]),
        .trap       (trap_sched[p]),
        .ctrl       (ctrl),
        .perf       (perf_part[p]),
        .warp_idle_o(warp_idle[p*WARPS_PER_PARTITION+:WARPS_PER_PARTITION])
    );

    sct_opc #(
        .PARTITION(p)
    ) u_opc (
        .clk_i   (clk_i),
        .rst_ni  (rst_n),
        .warp_ctl(warp_ctl),
        .issue   (issue),
        .to_alu  (to_alu),
        .to_fma  (to_fma),
        .to_sfu  (to_sfu),
        .to_mma  (to_mma),
        .to_lsu  (to_lsu[p]),
        .wb_alu  (wb_alu),
        .wb_fma  (wb_fma),
        .wb_sfu  (wb_sfu),
        .wb_mma  (wb_mma),
        .wb_lsu  (wb_lsu[p]),
        .retire  (retire),
        .perf    (perf_part[p])
    );

    sct_alu #(
        .PARTITION(p)
    ) u_alu (
        .clk_i (clk_i),
        .rst_ni(rst_n),
        .pipe  (to_alu),
        .wb    (wb_alu),
        .branch(branch),
        .ctx   (ctx),
        .trap  (trap_alu[p]),
        .perf  (perf_part[p]),
        .credit(issue)
    );

    sct_fma u_fma (
        .clk_i (clk_i),
        .rst_ni(rst_n),
        .pipe  (to_fma),
        .wb    (wb_fma),
        .perf  (perf_part[p])
    );

    sct_sfu u_sfu (
        .clk_i (clk_i),
        .rst_ni(rst_n),
        .pipe  (to_sfu),
        .wb    (wb_sfu),
        .perf  (perf_part[p])
    );

    sct_mma #(
        .PARTITION(p)
    ) u_mma (
        .clk_i (clk_i),
        .rst_ni(rst_n),
        .pipe  (to_mma),
        .wb    (wb_mma),
        .trap  (trap_mma[p]),
        .perf  (perf_part[p])
    );
  end

  // MEMORY PATH
  sct_lsu u_lsu (
      .clk_i   (clk_i),
      .rst_ni  (rst_n),
      .warp_ctl(warp_ctl),
      .pipe    (to_lsu),
      .wb      (wb_lsu),
      .evt     (lsu_evt),
      .ctx     (ctx),
      .trap    (trap_lsu),
      .dmem    (dmem),
      .perf    (perf_mem)
  );

  sct_l1d u_l1d (
      .clk_i (clk_i),
      .rst_ni(rst_n),
      .dmem  (dmem),
      .refill(refill),
      .axi   (axi),
      .atom  (atom),
      .perf  (perf_mem)
  );

  assign m_axi_awvalid_o = axi.aw_valid;
  assign axi.aw_ready = m_axi_awready_i;
  assign m_axi_awid_o = axi.aw_id;
  assign m_axi_awaddr_o = axi.aw_addr;
  assign m_axi_awlen_o = axi.aw_len;
  assign m_axi_awsize_o = axi.aw_size;
  assign m_axi_awburst_o = axi.aw_burst;
  assign m_axi_wvalid_o = axi.w_valid;
  assign axi.w_ready = m_axi_wready_i;
  assign m_axi_wdata_o = axi.w_data;
  assign m_axi_wstrb_o = axi.w_strb;
  assign m_axi_wlast_o = axi.w_last;
  assign axi.b_valid = m_axi_bvalid_i;
  assign m_axi_bready_o = axi.b_ready;
  assign axi.b_id = m_axi_bid_i;
  assign axi.b_resp = m_axi_bresp_i;
  assign m_axi_arvalid_o = axi.ar_valid;
  assign axi.ar_ready = m_axi_arready_i;
  assign m_axi_arid_o = axi.ar_id;
  assign m_axi_araddr_o = axi.ar_addr;
  assign m_axi_arlen_o = axi.ar_len;
  assign m_axi_arsize_o = axi.ar_size;
  assign m_axi_arburst_o = axi.ar_burst;
  assign axi.r_valid = m_axi_rvalid_i;
  assign m_axi_rready_o = axi.r_ready;
  assign axi.r_id = m_axi_rid_i;
  assign axi.r_data = m_axi_rdata_i;
  assign axi.r_resp = m_axi_rresp_i;
  assign axi.r_last = m_axi_rlast_i;

  assign atom_req_valid_o = atom.req_valid;
  assign atom.req_ready = atom_req_ready_i;
  assign atom_req_op_o = atom.req_op;
  assign atom_req_addr_o = atom.req_addr;
  assign atom_req_data_o = atom.req_data;
  assign atom_req_id_o = atom.req_id;
  assign atom.rsp_valid = atom_rsp_valid_i;
  assign atom_rsp_ready_o = atom.rsp_ready;
  assign atom.rsp_data = atom_rsp_data_i;
  assign atom.rsp_err = atom_rsp_err_i;

  // CONTROL REGISTERS
  sct_regs u_regs (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .psel_i       (apb_psel_i),
      .penable_i    (apb_penable_i),
      .pwrite_i     (apb_pwrite_i),
      .paddr_i      (apb_paddr_i),
      .pwdata_i     (apb_pwdata_i),
      .prdata_o     (apb_prdata_o),
      .pready_o     (apb_pready_o),
      .pslverr_o    (apb_pslverr_o),
      .axi_rd_beat_i(m_axi_rvalid_i & m_axi_rready_o),
      .axi_wr_beat_i(m_axi_wvalid_o & m_axi_wready_i),
      .ctrl         (ctrl),
      .status       (status),
      .perf_part    (perf_part),
      .perf_mem     (perf_mem)
  );

endmodule
