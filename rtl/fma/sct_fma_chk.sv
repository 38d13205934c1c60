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
    input fma_route_t       pipe_route,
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

  // Class of an FP16 or BF16 element
  function automatic fp_class_t half_class(input logic [15:0] x, input logic bf16);
    fp_class_t c;
    logic [7:0] exp_field;
    logic [9:0] frac;
    logic exp_ones;
    exp_field = bf16 ? x[14:7] : {3'b000, x[14:10]};
    frac = bf16 ? {x[6:0], 3'b000} : x[9:0];
    exp_ones = bf16 ? (&x[14:7]) : (&x[14:10]);
    c.zero = (exp_field == '0) && (frac == '0);
    c.subnormal = (exp_field == '0) && (frac != '0);
    c.normal = (exp_field != '0) && !exp_ones;
    c.infinity = exp_ones && (frac == '0);
    c.snan = exp_ones && (frac != '0) && !frac[9];
    c.qnan = exp_ones && frac[9];
    return c;
  endfunction

  // HANDSHAKES
  logic        open;
  int unsigned in_flight;

  sct_pipe_chk #(
      .PIPE_W($bits(
          {pipe_warp, pipe_uop, pipe_mask, pipe_fcsr, pipe_route, pipe_a, pipe_b, pipe_c}
      )),
      .WB_W($bits({wb_warp, wb_rd, wb_mask, wb_data, wb_fflags})),
      .MAX_IN_FLIGHT(MAX_IN_FLIGHT)
  ) u_pipe_chk (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .pipe_valid (pipe_valid),
      .pipe_ready (pipe_ready),
      .pipe_beat  (pipe_beat),
      .pipe_fields({pipe_warp, pipe_uop, pipe_mask, pipe_fcsr, pipe_route, pipe_a, pipe_b, pipe_c}),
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

  // OPERAND ROUTING
  logic       fused;
  fma_route_t route_expected;

  assign fused = func inside {[FMA_FMADD : FMA_FNMADD]};
  assign route_expected = '{
          mul_a: arith,
          mul_b: muls,
          mul_one: adds,
          add_a: !arith,
          add_b: adds,
          add_c: fused
      };

  a_route :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pipe_valid |-> pipe_route == route_expected)
  else $error("operand routing %06b does not match function %0d", pipe_route, pipe_uop.func);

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


  // PACKED INPUT CLASSES
  // Element e of a lane is bits 16e+15:16e, in the format of imm[0].
  pk_func_e                  pk_func;
  logic                      pk_op;
  logic                      pk_bf16;
  logic      [          1:0] pk_fire;  // by format, FP16 first
  logic                      pk_rounds;
  logic                      pk_arith;
  logic                      pk_fused;
  logic                      pk_adds;
  logic      [HALF_LANES-1:0] pk_sub_in;
  logic      [HALF_LANES-1:0] pk_qnan_in;
  logic      [HALF_LANES-1:0] pk_snan_in;
  logic      [HALF_LANES-1:0] pk_zero_times_inf;
  logic      [HALF_LANES-1:0] pk_zero_times_inf_qnan;
  logic      [HALF_LANES-1:0] pk_inf_cancel;
  logic      [HALF_LANES-1:0] pk_narrow_snan;
  logic      [HALF_LANES-1:0] pk_widen_snan;
  logic      [HALF_LANES-1:0] pk_minmax_nans;
  logic      [HALF_LANES-1:0] pk_qnan_only;  // a quiet NaN and no signaling one

  assign pk_func = pk_func_e'(pipe_uop.func);
  assign pk_op = pipe_uop.func[5];
  assign pk_bf16 = pipe_uop.imm[PK_IMM_BF16];
  assign pk_fire = {fire && pk_op && pk_bf16, fire && pk_op && !pk_bf16};
  assign pk_arith = pk_func inside {[PK_FMADD : PK_FMUL]};
  assign pk_fused = pk_func inside {[PK_FMADD : PK_FNMADD]};
  assign pk_adds = pk_func inside {PK_FADD, PK_FSUB};
  assign pk_rounds = pk_arith || (pk_func == PK_FCVT_PS);

  for (genvar l = 0; l < HALF_LANES; l++) begin : g_packed_class
    fp_class_t a[2];
    fp_class_t b[2];
    fp_class_t c[2];
    fp_class_t wide[2];
    logic [1:0] sub_in;
    logic [1:0] qnan_in;
    logic [1:0] snan_in;
    logic [1:0] zero_times_inf;
    logic [1:0] zero_times_inf_qnan;
    logic [1:0] inf_cancel;
    logic [1:0] minmax_nans;
    logic [1:0] qnan_only;

    assign wide[0] = classify(pipe_a[l]);
    assign wide[1] = classify(pipe_b[l]);

    for (genvar e = 0; e < 2; e++) begin : g_element
      logic b_sign;
      logic prod_sign;
      logic add_sign;

      assign a[e] = half_class(pipe_a[l][16*e+:16], pk_bf16);
      assign b[e] = half_class(pipe_b[l][16*e+:16], pk_bf16);
      assign c[e] = half_class(pipe_c[l][16*e+:16], pk_bf16);
      assign b_sign = pipe_b[l][16*e+15] ^ (pk_func == PK_FSUB);
      assign prod_sign = pipe_a[l][16*e+15] ^ pipe_b[l][16*e+15] ^
          (pk_func inside {PK_FNMSUB, PK_FNMADD});
      assign add_sign = pipe_c[l][16*e+15] ^ (pk_func inside {PK_FMSUB, PK_FNMADD});

      assign sub_in[e] = pk_arith && (a[e].subnormal || b[e].subnormal || (pk_fused && c[e].subnormal));
      assign qnan_in[e] = pk_arith && (a[e].qnan || b[e].qnan || (pk_fused && c[e].qnan));
      assign snan_in[e] = pk_arith && (a[e].snan || b[e].snan || (pk_fused && c[e].snan));
      assign zero_times_inf[e] = (pk_fused || pk_func == PK_FMUL) &&
          ((a[e].zero && b[e].infinity) || (a[e].infinity && b[e].zero));
      assign zero_times_inf_qnan[e] = pk_fused && zero_times_inf[e] && c[e].qnan;
      assign inf_cancel[e] = (pk_adds && a[e].infinity && b[e].infinity &&
          (pipe_a[l][16*e+15] != b_sign)) || (pk_fused && (a[e].infinity || b[e].infinity) &&
          !a[e].snan && !a[e].qnan && !b[e].snan && !b[e].qnan && c[e].infinity &&
          (prod_sign != add_sign));
      assign minmax_nans[e] = pk_func inside {PK_FMIN, PK_FMAX} &&
          (a[e].snan || a[e].qnan) && (b[e].snan || b[e].qnan);
      assign qnan_only[e] = (a[e].qnan || b[e].qnan) && !a[e].snan && !b[e].snan;
    end

    assign pk_sub_in[l] = |sub_in;
    assign pk_qnan_in[l] = |qnan_in;
    assign pk_snan_in[l] = |snan_in;
    assign pk_zero_times_inf[l] = |zero_times_inf;
    assign pk_zero_times_inf_qnan[l] = |zero_times_inf_qnan;
    assign pk_inf_cancel[l] = |inf_cancel;
    assign pk_narrow_snan[l] = (pk_func == PK_FCVT_PS) && (wide[0].snan || wide[1].snan);
    assign pk_widen_snan[l] = (pk_func == PK_FCVT_SP) && a[pipe_uop.imm[PK_IMM_ELEMENT]].snan;
    assign pk_minmax_nans[l] = |minmax_nans;
    assign pk_qnan_only[l] = |qnan_only;
  end

  // PACKED RESULT CLASSES
  logic       [$bits(pk_func_e):0] pk_wb_bits;
  pk_func_e                        pk_wb_func;
  logic       [             1:0] pk_wb;  // packed writeback taken, by format
  logic                          pk_wb_arith;
  lane_mask_t                    pk_sub_out;
  lane_mask_t                    pk_zero_out;
  /* verilator lint_off UNUSEDSIGNAL */
  // The binary32 classes of packed results mean nothing.
  lane_mask_t                    pk_word_sub;
  lane_mask_t                    pk_word_zero;
  /* verilator lint_on UNUSEDSIGNAL */

  sct_fp_result_chk #(
      .FUNC_W    ($bits(pk_func_e) + 1),
      .FUNC_SLOTS(FUNC_SLOTS)
  ) u_packed_result_chk (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (fire && pipe_beat),
      .func_i     ({pk_bf16, pk_func}),
      .pop_i      (wb_valid && wb_ready),
      .wb_mask    (wb_mask),
      .wb_data    (wb_data),
      .wb_func_o  (pk_wb_bits),
      .subnormal_o(pk_word_sub),
      .zero_o     (pk_word_zero)
  );

  assign pk_wb_func = pk_func_e'(pk_wb_bits[$bits(pk_func_e)-1:0]);
  assign pk_wb = {2{wb_valid && wb_ready && pk_wb_bits[5]}} &
      {pk_wb_bits[$bits(pk_func_e)], !pk_wb_bits[$bits(pk_func_e)]};
  assign pk_wb_arith = pk_wb_func inside {[PK_FMADD : PK_FMUL], PK_FCVT_PS};

  for (genvar l = 0; l < WARP_SIZE; l++) begin : g_packed_out
    fp_class_t element[2];

    assign element[0] = half_class(wb_data[l][15:0], pk_wb_bits[$bits(pk_func_e)]);
    assign element[1] = half_class(wb_data[l][31:16], pk_wb_bits[$bits(pk_func_e)]);
    assign pk_sub_out[l] = wb_mask[l] && (element[0].subnormal || element[1].subnormal);
    assign pk_zero_out[l] = wb_mask[l] && (element[0].zero || element[1].zero);
  end

  // PACKED COVER POINTS
  c_fmadd_h2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pk_fire[0] && pk_func == PK_FMADD);

  c_fmsub_h2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pk_fire[0] && pk_func == PK_FMSUB);

  c_fnmsub_h2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pk_fire[0] && pk_func == PK_FNMSUB);

  c_fnmadd_h2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pk_fire[0] && pk_func == PK_FNMADD);

  c_fadd_h2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pk_fire[0] && pk_func == PK_FADD);

  c_fsub_h2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pk_fire[0] && pk_func == PK_FSUB);

  c_fmul_h2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pk_fire[0] && pk_func == PK_FMUL);

  c_fsgnj_h2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pk_fire[0] && pk_func == PK_FSGNJ);

  c_fsgnjn_h2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pk_fire[0] && pk_func == PK_FSGNJN);

  c_fsgnjx_h2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pk_fire[0] && pk_func == PK_FSGNJX);

  c_fmin_h2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pk_fire[0] && pk_func == PK_FMIN);

  c_fmax_h2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pk_fire[0] && pk_func == PK_FMAX);

  c_fcvt_ps_h2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pk_fire[0] && pk_func == PK_FCVT_PS);

  c_fcvt_sp_h2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pk_fire[0] && pk_func == PK_FCVT_SP);

  c_feq_h2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pk_fire[0] && pk_func == PK_FEQ);

  c_flt_h2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pk_fire[0] && pk_func == PK_FLT);

  c_fle_h2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pk_fire[0] && pk_func == PK_FLE);

  c_fmadd_bf2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pk_fire[1] && pk_func == PK_FMADD);

  c_fmsub_bf2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pk_fire[1] && pk_func == PK_FMSUB);

  c_fnmsub_bf2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pk_fire[1] && pk_func == PK_FNMSUB);

  c_fnmadd_bf2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pk_fire[1] && pk_func == PK_FNMADD);

  c_fadd_bf2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pk_fire[1] && pk_func == PK_FADD);

  c_fsub_bf2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pk_fire[1] && pk_func == PK_FSUB);

  c_fmul_bf2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pk_fire[1] && pk_func == PK_FMUL);

  c_fsgnj_bf2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pk_fire[1] && pk_func == PK_FSGNJ);

  c_fsgnjn_bf2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pk_fire[1] && pk_func == PK_FSGNJN);

  c_fsgnjx_bf2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pk_fire[1] && pk_func == PK_FSGNJX);

  c_fmin_bf2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pk_fire[1] && pk_func == PK_FMIN);

  c_fmax_bf2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pk_fire[1] && pk_func == PK_FMAX);

  c_fcvt_ps_bf2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pk_fire[1] && pk_func == PK_FCVT_PS);

  c_fcvt_sp_bf2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pk_fire[1] && pk_func == PK_FCVT_SP);

  c_feq_bf2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pk_fire[1] && pk_func == PK_FEQ);

  c_flt_bf2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pk_fire[1] && pk_func == PK_FLT);

  c_fle_bf2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pk_fire[1] && pk_func == PK_FLE);

  c_h2_rm_rne :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pk_fire[0] && pk_rounds && rm == RM_RNE);

  c_h2_rm_rtz :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pk_fire[0] && pk_rounds && rm == RM_RTZ);

  c_h2_rm_rdn :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pk_fire[0] && pk_rounds && rm == RM_RDN);

  c_h2_rm_rup :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pk_fire[0] && pk_rounds && rm == RM_RUP);

  c_h2_rm_rmm :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pk_fire[0] && pk_rounds && rm == RM_RMM);

  c_h2_rm_dynamic :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pk_fire[0] && pk_rounds && pipe_uop.rm == RM_DYN);

  c_h2_subnormal_in :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pk_fire[0] && |(active & pk_sub_in));

  c_h2_quiet_nan_in :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pk_fire[0] && |(active & pk_qnan_in));

  c_h2_signaling_nan_in :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pk_fire[0] && |(active & pk_snan_in));

  c_h2_zero_times_infinity :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pk_fire[0] && |(active & pk_zero_times_inf));

  c_h2_zero_times_infinity_quiet_nan :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pk_fire[0] && |(active & pk_zero_times_inf_qnan));

  c_h2_infinity_cancel :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pk_fire[0] && |(active & pk_inf_cancel));

  c_h2_narrow_signaling_nan :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pk_fire[0] && |(active & pk_narrow_snan));

  c_h2_widen_signaling_nan :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pk_fire[0] && |(active & pk_widen_snan));

  c_h2_minmax_two_nans :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pk_fire[0] && |(active & pk_minmax_nans));

  c_h2_feq_quiet_nan :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pk_fire[0] && pk_func == PK_FEQ && |(active & pk_qnan_only));

  c_h2_order_quiet_nan :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pk_fire[0] && pk_func inside {PK_FLT, PK_FLE} && |(active & pk_qnan_only));

  c_h2_subnormal_out :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pk_wb[0] && pk_wb_arith && |pk_sub_out);

  c_h2_exact_zero_sum :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pk_wb[0] && pk_wb_func inside {[PK_FMADD : PK_FSUB]} && |pk_zero_out);

  c_h2_flag_overflow :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pk_wb[0] && wb_fflags[FLAG_OF]);

  c_h2_flag_underflow :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pk_wb[0] && wb_fflags[FLAG_UF]);

  c_h2_flag_invalid :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pk_wb[0] && wb_fflags[FLAG_NV]);

  c_h2_flag_inexact :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pk_wb[0] && wb_fflags[FLAG_NX]);

  c_bf2_rm_rne :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pk_fire[1] && pk_rounds && rm == RM_RNE);

  c_bf2_rm_rtz :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pk_fire[1] && pk_rounds && rm == RM_RTZ);

  c_bf2_rm_rdn :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pk_fire[1] && pk_rounds && rm == RM_RDN);

  c_bf2_rm_rup :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pk_fire[1] && pk_rounds && rm == RM_RUP);

  c_bf2_rm_rmm :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pk_fire[1] && pk_rounds && rm == RM_RMM);

  c_bf2_rm_dynamic :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pk_fire[1] && pk_rounds && pipe_uop.rm == RM_DYN);

  c_bf2_subnormal_in :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pk_fire[1] && |(active & pk_sub_in));

  c_bf2_quiet_nan_in :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pk_fire[1] && |(active & pk_qnan_in));

  c_bf2_signaling_nan_in :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pk_fire[1] && |(active & pk_snan_in));

  c_bf2_zero_times_infinity :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pk_fire[1] && |(active & pk_zero_times_inf));

  c_bf2_zero_times_infinity_quiet_nan :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pk_fire[1] && |(active & pk_zero_times_inf_qnan));

  c_bf2_infinity_cancel :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pk_fire[1] && |(active & pk_inf_cancel));

  c_bf2_narrow_signaling_nan :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pk_fire[1] && |(active & pk_narrow_snan));

  c_bf2_widen_signaling_nan :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pk_fire[1] && |(active & pk_widen_snan));

  c_bf2_minmax_two_nans :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pk_fire[1] && |(active & pk_minmax_nans));

  c_bf2_feq_quiet_nan :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pk_fire[1] && pk_func == PK_FEQ && |(active & pk_qnan_only));

  c_bf2_order_quiet_nan :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pk_fire[1] && pk_func inside {PK_FLT, PK_FLE} && |(active & pk_qnan_only));

  c_bf2_subnormal_out :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pk_wb[1] && pk_wb_arith && |pk_sub_out);

  c_bf2_exact_zero_sum :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pk_wb[1] && pk_wb_func inside {[PK_FMADD : PK_FSUB]} && |pk_zero_out);

  c_bf2_flag_overflow :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pk_wb[1] && wb_fflags[FLAG_OF]);

  c_bf2_flag_underflow :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pk_wb[1] && wb_fflags[FLAG_UF]);

  c_bf2_flag_invalid :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pk_wb[1] && wb_fflags[FLAG_NV]);

  c_bf2_flag_inexact :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pk_wb[1] && wb_fflags[FLAG_NX]);

endmodule

bind sct_fma sct_fma_chk u_fma_chk (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .pipe_valid(pipe.valid),
    .pipe_ready(pipe.ready),
    .pipe_beat (pipe.beat),
    .pipe_warp (pipe.head.warp),
    .pipe_uop  (pipe.head.uop),
    .pipe_mask (pipe.head.mask),
    .pipe_fcsr (pipe.head.fcsr),
    .pipe_route(pipe.route),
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
