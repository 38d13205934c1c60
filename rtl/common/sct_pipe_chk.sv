// Input and writeback handshake assertions shared by the execution pipes.
module sct_pipe_chk #(
    parameter int unsigned PIPE_W = 1,  // pipe fields that must hold while refused
    parameter int unsigned WB_W = 1,  // writeback fields that must hold while refused
    parameter int unsigned MAX_IN_FLIGHT = 3  // instructions between beat 1 and writeback
) (
    input logic clk_i,
    input logic rst_ni,

    // PIPE INPUT
    input logic              pipe_valid,
    input logic              pipe_ready,
    input logic              pipe_beat,
    input logic [PIPE_W-1:0] pipe_fields,

    // WRITEBACK
    input logic            wb_valid,
    input logic            wb_ready,
    input logic            wb_last,
    input logic [WB_W-1:0] wb_fields,

    // COUNTS FOR THE UNIT CHECKER
    output logic        open_o,      // beat 0 taken, beat 1 not yet
    output int unsigned in_flight_o
);

  logic        pipe_fire;
  logic        wb_fire;
  logic        open_q;
  int unsigned in_flight_q;

  assign pipe_fire   = pipe_valid && pipe_ready;
  assign wb_fire     = wb_valid && wb_ready;
  assign open_o      = open_q;
  assign in_flight_o = in_flight_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      open_q      <= 1'b0;
      in_flight_q <= 0;
    end else begin
      if (pipe_fire) open_q <= !pipe_beat;
      in_flight_q <= in_flight_q + ((pipe_fire && pipe_beat) ? 1 : 0) - (wb_fire ? 1 : 0);
    end
  end

  // INPUT HANDSHAKE
  a_pipe_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pipe_valid && !pipe_ready |=> pipe_valid)
  else $error("pipe valid dropped before ready");

  a_pipe_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pipe_valid && !pipe_ready |=> $stable(
      pipe_beat
  ) && $stable(
      pipe_fields
  ))
  else $error("pipe payload changed before ready");

  a_beat_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pipe_fire |-> pipe_beat == open_q)
  else $error("beats out of order");

  a_no_accept_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !pipe_ready)
  else $error("pipe accepts a beat in reset");

  // WRITEBACK HANDSHAKE
  a_wb_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wb_valid && !wb_ready |=> wb_valid)
  else $error("writeback valid dropped before ready");

  a_wb_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wb_valid && !wb_ready |=> $stable(
      wb_fields
  ))
  else $error("writeback payload changed before ready");

  a_wb_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wb_valid |-> wb_last)
  else $error("writeback without last");

  // ONE WRITEBACK PER INSTRUCTION
  a_no_extra_wb :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wb_valid |-> in_flight_q != 0)
  else $error("writeback with no instruction in flight");

  a_in_flight_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_flight_q <= MAX_IN_FLIGHT)
  else $error("more instructions in flight than the pipe holds");

endmodule
