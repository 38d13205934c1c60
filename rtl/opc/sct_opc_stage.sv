// Staging register of one pipe, sent to the pipe as two beats of 16 lanes.
module sct_opc_stage
  import sct_cfg_pkg::*;
  import sct_pkg::*;
  import sct_opc_pkg::*;
#(
    parameter bit HAS_C = 1'b1  // only the FMA pipe reads rs3
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic       load_i,
    input  opc_head_t  head_i,
    input  warp_data_t a_i,
    input  warp_data_t b_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Pipes without rs3 drop it here
    input  warp_data_t c_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic       free_o,  // a load is taken this cycle

    sct_pipe_if.opc pipe
);

  logic       valid_q;
  logic       beat_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // The sequence number is read by the LSU only
  opc_head_t  head_q;
  /* verilator lint_on UNUSEDSIGNAL */
  fma_route_t route_q;
  half_data_t a_now_q;  // lanes of the beat on offer
  half_data_t b_now_q;
  half_data_t c_now_q;
  half_data_t a_next_q;  // lanes 16..31 until beat 0 leaves
  half_data_t b_next_q;
  logic       handshake;
  logic       shift;

  assign handshake = valid_q && pipe.ready;
  assign shift     = handshake && !beat_q;
  assign free_o    = !valid_q || (beat_q && handshake);

  // BEAT SEQUENCE
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      beat_q  <= 1'b0;
    end else if (load_i) begin
      valid_q <= 1'b1;
      beat_q  <= 1'b0;
    end else if (handshake) begin
      if (beat_q) valid_q <= 1'b0;
      beat_q <= !beat_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      head_q  <= head_i;
      route_q <= fma_route_of(head_i.instr.uop.func);
    end
  end

  // OPERANDS
  // The upper lanes move down when beat 0 is taken, so the port needs no select on beat_q,
  // whose load would otherwise sit on every operand bit in front of the FMA multiplier.
  always_ff @(posedge clk_i) begin
    if (load_i) begin
      a_now_q  <= a_i[HALF_LANES-1:0];
      b_now_q  <= b_i[HALF_LANES-1:0];
      a_next_q <= a_i[WARP_SIZE-1:HALF_LANES];
      b_next_q <= b_i[WARP_SIZE-1:HALF_LANES];
    end else if (shift) begin
      a_now_q <= a_next_q;
      b_now_q <= b_next_q;
    end
  end

  if (HAS_C) begin : g_c
    half_data_t c_next_q;

    always_ff @(posedge clk_i) begin
      if (load_i) begin
        c_now_q  <= c_i[HALF_LANES-1:0];
        c_next_q <= c_i[WARP_SIZE-1:HALF_LANES];
      end else if (shift) begin
        c_now_q <= c_next_q;
      end
    end
  end else begin : g_no_c
    assign c_now_q = '0;
  end

  // PIPE PORT
  assign pipe.valid = valid_q;
  assign pipe.beat  = beat_q;
  assign pipe.head  = head_q.instr;
  assign pipe.route = route_q;
  assign pipe.a     = a_now_q;
  assign pipe.b     = b_now_q;
  assign pipe.c     = c_now_q;

endmodule
