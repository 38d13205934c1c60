// Marks every position of a free bitmap where a run of len free entries starts.
module sct_dispatch_fit #(
    parameter  int unsigned N       = 64,
    parameter  int unsigned MAX_LEN = 8,
    localparam int unsigned LEVELS  = $clog2(MAX_LEN + 1)
) (
    input  logic [      N-1:0] free_i,
    input  logic [ LEVELS-1:0] level_i,  // one-hot: largest power of two not above len
    input  logic [MAX_LEN-1:0] shift_i,  // one-hot: len less that power
    output logic [      N-1:0] ok_o
);

  // Runs of 2^k free entries, then two such runs overlapping to cover len.
  logic [N-1:0] run[LEVELS];

  assign run[0] = free_i;

  for (genvar k = 1; k < LEVELS; k++) begin : g_level
    assign run[k] = run[k-1] & (run[k-1] >> (1 << (k - 1)));
  end

  // One-hot selects keep the decode of len off the path from the free map.
  logic [N-1:0] base;

  always_comb begin
    base = '0;
    for (int k = 0; k < LEVELS; k++) begin
      if (level_i[k]) base = base | run[k];
    end
    ok_o = '0;
    for (int s = 0; s < MAX_LEN; s++) begin
      if (shift_i[s]) ok_o = ok_o | (base & (base >> s));
    end
  end

endmodule
