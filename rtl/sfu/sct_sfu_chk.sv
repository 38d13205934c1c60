// Handshake, busy and writeback-count assertions of the SFU.
module sct_sfu_chk
  import sct_cfg_pkg::*;
  import sct_pkg::*;
#(
    parameter int unsigned MAX_IN_FLIGHT = 5  // input buffer and instruction queue
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             pipe_valid,
    input logic             pipe_ready,
    input logic             pipe_beat,
    input lwarp_id_t        pipe_warp,
    input uop_t             pipe_uop,
    input lane_mask_t       pipe_mask,
    input logic       [7:0] pipe_fcsr,
    input half_data_t       pipe_a,
    input half_data_t       pipe_b,
    input half_data_t       pipe_c,
    input logic             wb_valid,
    input logic             wb_ready,
    input lwarp_id_t        wb_warp,
    input reg_t             wb_rd,
    input lane_mask_t       wb_mask,
    input warp_data_t       wb_data,
    input logic             wb_last,
    input logic       [4:0] wb_fflags,
    input logic             sfu_busy
);

  logic pipe_fire;
  logic wb_fire;
  logic expect_beat_q;
  int unsigned in_flight_q;

  assign pipe_fire = pipe_valid && pipe_ready;
  assign wb_fire   = wb_valid && wb_ready;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      expect_beat_q <= 1'b0;
      in_flight_q   <= 0;
    end else begin
      if (pipe_fire) expect_beat_q <= !pipe_beat;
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
      pipe_warp
  ) && $stable(
      pipe_uop
  ) && $stable(
      pipe_mask
  ) && $stable(
      pipe_fcsr
  ) && $stable(
      pipe_a
  ) && $stable(
      pipe_b
  ) && $stable(
      pipe_c
  ))
  else $error("pipe payload changed before ready");

  a_beat_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pipe_fire |-> pipe_beat == expect_beat_q)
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
      wb_warp
  ) && $stable(
      wb_rd
  ) && $stable(
      wb_mask
  ) && $stable(
      wb_data
  ) && $stable(
      wb_fflags
  ))
  else $error("writeback payload changed before ready");

  a_wb_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wb_valid |-> wb_last)
  else $error("writeback without last");

  a_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sfu_busy == (expect_beat_q || in_flight_q != 0))
  else $error("sfu_busy does not match the instructions held");

  // ONE WRITEBACK PER INSTRUCTION
  a_no_extra_wb :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wb_valid |-> in_flight_q != 0)
  else $error("writeback with no instruction in flight");

  a_in_flight_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_flight_q <= MAX_IN_FLIGHT)
  else $error("more instructions in flight than the unit holds");

endmodule

bind sct_sfu sct_sfu_chk u_sfu_chk (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .pipe_valid(pipe.valid),
    .pipe_ready(pipe.ready),
    .pipe_beat (pipe.beat),
    .pipe_warp (pipe.warp),
    .pipe_uop  (pipe.uop),
    .pipe_mask (pipe.mask),
    .pipe_fcsr (pipe.fcsr),
    .pipe_a    (pipe.a),
    .pipe_b    (pipe.b),
    .pipe_c    (pipe.c),
    .wb_valid  (wb.valid),
    .wb_ready  (wb.ready),
    .wb_warp   (wb.warp),
    .wb_rd     (wb.rd),
    .wb_mask   (wb.mask),
    .wb_data   (wb.data),
    .wb_last   (wb.last),
    .wb_fflags (wb.fflags),
    .sfu_busy  (perf.sfu_busy)
);
