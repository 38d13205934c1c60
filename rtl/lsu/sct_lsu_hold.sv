// Units of one resource held for the woken waiters on it until their replays are decided.
module sct_lsu_hold
  import sct_cfg_pkg::*;
  import sct_pkg::*;
  import sct_mem_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     init_valid_i,
    input warp_id_t                 init_warp_i,
    input logic     [NUM_WARPS-1:0] drop_warp_i,
    input mem_seq_t                 oldest_i    [NUM_WARPS], // oldest unaccepted number per warp

    // WAKE-UP
    input logic     [NUM_WARPS-1:0] wake_i,        // waiters woken for a unit of the resource
    input logic                     arrive_i,      // a refusal woken in its own cycle
    input warp_id_t                 arrive_warp_i,

    // REQUEST THAT CAN TAKE THE HELD UNIT
    input  warp_id_t req_warp_i,
    input  mem_seq_t req_seq_i,
    input  logic     decide_i,    // the request is decided, whatever the outcome
    output logic     held_o,      // the request is the one a unit is held for

    output logic [NUM_WARPS-1:0] hold_o,
    output logic [NUM_WARPS-1:0] set_o,
    output logic [   HELD_W-1:0] count_o
);

  logic     [NUM_WARPS-1:0] hold_q;
  mem_seq_t                 seq_q                        [NUM_WARPS];
  logic     [NUM_WARPS-1:0] wake;
  logic     [NUM_WARPS-1:0] drop;  // dropped or launched
  logic                     arrive;
  logic                     decided;
  logic     [NUM_WARPS-1:0] set;
  logic     [NUM_WARPS-1:0] hold_end;
  logic     [   HELD_W-1:0] count_q;
  logic     [   HELD_W-1:0] count_base;

  always_comb begin
    for (int w = 0; w < NUM_WARPS; w++) begin
      wake[w] = wake_i[w] && !drop_warp_i[w];
      drop[w] = hold_q[w] && drop_warp_i[w];
    end
    if (init_valid_i) begin
      wake[init_warp_i] = 1'b0;
      drop[init_warp_i] = hold_q[init_warp_i];
    end
  end

  assign held_o = hold_q[req_warp_i] && (req_seq_i == seq_q[req_warp_i]);
  assign decided = decide_i && held_o && !drop[req_warp_i];
  assign arrive = arrive_i && !wake[arrive_warp_i] &&
      !(init_valid_i && (init_warp_i == arrive_warp_i));

  always_comb begin
    set      = wake;
    hold_end = drop;
    if (arrive) set[arrive_warp_i] = 1'b1;
    if (decided) hold_end[req_warp_i] = 1'b1;
  end

  // Only the arrival and the decided request move the count by one. The wakes and drops of the
  // other warps are summed apart, off the path of the decision.
  assign count_base = count_q - HELD_W'($countones(drop)) + HELD_W'($countones(wake));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      hold_q  <= '0;
      count_q <= '0;
    end else begin
      hold_q <= (hold_q & ~hold_end) | set;
      if (arrive && !decided) count_q <= count_base + HELD_W'(1);
      else if (decided && !arrive) count_q <= count_base - HELD_W'(1);
      else count_q <= count_base;
    end
  end

  // A waiter is its warp's oldest instruction.
  always_ff @(posedge clk_i) begin
    for (int w = 0; w < NUM_WARPS; w++) begin
      if (set[w]) seq_q[w] <= oldest_i[w];
    end
  end

  assign hold_o  = hold_q;
  assign set_o   = set;
  assign count_o = count_q;

endmodule
