// Handshake assertions and cover points of the FMA pipe.
module sct_fma_chk
  import sct_cfg_pkg::*;
  import sct_pkg::*;
  import sct_fp_pkg::*;
#(
    parameter int unsigned MAX_IN_FLIGHT = 3  // five stages hold at most three instructions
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
    input logic       [4:0] wb_fflags
);

  localparam int unsigned FUNC_SLOTS = 4;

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

  // INPUT CLASSES
  fma_func_e                  func;
  logic                       fire;
  logic      [           2:0] rm;
  logic                       rounds;
  logic                       arith;
  logic                       adds;
  logic                       muls;
  logic      [HALF_LANES-1:0] active;
  logic      [HALF_LANES-1:0] sub_in;
  logic      [HALF_LANES-1:0] qnan_in;
  logic      [HALF_LANES-1:0] snan_in;
  logic      [HALF_LANES-1:0] inf_in;
  logic      [HALF_LANES-1:0] zero_times_inf;
  logic      [HALF_LANES-1:0] inf_cancel;
  logic      [HALF_LANES-1:0] cvt_range;

  assign func   = fma_func_e'(pipe_uop.func);
  assign fire   = pipe_valid && pipe_ready;
  assign rm     = (pipe_uop.rm == RM_DYN) ? pipe_fcsr[7:5] : pipe_uop.rm;
  assign arith  = func inside {[FMA_FMADD : FMA_FMUL]};
  assign adds   = func inside {FMA_FADD, FMA_FSUB};
  assign muls   = arith && !adds;
  assign rounds = arith || func inside {[FMA_FCVT_WS : FMA_FCVT_SWU]};
  assign active = pipe_beat ? pipe_mask[WARP_SIZE-1:HALF_LANES] : pipe_mask[HALF_LANES-1:0];

  for (genvar l = 0; l < HALF_LANES; l++) begin : g_class
    fp_class_t a;
    fp_class_t b;
    fp_class_t c;
    logic      c_used;
    logic      b_sign;

    assign a = classify(pipe_a[l]);
    assign b = classify(pipe_b[l]);
    assign c = classify(pipe_c[l]);
    assign c_used = func inside {[FMA_FMADD : FMA_FNMADD]};
    assign b_sign = pipe_b[l][31] ^ (func == FMA_FSUB);

    assign sub_in[l] = arith && (a.subnormal || b.subnormal || (c_used && c.subnormal));
    assign qnan_in[l] = arith && (a.qnan || b.qnan || (c_used && c.qnan));
    assign snan_in[l] = arith && (a.snan || b.snan || (c_used && c.snan));
    assign inf_in[l] = arith && (a.infinity || b.infinity || (c_used && c.infinity));
    assign zero_times_inf[l] = muls && ((a.zero && b.infinity) || (a.infinity && b.zero));
    assign inf_cancel[l] = adds && a.infinity && b.infinity && (pipe_a[l][31] != b_sign);
    assign cvt_range[l] = func inside {FMA_FCVT_WS, FMA_FCVT_WUS} &&
        (a.qnan || a.snan || a.infinity || (exponent(
        pipe_a[l]
    ) >= 8'd158));
  end

  // RESULT CLASSES
  logic       [$bits(fma_func_e)-1:0] wb_func_bits;
  fma_func_e                          wb_func;
  lane_mask_t                         sub_out;
  lane_mask_t                         zero_out;

  sct_fp_result_chk #(
      .FUNC_W    ($bits(fma_func_e)),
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
      .zero_o     (zero_out)
  );

  assign wb_func = fma_func_e'(wb_func_bits);

  // COVER POINTS
  c_rm_rne :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fire && rounds && rm == RM_RNE);

  c_rm_rtz :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fire && rounds && rm == RM_RTZ);

  c_rm_rdn :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fire && rounds && rm == RM_RDN);

  c_rm_rup :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fire && rounds && rm == RM_RUP);

  c_rm_rmm :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fire && rounds && rm == RM_RMM);

  c_rm_dynamic :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fire && rounds && pipe_uop.rm == RM_DYN);

  c_subnormal_in :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fire && |(active & sub_in));

  c_subnormal_out :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      wb_valid && wb_ready && wb_func inside {[FMA_FMADD : FMA_FMUL]} && |sub_out);

  c_quiet_nan_in :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fire && |(active & qnan_in));

  c_signaling_nan_in :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fire && |(active & snan_in));

  c_infinity_in :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fire && |(active & inf_in));

  c_zero_times_infinity :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fire && |(active & zero_times_inf));

  c_infinity_cancel :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fire && |(active & inf_cancel));

  c_convert_out_of_range :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fire && |(active & cvt_range));

  c_exact_zero_sum :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      wb_valid && wb_ready && wb_func inside {FMA_FADD, FMA_FSUB} && |zero_out);

  c_flag_invalid :
  cover property (@(posedge clk_i) disable iff (!rst_ni) wb_valid && wb_ready && wb_fflags[FLAG_NV]);

  c_flag_overflow :
  cover property (@(posedge clk_i) disable iff (!rst_ni) wb_valid && wb_ready && wb_fflags[FLAG_OF]);

  c_flag_underflow :
  cover property (@(posedge clk_i) disable iff (!rst_ni) wb_valid && wb_ready && wb_fflags[FLAG_UF]);

  c_flag_inexact :
  cover property (@(posedge clk_i) disable iff (!rst_ni) wb_valid && wb_ready && wb_fflags[FLAG_NX]);

endmodule

bind sct_fma sct_fma_chk u_fma_chk (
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
    .wb_fflags (wb.fflags)
);
