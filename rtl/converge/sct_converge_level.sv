// One level of the lowest-PC tree used by group selection, over groups of GROUP nodes.
module sct_converge_level #(
    parameter  int unsigned THREADS   = 32,
    parameter  int unsigned NODES_IN  = 32,
    parameter  int unsigned GROUP     = 2,
    localparam int unsigned NODES_OUT = NODES_IN / GROUP
) (
    input  logic [ NODES_IN-1:0]       valid_i,
    input  logic [ NODES_IN-1:0][31:0] pc_i,
    input  logic [  THREADS-1:0]       mask_i,
    output logic [NODES_OUT-1:0]       valid_o,
    output logic [NODES_OUT-1:0][31:0] pc_o,
    output logic [  THREADS-1:0]       mask_o
);

  localparam int unsigned SPAN = THREADS / NODES_IN;  // lanes under one input node

  logic [NODES_IN-1:0] keep;

  // LOWEST PC OF EACH GROUP
  // Every pair of a group is compared at once, so a group of four costs one compare in series
  // and not two. The kept nodes hold equal PCs, so the OR of the kept PCs is their PC.
  for (genvar n = 0; n < NODES_OUT; n++) begin : g_node
    for (genvar i = 0; i < GROUP; i++) begin : g_member
      localparam int unsigned NODE = n * GROUP + i;

      logic [GROUP-1:0] not_above;  // at or below member j, or member j empty

      for (genvar j = 0; j < GROUP; j++) begin : g_other
        if (j == i) begin : g_self
          assign not_above[j] = 1'b1;
        end else begin : g_pair
          assign not_above[j] = !valid_i[n*GROUP+j] || (pc_i[NODE] <= pc_i[n*GROUP+j]);
        end
      end

      assign keep[NODE] = valid_i[NODE] && (&not_above);
    end

    always_comb begin
      pc_o[n] = '0;
      for (int i = 0; i < GROUP; i++) begin
        if (keep[n*GROUP+i]) pc_o[n] = pc_o[n] | pc_i[n*GROUP+i];
      end
    end

    assign valid_o[n] = |valid_i[n*GROUP+:GROUP];
  end

  // LANES AT THE MINIMUM
  for (genvar lane = 0; lane < THREADS; lane++) begin : g_lane
    assign mask_o[lane] = mask_i[lane] && keep[lane/SPAN];
  end

endmodule
