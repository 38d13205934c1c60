// Reference pick of a round-robin arbiter, for checkers that compare a grant against it.
module sct_turn_chk #(
    parameter int unsigned WIDTH = 4
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [WIDTH-1:0] want_i,   // requesters asking this cycle
    input  logic [WIDTH-1:0] grant_i,  // the one picked, or none
    output logic [WIDTH-1:0] next_o    // the one the turn gives
);

  logic [WIDTH-1:0] above_q;  // requesters after the last pick
  logic [WIDTH-1:0] above_d;
  logic [WIDTH-1:0] lowest;
  logic [WIDTH-1:0] lowest_above;

  always_comb begin
    lowest = '0;
    lowest_above = '0;
    for (int i = WIDTH - 1; i >= 0; i--) begin
      if (want_i[i]) lowest = WIDTH'(1) << i;
      if (want_i[i] && above_q[i]) lowest_above = WIDTH'(1) << i;
    end
    next_o  = (want_i & above_q) != '0 ? lowest_above : lowest;

    above_d = '0;
    for (int i = 1; i < WIDTH; i++) above_d[i] = above_d[i-1] | grant_i[i-1];
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) above_q <= '0;
    else if (grant_i != '0) above_q <= above_d;
  end

endmodule
