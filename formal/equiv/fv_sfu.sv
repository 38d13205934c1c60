// Flat-port shell of the SFU for the equivalence proofs.
module fv_sfu
  import sct_cfg_pkg::*;
  import sct_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // PIPE INPUT
    input  logic             pipe_valid_i,
    output logic             pipe_ready_o,
    input  logic             pipe_beat_i,
    input  lwarp_id_t        pipe_warp_i,
    input  uop_t             pipe_uop_i,
    input  word_t            pipe_pc_i,
    input  lane_mask_t       pipe_mask_i,
    input  logic             pipe_replay_i,
    input  logic       [7:0] pipe_fcsr_i,
    input  half_data_t       pipe_a_i,
    input  half_data_t       pipe_b_i,
    input  half_data_t       pipe_c_i,

    // WRITEBACK
    output logic                wb_valid_o,
    input  logic                wb_ready_i,
    output lwarp_id_t           wb_warp_o,
    output reg_t                wb_rd_o,
    output logic                wb_rd_we_o,
    output lane_mask_t          wb_mask_o,
    output logic                wb_whole_o,
    output warp_data_t          wb_data_o,
    output logic                wb_last_o,
    output retire_class_e       wb_rclass_o,
    output logic          [4:0] wb_fflags_o,
    output logic                wb_fcsr_we_o,
    output logic          [7:0] wb_fcsr_o,

    output logic sfu_busy_o
);

  sct_pipe_if pipe ();
  sct_wb_if wb ();
  sct_perf_part_if perf ();
  logic empty_mask;
  lane_mask_t pipe_mask;

  // INPUT CONSTRAINT
  // An instruction never reaches the SFU with an empty lane mask. The equivalence check takes
  // no assumptions, so an empty mask on beat 0 out of reset is replaced by lane 0 alone, which
  // leaves every input that the pipe contract allows and no other.
  assign empty_mask       = rst_ni && pipe_valid_i && !pipe_beat_i && pipe_mask_i == '0;
  assign pipe_mask        = empty_mask ? lane_mask_t'(1) : pipe_mask_i;

  assign pipe.valid       = pipe_valid_i;
  assign pipe.beat        = pipe_beat_i;
  assign pipe.head.warp   = pipe_warp_i;
  assign pipe.head.uop    = pipe_uop_i;
  assign pipe.head.pc     = pipe_pc_i;
  assign pipe.head.mask   = pipe_mask;
  assign pipe.head.replay = pipe_replay_i;
  assign pipe.head.fcsr   = pipe_fcsr_i;
  assign pipe.a           = pipe_a_i;
  assign pipe.b           = pipe_b_i;
  assign pipe.c           = pipe_c_i;
  assign pipe_ready_o     = pipe.ready;

  assign wb.ready         = wb_ready_i;
  assign wb_valid_o       = wb.valid;
  assign wb_warp_o        = wb.warp;
  assign wb_rd_o          = wb.rd;
  assign wb_rd_we_o       = wb.rd_we;
  assign wb_mask_o        = wb.mask;
  assign wb_whole_o       = wb.whole;
  assign wb_data_o        = wb.data;
  assign wb_last_o        = wb.last;
  assign wb_rclass_o      = wb.rclass;
  assign wb_fflags_o      = wb.fflags;
  assign wb_fcsr_we_o     = wb.fcsr_we;
  assign wb_fcsr_o        = wb.fcsr;
  assign sfu_busy_o       = perf.sfu_busy;

  sct_sfu u_sfu (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .pipe  (pipe),
      .wb    (wb),
      .perf  (perf)
  );

endmodule
