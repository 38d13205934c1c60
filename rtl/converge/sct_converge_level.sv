// One level of the lowest-PC tree used by group selection.
module sct_converge_level #(
    parameter  int unsigned THREADS   = 32,
    parameter  int unsigned NODES_IN  = 32,
    localparam int unsigned NODES_OUT = NODES_IN / 2
) (
    input  logic [ NODES_IN-1:0]       valid_i,
    input  logic [ NODES_IN-1:0][31:0] pc_i,
    input  logic [  THREADS-1:0]       mask_i,
    output logic [NODES_OUT-1:0]       valid_o,
    output logic [NODES_OUT-1:0][31:0] pc_o,
    output logic [  THREADS-1:0]       mask_o
);

  localparam int unsigned SPAN = THREADS / NODES_IN;  // lanes under one input node

  logic [NODES_OUT-1:0] keep_low;
  logic [NODES_OUT-1:0] keep_high;

  // PAIRWISE MINIMUM
  for (genvar n = 0; n < NODES_OUT; n++) begin : g_node
    assign keep_low[n] = valid_i[2*n] && (!valid_i[2*n+1] || pc_i[2*n] <= pc_i[2*n+1]);
    assign keep_high[n] = valid_i[2*n+1] && (!valid_i[2*n] || pc_i[2*n+1] <= pc_i[2*n]);
    assign valid_o[n] = valid_i[2*n] || valid_i[2*n+1];
    assign pc_o[n] = keep_low[n] ? pc_i[2*n] : pc_i[2*n+1];
  end

  // LANES AT THE MINIMUM
  for (genvar lane = 0; lane < THREADS; lane++) begin : g_lane
    localparam int unsigned NODE = lane / SPAN;
    if (NODE % 2 == 0) begin : g_low
      assign mask_o[lane] = mask_i[lane] && keep_low[NODE/2];
    end else begin : g_high
      assign mask_o[lane] = mask_i[lane] && keep_high[NODE/2];
    end
  end

endmodule
