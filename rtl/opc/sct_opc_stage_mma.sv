// Staging register of the matrix pipe, holding its three source rows whole.
module sct_opc_stage_mma
  import sct_cfg_pkg::*;
  import sct_pkg::*;
  import sct_opc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic       load_i,
    input  opc_head_t  head_i,
    input  warp_data_t a_i,
    input  warp_data_t b_i,
    input  warp_data_t c_i,
    output logic       free_o,  // a load is taken this cycle

    sct_mma_if.opc pipe
);

  logic       valid_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // The sequence number is read by the LSU only
  opc_head_t  head_q;
  /* verilator lint_on UNUSEDSIGNAL */
  warp_data_t a_q;
  warp_data_t b_q;
  warp_data_t c_q;

  // The pipe reads the rows in both of its beats and takes the instruction with the second,
  // so the register frees only then.
  assign free_o = !valid_q || pipe.ready;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else if (load_i) begin
      valid_q <= 1'b1;
    end else if (pipe.ready) begin
      valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      head_q <= head_i;
      a_q    <= a_i;
      b_q    <= b_i;
      c_q    <= c_i;
    end
  end

  assign pipe.valid = valid_q;
  assign pipe.head  = head_q.instr;
  assign pipe.a     = a_q;
  assign pipe.b     = b_q;
  assign pipe.c     = c_q;

endmodule
