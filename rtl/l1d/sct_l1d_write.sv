// Write tracker and write channels of the L1D: one burst per store line, answered in order.
module sct_l1d_write
  import sct_cfg_pkg::*;
  import sct_pkg::*;
  import sct_mem_pkg::*;
#(
    parameter int unsigned ENTRIES = 48,
    parameter int unsigned WBUF_BEATS = 16
) (
    input logic clk_i,
    input logic rst_ni,

    // ALLOCATION
    input  logic                        alloc_i,
    input  line_addr_t                  alloc_line_i,
    input  logic       [ LINE_BITS-1:0] alloc_wdata_i,
    input  logic       [LINE_BYTES-1:0] alloc_wstrb_i,
    input  warp_id_t                    alloc_warp_i,
    input  lane_mask_t                  alloc_lanes_i,
    input  logic                        alloc_last_i,
    input  gen_t                        alloc_gen_i,
    input  word_t                       alloc_pc_i,
    output logic [    $clog2(ENTRIES):0] free_o,         // free tracker entries
    output logic                        wbuf_room_o,    // room for the burst of alloc_wstrb_i

    // LINE LOOKUP
    input  line_addr_t       lookup_line_i,
    output logic             lookup_hit_o,   // a write to the line is not yet acknowledged
    output logic       [7:0] alloc_count_o,  // bursts allocated, wrapping
    output logic       [7:0] done_count_o,   // bursts acknowledged, wrapping

    // COMPLETION
    output logic       st_valid_o,
    input  logic       st_ready_i,
    output warp_id_t   st_warp_o,
    output lane_mask_t st_lanes_o,
    output logic       st_err_o,
    output logic       st_last_o,
    output gen_t       st_gen_o,
    output word_t      st_pc_o,
    output logic       freed_o,

    // AXI
    input logic active_i,
    sct_axi_if.master axi
);

  localparam int unsigned IDX_W = $clog2(ENTRIES);
  localparam int unsigned CNT_W = IDX_W + 1;
  localparam int unsigned WB_W = $clog2(WBUF_BEATS);
  localparam int unsigned BEAT_IDX_W = $clog2(BEATS);

  typedef logic [IDX_W-1:0] idx_t;
  typedef logic [WB_W-1:0] wb_idx_t;

  function automatic idx_t next_idx(input idx_t idx);
    return (idx == idx_t'(ENTRIES - 1)) ? '0 : idx + idx_t'(1);
  endfunction

  // TRACKER ENTRIES
  logic       [   ENTRIES-1:0] valid_q;
  logic       [   ENTRIES-1:0] acked_q;
  logic       [   ENTRIES-1:0] err_q;
  line_addr_t                  line_q                                                  [   ENTRIES];
  logic       [BEAT_IDX_W-1:0] first_q                                                 [   ENTRIES];
  logic       [BEAT_IDX_W-1:0] len_q                                                   [   ENTRIES];
  warp_id_t                    warp_q                                                  [   ENTRIES];
  lane_mask_t                  lanes_q                                                 [   ENTRIES];
  logic       [   ENTRIES-1:0] last_q;
  gen_t                        gen_q                                                   [   ENTRIES];
  word_t                       pc_q                                                    [   ENTRIES];

  idx_t                        tail_q;
  idx_t                        aw_ptr_q;
  idx_t                        b_ptr_q;
  idx_t                        head_q;
  logic       [       IDX_W:0] count_q;
  logic       [       IDX_W:0] aw_pending_q;
  logic       [           7:0] alloc_count_q;
  logic       [           7:0] done_count_q;

  // WRITE DATA BUFFER
  logic       [AXI_DATA_W-1:0] wb_data_q                                               [WBUF_BEATS];
  logic       [AXI_STRB_W-1:0] wb_strb_q                                               [WBUF_BEATS];
  logic       [WBUF_BEATS-1:0] wb_last_q;
  wb_idx_t                     wb_tail_q;
  wb_idx_t                     wb_head_q;
  logic       [        WB_W:0] wb_count_q;
  logic       [           7:0] aw_sent_q;  // bursts whose AW is sent, wrapping
  logic       [           7:0] w_done_q;  // bursts whose last W beat is sent, wrapping

  // BURST SHAPE
  logic       [     BEATS-1:0] beat_used;
  logic       [BEAT_IDX_W-1:0] burst_first;
  logic       [BEAT_IDX_W-1:0] burst_lastb;
  logic       [BEAT_IDX_W-1:0] burst_len;

  always_comb begin
    for (int b = 0; b < BEATS; b++) beat_used[b] = |alloc_wstrb_i[b*BEAT_BYTES+:BEAT_BYTES];
    burst_first = '0;
    burst_lastb = '0;
    for (int b = BEATS - 1; b >= 0; b--) begin
      if (beat_used[b]) burst_first = BEAT_IDX_W'(b);
    end
    for (int b = 0; b < BEATS; b++) begin
      if (beat_used[b]) burst_lastb = BEAT_IDX_W'(b);
    end
    burst_len = burst_lastb - burst_first;
  end

  assign free_o = (IDX_W + 1)'(ENTRIES) - count_q;
  assign wbuf_room_o = ({1'b0, wb_count_q} + (WB_W + 2)'(burst_len) + (WB_W + 2)'(1)) <=
      (WB_W + 2)'(WBUF_BEATS);

  // LINE LOOKUP
  always_comb begin
    lookup_hit_o = 1'b0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (valid_q[e] && !acked_q[e] && (line_q[e] == lookup_line_i)) lookup_hit_o = 1'b1;
    end
  end

  assign alloc_count_o = alloc_count_q;
  assign done_count_o  = done_count_q;

  // HANDSHAKES
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic st_fire;

  assign axi.aw_valid = active_i && (aw_pending_q != '0);
  assign axi.aw_id = AXI_ID_WRITE;
  // Pointers wrap at ENTRIES, which is not a power of two, so each read by pointer is guarded in
  // place to keep an index past the tables out of them.
  assign axi.aw_addr = (CNT_W'(aw_ptr_q) < CNT_W'(ENTRIES)) ?
      {line_q[aw_ptr_q], first_q[aw_ptr_q], 5'b0} : '0;
  assign axi.aw_len = (CNT_W'(aw_ptr_q) < CNT_W'(ENTRIES)) ? 8'(len_q[aw_ptr_q]) : '0;
  assign axi.aw_size = AXI_SIZE_32B;
  assign axi.aw_burst = AXI_BURST_INCR;
  assign aw_fire = axi.aw_valid && axi.aw_ready;

  // A burst's data waits for its address, so every slave sees AW first.
  assign axi.w_valid = active_i && (wb_count_q != '0) && (aw_sent_q != w_done_q);
  assign axi.w_data = wb_data_q[wb_head_q];
  assign axi.w_strb = wb_strb_q[wb_head_q];
  assign axi.w_last = wb_last_q[wb_head_q];
  assign w_fire = axi.w_valid && axi.w_ready;

  assign axi.b_ready = active_i;
  assign b_fire = axi.b_valid && axi.b_ready;

  assign st_valid_o = (CNT_W'(head_q) < CNT_W'(ENTRIES)) ?
      (valid_q[head_q] && acked_q[head_q]) : 1'b0;
  assign st_warp_o = (CNT_W'(head_q) < CNT_W'(ENTRIES)) ? warp_q[head_q] : '0;
  assign st_lanes_o = (CNT_W'(head_q) < CNT_W'(ENTRIES)) ? lanes_q[head_q] : '0;
  assign st_err_o = (CNT_W'(head_q) < CNT_W'(ENTRIES)) && err_q[head_q];
  assign st_last_o = (CNT_W'(head_q) < CNT_W'(ENTRIES)) && last_q[head_q];
  assign st_gen_o = (CNT_W'(head_q) < CNT_W'(ENTRIES)) ? gen_q[head_q] : '0;
  assign st_pc_o = (CNT_W'(head_q) < CNT_W'(ENTRIES)) ? pc_q[head_q] : '0;
  assign st_fire = st_valid_o && st_ready_i;
  assign freed_o = st_fire;

  // TRACKER STATE
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_q       <= '0;
      acked_q       <= '0;
      tail_q        <= '0;
      aw_ptr_q      <= '0;
      b_ptr_q       <= '0;
      head_q        <= '0;
      count_q       <= '0;
      aw_pending_q  <= '0;
      alloc_count_q <= '0;
      done_count_q  <= '0;
    end else begin
      if (alloc_i) begin
        valid_q[tail_q] <= 1'b1;
        acked_q[tail_q] <= 1'b0;
        tail_q          <= next_idx(tail_q);
        alloc_count_q   <= alloc_count_q + 8'd1;
      end
      if (aw_fire) aw_ptr_q <= next_idx(aw_ptr_q);
      if (b_fire) begin
        acked_q[b_ptr_q] <= 1'b1;
        b_ptr_q          <= next_idx(b_ptr_q);
        done_count_q     <= done_count_q + 8'd1;
      end
      if (st_fire) begin
        valid_q[head_q] <= 1'b0;
        head_q          <= next_idx(head_q);
      end
      count_q <= count_q + (IDX_W + 1)'(alloc_i) - (IDX_W + 1)'(st_fire);
      aw_pending_q <= aw_pending_q + (IDX_W + 1)'(alloc_i) - (IDX_W + 1)'(aw_fire);
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      line_q[tail_q]  <= alloc_line_i;
      first_q[tail_q] <= burst_first;
      len_q[tail_q]   <= burst_len;
      warp_q[tail_q]  <= alloc_warp_i;
      lanes_q[tail_q] <= alloc_lanes_i;
      last_q[tail_q]  <= alloc_last_i;
      gen_q[tail_q]   <= alloc_gen_i;
      pc_q[tail_q]    <= alloc_pc_i;
    end
    if (b_fire) err_q[b_ptr_q] <= axi.b_resp[1];
  end

  // WRITE DATA BUFFER STATE
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wb_tail_q  <= '0;
      wb_head_q  <= '0;
      wb_count_q <= '0;
      aw_sent_q  <= '0;
      w_done_q   <= '0;
    end else begin
      if (alloc_i) wb_tail_q <= wb_tail_q + WB_W'(burst_len) + WB_W'(1);
      if (w_fire) wb_head_q <= wb_head_q + WB_W'(1);
      wb_count_q <= wb_count_q + (alloc_i ? ((WB_W + 1)'(burst_len) + (WB_W + 1)'(1)) : '0) -
          (WB_W + 1)'(w_fire);
      if (aw_fire) aw_sent_q <= aw_sent_q + 8'd1;
      if (w_fire && axi.w_last) w_done_q <= w_done_q + 8'd1;
    end
  end

  logic [ LINE_BITS-1:0] burst_data;
  logic [LINE_BYTES-1:0] burst_strb;

  assign burst_data = alloc_wdata_i >> (int'(burst_first) * AXI_DATA_W);
  assign burst_strb = alloc_wstrb_i >> (int'(burst_first) * BEAT_BYTES);

  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      for (int k = 0; k < BEATS; k++) begin
        if (BEAT_IDX_W'(k) <= burst_len) begin
          wb_data_q[wb_tail_q+WB_W'(k)] <= burst_data[k*AXI_DATA_W+:AXI_DATA_W];
          wb_strb_q[wb_tail_q+WB_W'(k)] <= burst_strb[k*BEAT_BYTES+:BEAT_BYTES];
          wb_last_q[wb_tail_q+WB_W'(k)] <= (BEAT_IDX_W'(k) == burst_len);
        end
      end
    end
  end

endmodule
