// Round-robin arbiter whose pointer moves past each used grant.
module sct_opc_arb #(
    parameter int unsigned N = 4
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic [N-1:0] req_i,
    input  logic         advance_i,  // the grant was used this cycle
    output logic [N-1:0] grant_o
);

  logic [N-1:0] above_q;  // requesters after the last winner
  logic [N-1:0] above_d;
  logic [N-1:0] req_high;
  logic [N-1:0] grant_high;
  logic [N-1:0] grant_low;

  assign req_high = req_i & above_q;

  always_comb begin
    grant_high = '0;
    grant_low  = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (req_high[i]) grant_high = N'(1) << i;
      if (req_i[i]) grant_low = N'(1) << i;
    end
  end

  assign grant_o = (req_high != '0) ? grant_high : grant_low;

  always_comb begin
    above_d = '0;
    for (int i = 1; i < N; i++) above_d[i] = above_d[i-1] | grant_o[i-1];
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) above_q <= '0;
    else if (advance_i && grant_o != '0) above_q <= above_d;
  end

endmodule
