// Order in which shared memory takes accesses, for the shared-memory order check.
module sct_smem_probe
  import sct_cfg_pkg::*;
  import sct_pkg::*;
  import sct_mem_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       take,
    // The probe reads the partition, warp and PC of the instruction.
    /* verilator lint_off UNUSEDSIGNAL */
    input lsu_inst_t  inst,
    /* verilator lint_on UNUSEDSIGNAL */
    input lane_mask_t lanes
);

  import "DPI-C" function void sct_dpi_smem(
    input int part,
    input int warp,
    input int pc,
    input int lanes
  );

  always_ff @(posedge clk_i) begin
    if (rst_ni && take) begin
      sct_dpi_smem(int'(inst.part), int'(inst.lwarp), int'(inst.pc), int'(lanes));
    end
  end

endmodule
