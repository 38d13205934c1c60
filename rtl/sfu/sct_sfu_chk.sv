// Handshake and busy assertions and cover points of the SFU.
module sct_sfu_chk
  import sct_cfg_pkg::*;
  import sct_pkg::*;
  import sct_fp_pkg::*;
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

  localparam int unsigned FUNC_SLOTS = 8;

  // HANDSHAKES
  logic        open;
  int unsigned in_flight;

  sct_pipe_chk #(
      .PIPE_W($bits({pipe_warp, pipe_uop, pipe_mask, pipe_fcsr, pipe_a, pipe_b, pipe_c})),
      .WB_W($bits({wb_warp, wb_rd, wb_mask, wb_data, wb_fflags})),
      .MAX_IN_FLIGHT(MAX_IN_FLIGHT)
  ) u_pipe_chk (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .pipe_valid (pipe_valid),
      .pipe_ready (pipe_ready),
      .pipe_beat  (pipe_beat),
      .pipe_fields({pipe_warp, pipe_uop, pipe_mask, pipe_fcsr, pipe_a, pipe_b, pipe_c}),
      .wb_valid   (wb_valid),
      .wb_ready   (wb_ready),
      .wb_last    (wb_last),
      .wb_fields  ({wb_warp, wb_rd, wb_mask, wb_data, wb_fflags}),
      .open_o     (open),
      .in_flight_o(in_flight)
  );

  a_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sfu_busy == (open || in_flight != 0))
  else $error("sfu_busy does not match the instructions held");

  // INPUT CONTRACT
  a_mask_not_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pipe_valid && !pipe_beat |-> pipe_mask != '0)
  else $error("SFU instruction with an empty lane mask");

  // INPUT CLASSES
  sfu_func_e                  func;
  logic                       fire;
  logic      [           2:0] rm;
  logic                       exact;
  logic      [HALF_LANES-1:0] active;
  logic      [HALF_LANES-1:0] sub_in;
  logic      [HALF_LANES-1:0] nan_in;
  logic      [HALF_LANES-1:0] snan_in;
  logic      [HALF_LANES-1:0] inf_in;
  logic      [HALF_LANES-1:0] by_zero;
  logic      [HALF_LANES-1:0] zero_by_zero;
  logic      [HALF_LANES-1:0] inf_by_inf;
  logic      [HALF_LANES-1:0] root_negative;
  logic      [HALF_LANES-1:0] root_minus_zero;
  logic      [HALF_LANES-1:0] approx_zero;
  logic      [HALF_LANES-1:0] approx_negative;
  logic      [HALF_LANES-1:0] approx_inf;

  assign func   = sfu_func_e'(pipe_uop.func);
  assign fire   = pipe_valid && pipe_ready;
  assign rm     = (pipe_uop.rm == RM_DYN) ? pipe_fcsr[7:5] : pipe_uop.rm;
  assign exact  = func inside {SFU_FDIV, SFU_FSQRT};
  assign active = pipe_beat ? pipe_mask[WARP_SIZE-1:HALF_LANES] : pipe_mask[HALF_LANES-1:0];

  for (genvar l = 0; l < HALF_LANES; l++) begin : g_class
    fp_class_t a;
    fp_class_t b;
    logic      b_used;
    logic      a_sign;

    assign a = classify(pipe_a[l]);
    assign b = classify(pipe_b[l]);
    assign b_used = func == SFU_FDIV;
    assign a_sign = pipe_a[l][31];

    assign sub_in[l] = a.subnormal || (b_used && b.subnormal);
    assign nan_in[l] = a.qnan || (b_used && b.qnan);
    assign snan_in[l] = a.snan || (b_used && b.snan);
    assign inf_in[l] = a.infinity || (b_used && b.infinity);
    assign by_zero[l] = b_used && b.zero && (a.normal || a.subnormal);
    assign zero_by_zero[l] = b_used && a.zero && b.zero;
    assign inf_by_inf[l] = b_used && a.infinity && b.infinity;
    assign root_negative[l] = func == SFU_FSQRT && a_sign && !a.zero && !a.qnan && !a.snan;
    assign root_minus_zero[l] = func == SFU_FSQRT && a_sign && a.zero;
    assign approx_zero[l] = !exact && a.zero;
    assign approx_negative[l] = func inside {SFU_RSQ, SFU_LOG2} && a_sign && !a.zero &&
        !a.qnan && !a.snan;
    assign approx_inf[l] = !exact && a.infinity;
  end

  // RESULT CLASSES
  logic       [$bits(sfu_func_e)-1:0] wb_func_bits;
  sfu_func_e                          wb_func;
  lane_mask_t                         sub_out;

  sct_fp_result_chk #(
      .FUNC_W    ($bits(sfu_func_e)),
      .FUNC_SLOTS(FUNC_SLOTS)
  ) u_result_chk (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (fire && pipe_beat),
      .func_i     (func),
      .pop_i      (wb_valid && wb_ready),
      .wb_mask    (wb_mask),
      .wb_data    (wb_data),
      .wb_func_o  (wb_func_bits),
      .subnormal_o(sub_out),
      .zero_o     ()
  );

  assign wb_func = sfu_func_e'(wb_func_bits);

  // COVER POINTS
  c_rm_rne :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fire && exact && rm == RM_RNE);

  c_rm_rtz :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fire && exact && rm == RM_RTZ);

  c_rm_rdn :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fire && exact && rm == RM_RDN);

  c_rm_rup :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fire && exact && rm == RM_RUP);

  c_rm_rmm :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fire && exact && rm == RM_RMM);

  c_rm_dynamic :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fire && exact && pipe_uop.rm == RM_DYN);

  c_subnormal_in_exact :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fire && exact && |(active & sub_in));

  c_subnormal_in_approx :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fire && !exact && |(active & sub_in));

  c_subnormal_out :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      wb_valid && wb_ready && wb_func inside {SFU_FDIV, SFU_FSQRT} && |sub_out);

  c_quiet_nan_in :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fire && |(active & nan_in));

  c_signaling_nan_in :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fire && |(active & snan_in));

  c_infinity_in :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fire && exact && |(active & inf_in));

  c_divide_by_zero :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fire && |(active & by_zero));

  c_zero_by_zero :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fire && |(active & zero_by_zero));

  c_infinity_by_infinity :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fire && |(active & inf_by_inf));

  c_root_of_negative :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fire && |(active & root_negative));

  c_root_of_minus_zero :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fire && |(active & root_minus_zero));

  c_approx_zero_in :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fire && |(active & approx_zero));

  c_approx_negative_in :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fire && |(active & approx_negative));

  c_approx_infinity_in :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fire && |(active & approx_inf));

  c_flag_invalid :
  cover property (@(posedge clk_i) disable iff (!rst_ni) wb_valid && wb_ready && wb_fflags[FLAG_NV]);

  c_flag_divide_by_zero :
  cover property (@(posedge clk_i) disable iff (!rst_ni) wb_valid && wb_ready && wb_fflags[FLAG_DZ]);

  c_flag_overflow :
  cover property (@(posedge clk_i) disable iff (!rst_ni) wb_valid && wb_ready && wb_fflags[FLAG_OF]);

  c_flag_underflow :
  cover property (@(posedge clk_i) disable iff (!rst_ni) wb_valid && wb_ready && wb_fflags[FLAG_UF]);

  c_flag_inexact :
  cover property (@(posedge clk_i) disable iff (!rst_ni) wb_valid && wb_ready && wb_fflags[FLAG_NX]);

endmodule

bind sct_sfu sct_sfu_chk u_sfu_chk (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .pipe_valid(pipe.valid),
    .pipe_ready(pipe.ready),
    .pipe_beat (pipe.beat),
    .pipe_warp (pipe.head.warp),
    .pipe_uop  (pipe.head.uop),
    .pipe_mask (pipe.head.mask),
    .pipe_fcsr (pipe.head.fcsr),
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
