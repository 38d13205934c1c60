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
  warp_data_t a_q;
  warp_data_t b_q;
  warp_data_t c_q;
  logic       handshake;

  assign handshake = valid_q && pipe.ready;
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
      head_q <= head_i;
      a_q    <= a_i;
      b_q    <= b_i;
    end
  end

  if (HAS_C) begin : g_c
    always_ff @(posedge clk_i) begin
      if (load_i) c_q <= c_i;
    end
  end else begin : g_no_c
    assign c_q = '0;
  end

  // PIPE PORT
  assign pipe.valid  = valid_q;
  assign pipe.beat   = beat_q;
  assign pipe.warp   = head_q.warp;
  assign pipe.uop    = head_q.uop;
  assign pipe.pc     = head_q.pc;
  assign pipe.mask   = head_q.mask;
  assign pipe.replay = head_q.replay;
  assign pipe.fcsr   = head_q.fcsr;

  always_comb begin
    for (int i = 0; i < HALF_LANES; i++) begin
      pipe.a[i] = beat_q ? a_q[HALF_LANES+i] : a_q[i];
      pipe.b[i] = beat_q ? b_q[HALF_LANES+i] : b_q[i];
      pipe.c[i] = beat_q ? c_q[HALF_LANES+i] : c_q[i];
    end
  end

endmodule
