// Atomic queue of the L1D: requests in order on the atomic port, responses in the same order.
module sct_l1d_atom
  import sct_cfg_pkg::*;
  import sct_pkg::*;
  import sct_mem_pkg::*;
#(
    parameter int unsigned ENTRIES = 16
) (
    input logic clk_i,
    input logic rst_ni,
    input logic active_i,

    // ALLOCATION
    input  logic                           alloc_i,
    input  line_addr_t                     alloc_line_i,
    input  logic       [              4:0] alloc_word_i,
    input  amo_op_e                        alloc_op_i,
    input  word_t                          alloc_data_i,
    input  warp_id_t                       alloc_warp_i,
    input  logic       [              4:0] alloc_lane_i,
    input  dmem_tag_t                      alloc_tag_i,
    output logic       [$clog2(ENTRIES):0] free_o,        // free queue entries

    // LINE LOOKUP
    input  line_addr_t       lookup_line_i,
    output logic             lookup_hit_o,   // an atomic to the line has no response yet
    output logic       [7:0] alloc_count_o,
    output logic       [7:0] done_count_o,

    // COMPLETION
    output logic            at_valid_o,
    output dmem_tag_t       at_tag_o,
    output logic      [4:0] at_lane_o,
    output word_t           at_data_o,
    output logic            at_err_o,
    output logic            freed_o,
    output logic            sent_o,

    sct_atom_if.master atom
);

  localparam int unsigned IDX_W = $clog2(ENTRIES);

  typedef logic [IDX_W-1:0] idx_t;

  logic       [ENTRIES-1:0] valid_q;
  line_addr_t               line_q        [ENTRIES];
  logic       [        4:0] word_q        [ENTRIES];
  amo_op_e                  op_q          [ENTRIES];
  word_t                    data_q        [ENTRIES];
  warp_id_t                 warp_q        [ENTRIES];
  logic       [        4:0] lane_q        [ENTRIES];
  dmem_tag_t                tag_q         [ENTRIES];

  idx_t                     tail_q;
  idx_t                     send_q;
  idx_t                     head_q;
  logic       [    IDX_W:0] count_q;
  logic       [    IDX_W:0] unsent_q;
  logic       [        7:0] alloc_count_q;
  logic       [        7:0] done_count_q;

  logic                     req_fire;
  logic                     rsp_fire;

  assign free_o = (IDX_W + 1)'(ENTRIES) - count_q;

  always_comb begin
    lookup_hit_o = 1'b0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (valid_q[e] && (line_q[e] == lookup_line_i)) lookup_hit_o = 1'b1;
    end
  end

  assign alloc_count_o = alloc_count_q;
  assign done_count_o = done_count_q;

  // ATOMIC PORT
  assign atom.req_valid = active_i && (unsent_q != '0);
  assign atom.req_op = op_q[send_q];
  assign atom.req_addr = {line_q[send_q], word_q[send_q], 2'b00};
  assign atom.req_data = data_q[send_q];
  assign atom.req_id = ATOM_ID_W'({5'(warp_q[send_q]), lane_q[send_q]});
  assign atom.rsp_ready = active_i;
  assign req_fire = atom.req_valid && atom.req_ready;
  assign rsp_fire = atom.rsp_valid && atom.rsp_ready && (count_q != unsent_q);
  assign sent_o = req_fire;
  assign freed_o = rsp_fire;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_q       <= '0;
      tail_q        <= '0;
      send_q        <= '0;
      head_q        <= '0;
      count_q       <= '0;
      unsent_q      <= '0;
      alloc_count_q <= '0;
      done_count_q  <= '0;
    end else begin
      if (alloc_i) begin
        valid_q[tail_q] <= 1'b1;
        tail_q          <= tail_q + idx_t'(1);
        alloc_count_q   <= alloc_count_q + 8'd1;
      end
      if (req_fire) send_q <= send_q + idx_t'(1);
      if (rsp_fire) begin
        valid_q[head_q] <= 1'b0;
        head_q          <= head_q + idx_t'(1);
        done_count_q    <= done_count_q + 8'd1;
      end
      count_q  <= count_q + (IDX_W + 1)'(alloc_i) - (IDX_W + 1)'(rsp_fire);
      unsent_q <= unsent_q + (IDX_W + 1)'(alloc_i) - (IDX_W + 1)'(req_fire);
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      line_q[tail_q] <= alloc_line_i;
      word_q[tail_q] <= alloc_word_i;
      op_q[tail_q]   <= alloc_op_i;
      data_q[tail_q] <= alloc_data_i;
      warp_q[tail_q] <= alloc_warp_i;
      lane_q[tail_q] <= alloc_lane_i;
      tag_q[tail_q]  <= alloc_tag_i;
    end
  end

  // RESPONSE TO THE LSU
  always_ff @(posedge clk_i) begin
    if (!rst_ni) at_valid_o <= 1'b0;
    else at_valid_o <= rsp_fire;
  end

  always_ff @(posedge clk_i) begin
    if (rsp_fire) begin
      at_tag_o  <= tag_q[head_q];
      at_lane_o <= lane_q[head_q];
      at_data_o <= atom.rsp_data;
      at_err_o  <= atom.rsp_err;
    end
  end

endmodule
