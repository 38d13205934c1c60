// Reset of the synthesized core netlist from unknown state.
`timescale 1ns / 1ps
module sct_core_reset_tb;
  import sct_cfg_pkg::*;
  import sct_pkg::*;

  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned CHECK_CYCLES = 32;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  // IDLE INPUTS
  // Handshake inputs are idle and every data input is unknown.
  logic                  axi_awready = 1'b0;
  logic                  axi_wready = 1'b0;
  logic                  axi_bvalid = 1'b0;
  logic [  AXI_ID_W-1:0] axi_bid = 'x;
  logic [           1:0] axi_bresp = 'x;
  logic                  axi_arready = 1'b0;
  logic                  axi_rvalid = 1'b0;
  logic [  AXI_ID_W-1:0] axi_rid = 'x;
  logic [AXI_DATA_W-1:0] axi_rdata = 'x;
  logic [           1:0] axi_rresp = 'x;
  logic                  axi_rlast = 'x;

  // CONTROL OUTPUTS
  logic launch_ready;
  logic done_valid;
  logic axi_awvalid;
  logic axi_wvalid;
  logic axi_bready;
  logic axi_arvalid;
  logic axi_rready;
  logic atom_req_valid;
  logic atom_rsp_ready;
  logic apb_pready;
  logic apb_pslverr;

  sct_core u_core (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .launch_valid_i  (1'b0),
      .launch_ready_o  (launch_ready),
      .launch_pc_i     ('x),
      .launch_cta_i    ('x),
      .launch_threads_i('x),
      .launch_regs_i   ('x),
      .launch_smem_i   ('x),
      .launch_param_i  ('x),
      .done_valid_o    (done_valid),
      .done_ready_i    (1'b0),
      .done_cta_o      (),
      .done_status_o   (),
      .done_warp_o     (),
      .done_mask_o     (),
      .done_pc_o       (),
      .done_cause_o    (),
      .m_axi_awvalid_o (axi_awvalid),
      .m_axi_awready_i (axi_awready),
      .m_axi_awid_o    (),
      .m_axi_awaddr_o  (),
      .m_axi_awlen_o   (),
      .m_axi_awsize_o  (),
      .m_axi_awburst_o (),
      .m_axi_wvalid_o  (axi_wvalid),
      .m_axi_wready_i  (axi_wready),
      .m_axi_wdata_o   (),
      .m_axi_wstrb_o   (),
      .m_axi_wlast_o   (),
      .m_axi_bvalid_i  (axi_bvalid),
      .m_axi_bready_o  (axi_bready),
      .m_axi_bid_i     (axi_bid),
      .m_axi_bresp_i   (axi_bresp),
      .m_axi_arvalid_o (axi_arvalid),
      .m_axi_arready_i (axi_arready),
      .m_axi_arid_o    (),
      .m_axi_araddr_o  (),
      .m_axi_arlen_o   (),
      .m_axi_arsize_o  (),
      .m_axi_arburst_o (),
      .m_axi_rvalid_i  (axi_rvalid),
      .m_axi_rready_o  (axi_rready),
      .m_axi_rid_i     (axi_rid),
      .m_axi_rdata_i   (axi_rdata),
      .m_axi_rresp_i   (axi_rresp),
      .m_axi_rlast_i   (axi_rlast),
      .atom_req_valid_o(atom_req_valid),
      .atom_req_ready_i(1'b0),
      .atom_req_op_o   (),
      .atom_req_addr_o (),
      .atom_req_data_o (),
      .atom_req_id_o   (),
      .atom_rsp_valid_i(1'b0),
      .atom_rsp_ready_o(atom_rsp_ready),
      .atom_rsp_data_i ('x),
      .atom_rsp_err_i  ('x),
      .apb_psel_i      (1'b0),
      .apb_penable_i   (1'b0),
      .apb_pwrite_i    ('x),
      .apb_paddr_i     ('x),
      .apb_pwdata_i    ('x),
      .apb_prdata_o    (),
      .apb_pready_o    (apb_pready),
      .apb_pslverr_o   (apb_pslverr)
  );

  always #1.5625 clk = ~clk;

  logic [10:0] control;
  assign control = {
    launch_ready,
    done_valid,
    axi_awvalid,
    axi_wvalid,
    axi_bready,
    axi_arvalid,
    axi_rready,
    atom_req_valid,
    atom_rsp_ready,
    apb_pready,
    apb_pslverr
  };

  initial begin
    repeat (RESET_CYCLES) @(posedge clk);
    #0.5 rst_n = 1'b1;

    // The first cycle after reset and those behind it
    repeat (CHECK_CYCLES) begin
      @(negedge clk);
      if ($isunknown(control)) begin
        $error("control outputs unknown after reset: %b", control);
        $finish;
      end
    end
    $display("reset from unknown state: every control output known for %0d cycles", CHECK_CYCLES);
    $finish;
  end
endmodule
