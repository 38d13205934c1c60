// Function queue and result classes shared by the floating-point pipe checkers.
module sct_fp_result_chk
  import sct_cfg_pkg::*;
  import sct_pkg::*;
  import sct_fp_pkg::*;
#(
    parameter int unsigned FUNC_W = 1,
    parameter int unsigned FUNC_SLOTS = 4  // a power of two above the instructions in flight
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    push_i,       // beat 1 accepted
    input  logic       [FUNC_W-1:0] func_i,
    input  logic                    pop_i,        // writeback taken
    input  lane_mask_t              wb_mask,
    input  warp_data_t              wb_data,
    output logic       [FUNC_W-1:0] wb_func_o,
    output lane_mask_t              subnormal_o,
    output lane_mask_t              zero_o
);

  localparam int unsigned SLOT_W = $clog2(FUNC_SLOTS);

  // FUNCTION QUEUE
  // The pipe keeps order, so the function of each writeback is the oldest one queued here.
  logic [FUNC_SLOTS-1:0][FUNC_W-1:0] func_q;
  logic [    SLOT_W-1:0]             head_q;
  logic [    SLOT_W-1:0]             tail_q;
  logic [      SLOT_W:0]             count_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (push_i) tail_q <= tail_q + 1'b1;
      if (pop_i) head_q <= head_q + 1'b1;
      count_q <= count_q + (SLOT_W + 1)'(push_i) - (SLOT_W + 1)'(pop_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) func_q[tail_q] <= func_i;
  end

  assign wb_func_o = func_q[head_q];

  a_func_queue_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push_i && !pop_i |-> count_q < (SLOT_W + 1)'(FUNC_SLOTS))
  else $error("function queue of the checker overflows");

  // RESULT CLASSES
  for (genvar l = 0; l < WARP_SIZE; l++) begin : g_out
    fp_class_t result;

    assign result = classify(wb_data[l]);
    assign subnormal_o[l] = wb_mask[l] && result.subnormal;
    assign zero_o[l] = wb_mask[l] && result.zero;
  end

endmodule
