// Retire trace of one partition, sampled on the collector's issue and writeback ports.
module sct_trace_probe
  import sct_cfg_pkg::*;
  import sct_pkg::*;
#(
    parameter int unsigned PARTITION = 0
) (
    input logic clk_i,
    input logic rst_ni,

    // ISSUE
    input logic             issue_valid,
    input lwarp_id_t        issue_warp,
    input word_t            issue_pc,
    input lane_mask_t       issue_mask,
    input logic             issue_replay,
    // The trace reads only the destination, trap and pipe fields.
    /* verilator lint_off UNUSEDSIGNAL */
    input uop_t             issue_uop,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       [7:0] issue_fcsr,

    // WRITEBACK
    input logic             wb_alu_fire,
    input lwarp_id_t        wb_alu_warp,
    input reg_t             wb_alu_rd,
    input logic             wb_alu_rd_we,
    input lane_mask_t       wb_alu_mask,
    input logic             wb_alu_whole,
    input warp_data_t       wb_alu_data,
    input logic             wb_alu_last,
    input logic       [4:0] wb_alu_fflags,

    input logic             wb_fma_fire,
    input lwarp_id_t        wb_fma_warp,
    input reg_t             wb_fma_rd,
    input logic             wb_fma_rd_we,
    input lane_mask_t       wb_fma_mask,
    input logic             wb_fma_whole,
    input warp_data_t       wb_fma_data,
    input logic             wb_fma_last,
    input logic       [4:0] wb_fma_fflags,

    input logic             wb_sfu_fire,
    input lwarp_id_t        wb_sfu_warp,
    input reg_t             wb_sfu_rd,
    input logic             wb_sfu_rd_we,
    input lane_mask_t       wb_sfu_mask,
    input logic             wb_sfu_whole,
    input warp_data_t       wb_sfu_data,
    input logic             wb_sfu_last,
    input logic       [4:0] wb_sfu_fflags,

    input logic             wb_lsu_fire,
    input lwarp_id_t        wb_lsu_warp,
    input reg_t             wb_lsu_rd,
    input logic             wb_lsu_rd_we,
    input lane_mask_t       wb_lsu_mask,
    input logic             wb_lsu_whole,
    input warp_data_t       wb_lsu_data,
    input logic             wb_lsu_last,
    input logic       [4:0] wb_lsu_fflags,

    input logic             wb_mma_fire,
    input lwarp_id_t        wb_mma_warp,
    input reg_t             wb_mma_rd,
    input logic             wb_mma_rd_we,
    input lane_mask_t       wb_mma_mask,
    input logic             wb_mma_whole,
    input warp_data_t       wb_mma_data,
    input logic             wb_mma_last,
    input logic       [4:0] wb_mma_fflags
);

  import "DPI-C" function void sct_dpi_issue(
    input int part,
    input int warp,
    input int pc,
    input int mask,
    input int replay,
    input int rd,
    input int rd_we,
    input int trap,
    input int fcsr,
    input int pipe
  );

  import "DPI-C" function void sct_dpi_wb(
    input int part,
    input int port,
    input int warp,
    input int rd,
    input int rd_we,
    input int mask,
    input int whole,
    input int last,
    input int fflags,
    input bit [1023:0] data
  );

  localparam int unsigned PORTS = 5;

  logic       [PORTS-1:0] fire;
  lwarp_id_t              warp  [PORTS];
  reg_t                   rd    [PORTS];
  logic       [PORTS-1:0] rd_we;
  lane_mask_t             mask  [PORTS];
  logic       [PORTS-1:0] whole;
  warp_data_t             data  [PORTS];
  logic       [PORTS-1:0] last;
  logic       [      4:0] fflags[PORTS];

  // PORT ORDER ALU, FMA, SFU, LSU
  assign fire = {wb_mma_fire, wb_lsu_fire, wb_sfu_fire, wb_fma_fire, wb_alu_fire};
  assign warp = '{wb_alu_warp, wb_fma_warp, wb_sfu_warp, wb_lsu_warp, wb_mma_warp};
  assign rd = '{wb_alu_rd, wb_fma_rd, wb_sfu_rd, wb_lsu_rd, wb_mma_rd};
  assign rd_we = {wb_mma_rd_we, wb_lsu_rd_we, wb_sfu_rd_we, wb_fma_rd_we, wb_alu_rd_we};
  assign mask = '{wb_alu_mask, wb_fma_mask, wb_sfu_mask, wb_lsu_mask, wb_mma_mask};
  assign whole = {wb_mma_whole, wb_lsu_whole, wb_sfu_whole, wb_fma_whole, wb_alu_whole};
  assign data = '{wb_alu_data, wb_fma_data, wb_sfu_data, wb_lsu_data, wb_mma_data};
  assign last = {wb_mma_last, wb_lsu_last, wb_sfu_last, wb_fma_last, wb_alu_last};
  assign fflags = '{wb_alu_fflags, wb_fma_fflags, wb_sfu_fflags, wb_lsu_fflags, wb_mma_fflags};

  // Writebacks are reported before issues of the same edge.
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      for (int port = 0; port < PORTS; port++) begin
        if (fire[port]) begin
          sct_dpi_wb(PARTITION, port, int'(warp[port]), int'(rd[port]), int'(rd_we[port]),
                     int'(mask[port]), int'(whole[port]), int'(last[port]), int'(fflags[port]),
                     data[port]);
        end
      end
      if (issue_valid) begin
        sct_dpi_issue(PARTITION, int'(issue_warp), int'(issue_pc), int'(issue_mask),
                      int'(issue_replay), int'(issue_uop.rd), int'(issue_uop.rd_we),
                      int'(issue_uop.trap), int'(issue_fcsr), int'(issue_uop.pipe));
      end
    end
  end

endmodule
