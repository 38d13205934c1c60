// Assertions on the line holds of stores and atomics refused for order, bound into every sct_l1d.
module sct_l1d_order_chk
  import sct_cfg_pkg::*;
  import sct_pkg::*;
  import sct_mem_pkg::*;
#(
    parameter int unsigned SLOTS = NUM_MSHR + 8,
    parameter int unsigned MQ_ENTRIES = 16
) (
    input logic clk_i,
    input logic rst_ni,

    // LINE REQUESTS
    input logic                       req_valid,
    input logic                       req_ready,
    input logic                       req_refuse,
    input wait_res_e                  req_res,
    input dmem_kind_e                 req_kind,
    input warp_id_t                   req_warp,
    input logic       [   LINE_W-1:0] req_line,
    input logic                       fresh_alloc,  // a load miss takes an MSHR or queue slot
    input logic       [NUM_WARPS-1:0] order_drop,

    // FILL SLOTS AND MISS QUEUE
    input logic [        SLOTS-1:0] slot_busy,
    input logic [       LINE_W-1:0] slot_line     [     SLOTS],
    input logic                     slot_alloc,
    input logic [$clog2(SLOTS)-1:0] slot_alloc_idx,
    input logic                     slot_free,
    input logic [$clog2(SLOTS)-1:0] slot_free_idx,
    input logic                     mq_pop,
    input logic [       LINE_W-1:0] alloc_line,
    input logic [   MQ_ENTRIES-1:0] mq_valid,
    input logic [       LINE_W-1:0] mq_line       [MQ_ENTRIES]
);

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // OWN COPY OF THE HOLDS
  // Each hold keeps the slots and the queued miss that its line had at the first refusal. A
  // queued miss that reaches its MSHR hands its place over to the slot it takes.
  logic [NUM_WARPS-1:0] held_q;
  logic [   LINE_W-1:0] held_line_q   [NUM_WARPS];
  logic [    SLOTS-1:0] held_slots_q  [NUM_WARPS];
  logic [NUM_WARPS-1:0] held_queued_q;

  logic                 write_req;
  logic                 order_refuse;
  logic                 write_take;
  logic [    SLOTS-1:0] line_slots;
  logic                 line_queued;
  logic                 line_held;

  assign write_req = req_valid && ((req_kind == DMEM_STORE) || (req_kind == DMEM_ATOMIC));
  assign order_refuse = write_req && req_ready && req_refuse && (req_res == WAIT_ORDER);
  assign write_take = write_req && req_ready && !req_refuse;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) line_slots[s] = slot_busy[s] && (slot_line[s] == req_line);
    line_queued = 1'b0;
    for (int q = 0; q < MQ_ENTRIES; q++) begin
      if (mq_valid[q] && (mq_line[q] == req_line)) line_queued = 1'b1;
    end
    line_held = 1'b0;
    for (int w = 0; w < NUM_WARPS; w++) begin
      if (held_q[w] && (held_line_q[w] == req_line)) line_held = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      for (int w = 0; w < NUM_WARPS; w++) begin
        logic              first;
        logic [LINE_W-1:0] line;
        logic [ SLOTS-1:0] slots;
        logic              queued;

        first  = order_refuse && (req_warp == warp_id_t'(w)) &&
            !(held_q[w] && (held_line_q[w] == req_line));
        line = first ? req_line : held_line_q[w];
        slots = first ? line_slots : held_slots_q[w];
        queued = first ? line_queued : held_queued_q[w];

        if (slot_free) slots[slot_free_idx] = 1'b0;
        if (mq_pop && slot_alloc && queued && (alloc_line == line)) begin
          slots[slot_alloc_idx] = 1'b1;
          queued = 1'b0;
        end

        if (first) held_q[w] <= 1'b1;
        else if (order_drop[w] || (write_take && (req_warp == warp_id_t'(w)))) held_q[w] <= 1'b0;
        held_line_q[w]   <= line;
        held_slots_q[w]  <= slots;
        held_queued_q[w] <= queued;
      end
    end
  end

  // A miss to a held line never opens a refill, so the held request waits only for the units
  // recorded at its first refusal.
  a_order_hold_no_miss :
  assert property (fresh_alloc |-> !line_held)
  else $error("a load miss took a new MSHR or queue slot for a held line");

  a_order_hold_bound :
  assert property (order_refuse && held_q[req_warp] && (held_line_q[req_warp] == req_line) |->
                   ((held_slots_q[req_warp] & slot_busy) != '0) ||
                   (held_queued_q[req_warp] && line_queued))
  else $error("warp %0d refused for order on a held line after its recorded units freed", req_warp);

  c_order_hold_load_refused :
  cover property (req_valid && (req_kind == DMEM_LOAD) && req_ready && req_refuse &&
                  (req_res == WAIT_ORDER));
  c_order_hold_refused_again :
  cover property (order_refuse && held_q[req_warp] && (held_line_q[req_warp] == req_line));
  c_order_hold_taken :
  cover property (write_take && held_q[req_warp]);

endmodule

bind sct_l1d sct_l1d_order_chk u_order_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .req_valid     (dmem.req_valid),
    .req_ready     (dmem.req_ready),
    .req_refuse    (dmem.req_refuse),
    .req_res       (dmem.req_res),
    .req_kind      (dmem.req_kind),
    .req_warp      (dmem.req_warp),
    .req_line      (dmem.req_line),
    .fresh_alloc   (miss_take && !u_miss.slot_merge),
    .order_drop    (dmem.order_drop),
    .slot_busy     (u_miss.u_fill.slot_busy),
    .slot_line     (u_miss.u_fill.line_q),
    .slot_alloc    (u_miss.u_fill.alloc_i),
    .slot_alloc_idx(u_miss.u_fill.free_idx_o),
    .slot_free     (u_miss.u_fill.freed_o),
    .slot_free_idx (u_miss.u_fill.fe_slot_q),
    .mq_pop        (u_miss.mq_pop),
    .alloc_line    (u_miss.alloc_line),
    .mq_valid      (u_miss.mq_valid_q),
    .mq_line       (u_miss.mq_line_q)
);
