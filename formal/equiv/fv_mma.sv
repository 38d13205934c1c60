// Flat-port shell of the matrix pipe for the equivalence proofs.
module fv_mma
  import sct_cfg_pkg::*;
  import sct_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // PIPE INPUT
    input  logic             pipe_valid_i,
    output logic             pipe_ready_o,
    input  lwarp_id_t        pipe_warp_i,
    input  uop_t             pipe_uop_i,
    input  word_t            pipe_pc_i,
    input  lane_mask_t       pipe_mask_i,
    input  logic             pipe_replay_i,
    input  logic       [7:0] pipe_fcsr_i,
    input  warp_data_t       pipe_a_i,
    input  warp_data_t       pipe_b_i,
    input  warp_data_t       pipe_c_i,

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

    // TRAP
    output logic       trap_valid_o,
    output warp_id_t   trap_warp_o,
    output lane_mask_t trap_mask_o,
    output word_t      trap_pc_o,
    output cause_e     trap_cause_o,

    output logic mma_busy_o
);

  sct_mma_if pipe ();
  sct_wb_if wb ();
  sct_trap_if trap ();
  sct_perf_part_if perf ();
  logic held_q;
  logic reset_seen_q = 1'b0;  // initial value on purpose, see RESET
  logic wb_valid;

  // INPUT CONSTRAINT
  // The staging register holds an instruction until the pipe takes it, which is what keeps the
  // two beats together. The check takes no assumptions, so a refused valid is held here
  // instead. The other fields stay free while it is held, which only widens the check.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) held_q <= 1'b0;
    else held_q <= pipe.valid && !pipe.ready;
  end

  assign pipe.valid       = pipe_valid_i || held_q;
  assign pipe.head.warp   = pipe_warp_i;
  assign pipe.head.uop    = pipe_uop_i;
  assign pipe.head.pc     = pipe_pc_i;
  assign pipe.head.mask   = pipe_mask_i;
  assign pipe.head.replay = pipe_replay_i;
  assign pipe.head.fcsr   = pipe_fcsr_i;
  assign pipe.a           = pipe_a_i;
  assign pipe.b           = pipe_b_i;
  assign pipe.c           = pipe_c_i;
  assign pipe_ready_o     = reset_seen_q && pipe.ready;

  // RESET
  // Both copies start from unrelated state, so every output reads as zero until a reset has
  // been applied. This register is the only one with an initial value.
  always_ff @(posedge clk_i) reset_seen_q <= reset_seen_q || !rst_ni;

  // Data and flags are driven while no writeback is offered, so they are compared only
  // under wb.valid.
  assign wb.ready     = wb_ready_i;
  assign wb_valid     = reset_seen_q && wb.valid;
  assign wb_valid_o   = wb_valid;
  assign wb_warp_o    = reset_seen_q ? wb.warp : '0;
  assign wb_rd_o      = reset_seen_q ? wb.rd : '0;
  assign wb_rd_we_o   = reset_seen_q && wb.rd_we;
  assign wb_mask_o    = reset_seen_q ? wb.mask : '0;
  assign wb_whole_o   = wb.whole;
  assign wb_data_o    = wb_valid ? wb.data : '0;
  assign wb_last_o    = wb.last;
  assign wb_rclass_o  = wb.rclass;
  assign wb_fflags_o  = wb_valid ? wb.fflags : '0;
  assign wb_fcsr_we_o = wb.fcsr_we;
  assign wb_fcsr_o    = wb.fcsr;

  assign trap_valid_o = reset_seen_q && trap.valid;
  assign trap_warp_o  = reset_seen_q ? trap.warp : '0;
  assign trap_mask_o  = reset_seen_q ? trap.mask : '0;
  assign trap_pc_o    = reset_seen_q ? trap.pc : '0;
  assign trap_cause_o = trap.cause;
  assign mma_busy_o   = reset_seen_q && perf.mma_busy;

  sct_mma u_mma (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .pipe  (pipe),
      .wb    (wb),
      .trap  (trap),
      .perf  (perf)
  );

endmodule
