// Three-stage lowest-PC search that forms the next group of a warp.
module sct_converge_select #(
    parameter  int unsigned THREADS = 32,
    parameter  int unsigned WARPS   = 16,
    localparam int unsigned WIDX_W  = (WARPS > 1) ? $clog2(WARPS) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // CANDIDATES
    input logic                     in_valid_i,
    input logic [ WIDX_W-1:0]       in_warp_i,
    input logic                     in_from_yield_i,
    input logic [THREADS-1:0]       in_cand_i,
    input logic [THREADS-1:0][31:0] in_pc_i,

    // LAUNCH DROPS THE WARP'S SEARCH
    input logic              kill_valid_i,
    input logic [WIDX_W-1:0] kill_warp_i,

    // RESULT
    output logic               out_valid_o,
    output logic [ WIDX_W-1:0] out_warp_o,
    output logic               out_from_yield_o,
    output logic               out_found_o,
    output logic [       31:0] out_pc_o,
    output logic [THREADS-1:0] out_mask_o
);

  localparam int unsigned LEVELS = $clog2(THREADS);
  localparam int unsigned END1 = 1;
  localparam int unsigned END2 = (LEVELS < 3) ? LEVELS : 3;
  localparam int unsigned NODES1 = THREADS >> END1;
  localparam int unsigned NODES2 = THREADS >> END2;

  if (THREADS < 4 || (1 << LEVELS) != THREADS) begin : g_bad_threads
    $fatal(1, "sct_converge_select: THREADS must be a power of two of at least 4");
  end

  // STAGE REGISTERS
  logic                     s1_valid_q;
  logic [ WIDX_W-1:0]       s1_warp_q;
  logic                     s1_from_yield_q;
  logic [ NODES1-1:0]       s1_node_q;
  logic [ NODES1-1:0][31:0] s1_pc_q;
  logic [THREADS-1:0]       s1_mask_q;

  logic                     s2_valid_q;
  logic [ WIDX_W-1:0]       s2_warp_q;
  logic                     s2_from_yield_q;
  logic [ NODES2-1:0]       s2_node_q;
  logic [ NODES2-1:0][31:0] s2_pc_q;
  logic [THREADS-1:0]       s2_mask_q;

  logic                     s3_valid_q;
  logic [ WIDX_W-1:0]       s3_warp_q;
  logic                     s3_from_yield_q;
  logic                     s3_node_q;
  logic [       31:0]       s3_pc_q;
  logic [THREADS-1:0]       s3_mask_q;

  // TREE LEVELS
  for (genvar k = 1; k <= LEVELS; k++) begin : g_level
    localparam int unsigned NODES = THREADS >> (k - 1);

    logic [        NODES-1:0]       in_node;
    logic [        NODES-1:0][31:0] in_pc;
    logic [      THREADS-1:0]       in_mask;
    logic [(NODES / 2) - 1:0]       out_node;
    logic [(NODES / 2) - 1:0][31:0] out_pc;
    logic [      THREADS-1:0]       out_mask;

    if (k == 1) begin : g_from_lanes
      assign in_node = in_cand_i;
      assign in_pc   = in_pc_i;
      assign in_mask = in_cand_i;
    end else if (k - 1 == END1) begin : g_from_s1
      assign in_node = s1_node_q;
      assign in_pc   = s1_pc_q;
      assign in_mask = s1_mask_q;
    end else if (k - 1 == END2) begin : g_from_s2
      assign in_node = s2_node_q;
      assign in_pc   = s2_pc_q;
      assign in_mask = s2_mask_q;
    end else begin : g_chain
      assign in_node = g_level[k-1].out_node;
      assign in_pc   = g_level[k-1].out_pc;
      assign in_mask = g_level[k-1].out_mask;
    end

    sct_converge_level #(
        .THREADS (THREADS),
        .NODES_IN(NODES)
    ) u_level (
        .valid_i(in_node),
        .pc_i   (in_pc),
        .mask_i (in_mask),
        .valid_o(out_node),
        .pc_o   (out_pc),
        .mask_o (out_mask)
    );
  end

  // PIPELINE
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= in_valid_i && !(kill_valid_i && kill_warp_i == in_warp_i);
      s2_valid_q <= s1_valid_q && !(kill_valid_i && kill_warp_i == s1_warp_q);
      s3_valid_q <= s2_valid_q && !(kill_valid_i && kill_warp_i == s2_warp_q);
    end
  end

  always_ff @(posedge clk_i) begin
    s1_warp_q       <= in_warp_i;
    s1_from_yield_q <= in_from_yield_i;
    s1_node_q       <= g_level[END1].out_node;
    s1_pc_q         <= g_level[END1].out_pc;
    s1_mask_q       <= g_level[END1].out_mask;

    s2_warp_q       <= s1_warp_q;
    s2_from_yield_q <= s1_from_yield_q;
    s2_node_q       <= g_level[END2].out_node;
    s2_pc_q         <= g_level[END2].out_pc;
    s2_mask_q       <= g_level[END2].out_mask;

    s3_warp_q       <= s2_warp_q;
    s3_from_yield_q <= s2_from_yield_q;
  end

  if (END2 == LEVELS) begin : g_last_copy
    always_ff @(posedge clk_i) begin
      s3_node_q <= s2_node_q[0];
      s3_pc_q   <= s2_pc_q[0];
      s3_mask_q <= s2_mask_q;
    end
  end else begin : g_last_levels
    always_ff @(posedge clk_i) begin
      s3_node_q <= g_level[LEVELS].out_node[0];
      s3_pc_q   <= g_level[LEVELS].out_pc[0];
      s3_mask_q <= g_level[LEVELS].out_mask;
    end
  end

  assign out_valid_o      = s3_valid_q;
  assign out_warp_o       = s3_warp_q;
  assign out_from_yield_o = s3_from_yield_q;
  assign out_found_o      = s3_node_q;
  assign out_pc_o         = s3_pc_q;
  assign out_mask_o       = s3_mask_q;

endmodule
