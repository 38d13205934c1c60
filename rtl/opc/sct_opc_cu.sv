// One collector unit: an issued instruction waiting for up to three operands.
module sct_opc_cu
  import sct_cfg_pkg::*;
  import sct_pkg::*;
  import sct_opc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // ISSUE
    input logic                    load_i,
    input opc_head_t               head_i,
    input logic      [NUM_OPS-1:0] need_i,
    input bank_t                   bank_i[NUM_OPS],
    input row_t                    row_i [NUM_OPS],

    // BANK READS
    input logic       [NUM_OPS-1:0] grant_i,
    input warp_data_t               rdata_i[NUM_BANKS],

    // MOVE TO STAGING
    input  logic                     move_i,
    output logic                     valid_o,
    output logic                     complete_o,
    output opc_head_t                head_o,
    output logic       [NUM_OPS-1:0] need_o,
    output logic       [NUM_OPS-1:0] inflight_o,
    output bank_t                    bank_o    [NUM_OPS],
    output row_t                     row_o     [NUM_OPS],
    output warp_data_t               data_o    [NUM_OPS]
);

  logic                     valid_q;
  opc_head_t                head_q;
  logic       [NUM_OPS-1:0] need_q;
  logic       [NUM_OPS-1:0] inflight_q;  // read granted last cycle, data on the bank now
  bank_t                    bank_q                                                       [NUM_OPS];
  row_t                     row_q                                                        [NUM_OPS];
  warp_data_t               data_q                                                       [NUM_OPS];

  // CONTROL
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_q    <= 1'b0;
      need_q     <= '0;
      inflight_q <= '0;
    end else if (load_i) begin
      valid_q    <= 1'b1;
      need_q     <= need_i;
      inflight_q <= '0;
    end else begin
      if (move_i) valid_q <= 1'b0;
      need_q     <= need_q & ~grant_i;
      inflight_q <= grant_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      head_q <= head_i;
      bank_q <= bank_i;
      row_q  <= row_i;
    end
  end

  // OPERANDS
  // Operands that are not read are cleared at issue and never touched again.
  for (genvar o = 0; o < NUM_OPS; o++) begin : g_op
    always_ff @(posedge clk_i) begin
      if (load_i) data_q[o] <= '0;
      else if (inflight_q[o]) data_q[o] <= rdata_i[bank_q[o]];
    end
  end

  // The last operands go to the staging register straight from the banks, which frees the unit
  // a cycle sooner.
  for (genvar o = 0; o < NUM_OPS; o++) begin : g_out
    assign data_o[o] = inflight_q[o] ? rdata_i[bank_q[o]] : data_q[o];
  end

  assign valid_o    = valid_q;
  assign complete_o = valid_q && need_q == '0;
  assign head_o     = head_q;
  assign need_o     = valid_q ? need_q : '0;
  assign inflight_o = inflight_q;
  assign bank_o     = bank_q;
  assign row_o      = row_q;

endmodule
