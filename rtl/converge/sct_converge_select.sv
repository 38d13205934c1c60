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
  // Each stage takes its levels as one level of wider groups, so no stage holds two compares in
  // series.
  localparam int unsigned GROUP2 = 1 << (END2 - END1);
  localparam int unsigned GROUP3 = 1 << (LEVELS - END2);

  logic [NODES1-1:0]       level1_node;
  logic [NODES1-1:0][31:0] level1_pc;
  logic [THREADS-1:0]      level1_mask;
  logic [NODES2-1:0]       level2_node;
  logic [NODES2-1:0][31:0] level2_pc;
  logic [THREADS-1:0]      level2_mask;

  sct_converge_level #(
      .THREADS (THREADS),
      .NODES_IN(THREADS),
      .GROUP   (1 << END1)
  ) u_level1 (
      .valid_i(in_cand_i),
      .pc_i   (in_pc_i),
      .mask_i (in_cand_i),
      .valid_o(level1_node),
      .pc_o   (level1_pc),
      .mask_o (level1_mask)
  );

  sct_converge_level #(
      .THREADS (THREADS),
      .NODES_IN(NODES1),
      .GROUP   (GROUP2)
  ) u_level2 (
      .valid_i(s1_node_q),
      .pc_i   (s1_pc_q),
      .mask_i (s1_mask_q),
      .valid_o(level2_node),
      .pc_o   (level2_pc),
      .mask_o (level2_mask)
  );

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
    s1_node_q       <= level1_node;
    s1_pc_q         <= level1_pc;
    s1_mask_q       <= level1_mask;

    s2_warp_q       <= s1_warp_q;
    s2_from_yield_q <= s1_from_yield_q;
    s2_node_q       <= level2_node;
    s2_pc_q         <= level2_pc;
    s2_mask_q       <= level2_mask;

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
    logic        level3_node;
    logic [31:0] level3_pc;
    logic [THREADS-1:0] level3_mask;

    sct_converge_level #(
        .THREADS (THREADS),
        .NODES_IN(NODES2),
        .GROUP   (GROUP3)
    ) u_level3 (
        .valid_i(s2_node_q),
        .pc_i   (s2_pc_q),
        .mask_i (s2_mask_q),
        .valid_o(level3_node),
        .pc_o   (level3_pc),
        .mask_o (level3_mask)
    );

    always_ff @(posedge clk_i) begin
      s3_node_q <= level3_node;
      s3_pc_q   <= level3_pc;
      s3_mask_q <= level3_mask;
    end
  end

  assign out_valid_o      = s3_valid_q;
  assign out_warp_o       = s3_warp_q;
  assign out_from_yield_o = s3_from_yield_q;
  assign out_found_o      = s3_node_q;
  assign out_pc_o         = s3_pc_q;
  assign out_mask_o       = s3_mask_q;

endmodule
