// Marks every position of a free bitmap where a run of len free entries starts.
module sct_dispatch_fit #(
    parameter  int unsigned N       = 64,
    parameter  int unsigned MAX_LEN = 8,
    localparam int unsigned LEN_W   = $clog2(MAX_LEN + 1),
    localparam int unsigned LEVELS  = $clog2(MAX_LEN + 1)
) (
    input  logic [    N-1:0] free_i,
    input  logic [LEN_W-1:0] len_i,   // 1 to MAX_LEN
    output logic [    N-1:0] ok_o
);

  // Runs of 2^k free entries, then two such runs overlapping to cover len.
  logic [N-1:0] run[LEVELS];

  assign run[0] = free_i;

  for (genvar k = 1; k < LEVELS; k++) begin : g_level
    assign run[k] = run[k-1] & (run[k-1] >> (1 << (k - 1)));
  end

  logic [LEN_W-1:0] span;  // largest power of two not above len
  logic [N-1:0] base;

  always_comb begin
    span = '0;
    base = run[0];
    for (int k = 0; k < LEVELS; k++) begin
      if (len_i[k]) begin
        span = LEN_W'(1 << k);
        base = run[k];
      end
    end
  end

  assign ok_o = base & (base >> (len_i - span));

endmodule
