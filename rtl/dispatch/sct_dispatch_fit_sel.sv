// Decodes a run length into the one-hot selects of sct_dispatch_fit.
module sct_dispatch_fit_sel #(
    parameter  int unsigned MAX_LEN = 8,
    localparam int unsigned LEN_W   = $clog2(MAX_LEN + 1),
    localparam int unsigned LEVELS  = $clog2(MAX_LEN + 1)
) (
    input  logic [  LEN_W-1:0] len_i,    // 1 to MAX_LEN
    output logic [ LEVELS-1:0] level_o,
    output logic [MAX_LEN-1:0] shift_o
);

  logic [LEN_W-1:0] span;

  always_comb begin
    span = '0;
    level_o = LEVELS'(1);
    for (int k = 0; k < LEVELS; k++) begin
      if (len_i[k]) begin
        span = LEN_W'(1 << k);
        level_o = LEVELS'(1) << k;
      end
    end
    shift_o = MAX_LEN'(1) << (len_i - span);
  end

endmodule
