// Assertions on the instruction buffers, redirects and refills of sct_fetch.
module sct_fetch_chk
  import sct_cfg_pkg::*;
  import sct_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic  [          1:0] count_q     [NUM_WARPS],
    input logic  [NUM_WARPS-1:0] pop_hit,
    input logic  [NUM_WARPS-1:0] abort,
    input logic  [NUM_WARPS-1:0] running_q,
    input logic  [NUM_WARPS-1:0] redirect_hit,
    input word_t                 redirect_pc [NUM_WARPS],
    input logic                  wr_live,
    input logic  [          1:0] wr_room,
    input logic                  s0_fire,
    input logic  [          1:0] pick_pc_low,
    input logic                  lookup_valid,
    input logic                  req_valid,
    input logic                  req_ready,
    input logic  [          1:0] req_id,
    input word_t                 req_addr,
    input logic                  rsp_valid,
    input logic  [          1:0] rsp_id,
    input logic                  rsp_last,
    input logic                  icache_inval,
    input logic                  icache_busy
);

  localparam int unsigned BEATS = LINE_BYTES / (AXI_DATA_W / 8);

  // BUFFERS
  for (genvar w = 0; w < NUM_WARPS; w++) begin : g_warp
    assert property (@(posedge clk_i) disable iff (!rst_ni) count_q[w] <= 2'(IBUF_DEPTH))
    else $error("fetch: buffer of warp %0d over its depth", w);

    assert property (@(posedge clk_i) disable iff (!rst_ni) pop_hit[w] |-> count_q[w] != '0 && !abort[w])
    else $error("fetch: pop of an empty buffer, warp %0d", w);

    assert property (@(posedge clk_i) disable iff (!rst_ni) redirect_hit[w] |-> !running_q[w])
    else $error("fetch: redirect for warp %0d, which is not halted", w);

    assert property (@(posedge clk_i) disable iff (!rst_ni) redirect_hit[w] |-> redirect_pc[w][1:0] == 2'b00)
    else $error("fetch: misaligned redirect for warp %0d", w);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_live |-> wr_room != '0)
  else $error("fetch: buffer write without room");

  assert property (@(posedge clk_i) disable iff (!rst_ni) s0_fire |-> pick_pc_low == 2'b00)
  else $error("fetch: misaligned fetch PC");

  // REFILL HANDSHAKE
  assert property (@(posedge clk_i) disable iff (!rst_ni) lookup_valid |-> !rsp_valid)
  else $error("fetch: tag lookup while a refill beat writes the data array");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid && !req_ready |=> req_valid && $stable(
      req_id
  ) && $stable(
      req_addr
  ))
  else $error("fetch: refill request changed before it was taken");

  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid |-> req_addr[6:0] == '0)
  else $error("fetch: refill address not line aligned");

  logic [NUM_REFILL-1:0] outstanding_q;
  logic [1:0] beats_q[NUM_REFILL];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      for (int e = 0; e < NUM_REFILL; e++) beats_q[e] <= '0;
    end else begin
      if (req_valid && req_ready) outstanding_q[req_id] <= 1'b1;
      if (rsp_valid) begin
        beats_q[rsp_id] <= beats_q[rsp_id] + 1'b1;
        if (rsp_last) outstanding_q[rsp_id] <= 1'b0;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid |-> !outstanding_q[req_id])
  else $error("fetch: refill id %0d requested twice", req_id);

  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid |-> outstanding_q[rsp_id])
  else $error("fetch: refill beat for id %0d, which has no request", rsp_id);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_valid |-> rsp_last == (beats_q[rsp_id] == 2'(BEATS - 1)))
  else $error("fetch: refill id %0d did not end on its fourth beat", rsp_id);

  // INVALIDATION
  assert property (@(posedge clk_i) disable iff (!rst_ni) icache_inval |=> icache_busy)
  else $error("fetch: invalidation not shown as busy");

  // COVER POINTS
  logic [NUM_WARPS-1:0] buffer_full;

  for (genvar w = 0; w < NUM_WARPS; w++) begin : g_full
    assign buffer_full[w] = (count_q[w] == 2'(IBUF_DEPTH));
  end

  c_four_refills :
  cover property (@(posedge clk_i) disable iff (!rst_ni) outstanding_q == '1);

  // An invalidation that meets a refill in flight marks it stale, so the line is not installed.
  c_inval_during_refill :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      icache_inval && ((outstanding_q != '0) || req_valid));

  c_buffer_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |buffer_full);

endmodule

bind sct_fetch sct_fetch_chk u_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .count_q     (count_q),
    .pop_hit     (pop_hit),
    .abort       (warp_ctl.abort),
    .running_q   (running_q),
    .redirect_hit(redirect_hit),
    .redirect_pc (redirect_pc),
    .wr_live     (wr_live),
    .wr_room     (wr_room),
    .s0_fire     (s0_fire),
    .pick_pc_low (pc_q[pick_warp][1:0]),
    .lookup_valid(lookup_valid),
    .req_valid   (refill.req_valid),
    .req_ready   (refill.req_ready),
    .req_id      (refill.req_id),
    .req_addr    (refill.req_addr),
    .rsp_valid   (refill.rsp_valid),
    .rsp_id      (refill.rsp_id),
    .rsp_last    (refill.rsp_last),
    .icache_inval(ctrl.icache_inval),
    .icache_busy (ctrl.icache_busy)
);
