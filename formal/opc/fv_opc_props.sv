// Proof obligations bound into the operand collector for the formal harness.
module fv_opc_props
  import sct_cfg_pkg::*;
  import sct_pkg::*;
  import sct_opc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [NUM_WB-1:0] write_grant[NUM_BANKS],
    input logic [NUM_CU*NUM_OPS-1:0] read_grant[NUM_BANKS],
    input logic [NUM_WB-1:0] merge_q,
    input bank_t merge_bank_q[NUM_WB],

    input logic [NUM_CU-1:0] cu_load,
    input logic [NUM_CU-1:0] cu_move,
    input logic [NUM_CU-1:0] cu_valid,
    input logic [NUM_OPS-1:0] cu_need[NUM_CU],
    input logic [NUM_OPS-1:0] cu_inflight[NUM_CU],
    input logic [NUM_OPS-1:0] cu_grant[NUM_CU],

    input logic       mma_valid,
    input logic       mma_ready,
    input opc_head_t  mma_head,
    input warp_data_t mma_a,
    input warp_data_t mma_b,
    input warp_data_t mma_c
);

  logic               past_valid_q;
  logic [NUM_OPS-1:0] need_q       [NUM_CU];
  logic [NUM_OPS-1:0] grant_q      [NUM_CU];
  logic [ NUM_CU-1:0] load_q;

  always_ff @(posedge clk_i) begin
    past_valid_q <= rst_ni;
    need_q       <= cu_need;
    grant_q      <= cu_grant;
    load_q       <= cu_load;
  end

  // MATRIX STAGING HELD
  // A matrix instruction on offer keeps its head and its three whole rows until it is taken.
  logic                            mma_held_q;
  logic [   $bits(opc_head_t)-1:0] mma_head_q;
  logic [3*$bits(warp_data_t)-1:0] mma_rows_q;

  always_ff @(posedge clk_i) begin
    mma_held_q <= rst_ni && mma_valid && !mma_ready;
    mma_head_q <= mma_head;
    mma_rows_q <= {mma_a, mma_b, mma_c};
  end

  always_comb begin
    if (rst_ni && past_valid_q && mma_held_q) begin
      assert (mma_valid);
      assert (mma_head == mma_head_q);
      assert ({mma_a, mma_b, mma_c} == mma_rows_q);
    end
  end

  // ONE ACCESS PER BANK
  for (genvar k = 0; k < NUM_BANKS; k++) begin : g_bank
    logic [NUM_WB-1:0] merge_here;
    logic [NUM_WB+NUM_WB+NUM_CU*NUM_OPS-1:0] users;

    for (genvar p = 0; p < NUM_WB; p++) begin : g_port
      assign merge_here[p] = merge_q[p] && merge_bank_q[p] == bank_t'(k);
    end

    assign users = {write_grant[k], merge_here, read_grant[k]};

    always_comb begin
      if (rst_ni) assert ((users & (users - 1'b1)) == '0);
    end
  end

  // NO OPERAND LOST OR DUPLICATED
  for (genvar c = 0; c < NUM_CU; c++) begin : g_cu
    always_comb begin
      if (rst_ni) begin
        assert ((cu_grant[c] & ~cu_need[c]) == '0);
        if (cu_move[c]) assert (cu_valid[c] && cu_need[c] == '0);
        if (cu_load[c]) assert (!cu_valid[c] || cu_move[c]);
      end
      if (rst_ni && past_valid_q && !load_q[c]) begin
        assert ((need_q[c] & ~grant_q[c]) == cu_need[c]);
        assert (cu_inflight[c] == grant_q[c]);
      end
    end

    for (genvar o = 0; o < NUM_OPS; o++) begin : g_op
      logic [NUM_BANKS-1:0] banks;
      for (genvar k = 0; k < NUM_BANKS; k++) begin : g_bank
        assign banks[k] = read_grant[k][c*NUM_OPS+o];
      end
      always_comb begin
        if (rst_ni) assert ((banks & (banks - 1'b1)) == '0);
      end
    end
  end

endmodule

bind sct_opc fv_opc_props u_fv_opc_props (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .write_grant (write_grant),
    .read_grant  (read_grant),
    .merge_q     (merge_q),
    .merge_bank_q(merge_bank_q),
    .cu_load     (cu_load),
    .cu_move     (cu_move),
    .cu_valid    (cu_valid),
    .cu_need     (cu_need),
    .cu_inflight (cu_inflight),
    .cu_grant    (cu_grant),
    .mma_valid   (to_mma.valid),
    .mma_ready   (to_mma.ready),
    .mma_head    (pipe_head[STAGE_MMA]),
    .mma_a       (to_mma.a),
    .mma_b       (to_mma.b),
    .mma_c       (to_mma.c)
);
