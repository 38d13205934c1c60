// Warp launches, aborts, context entries and trap reports, sampled on dispatch's interface ports.
module sct_ctx_probe
  import sct_cfg_pkg::*;
  import sct_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       init_valid,
    input warp_id_t                   init_warp,
    input word_t                      init_pc,
    input lane_mask_t                 init_mask,
    input logic       [          6:0] init_regs,
    input logic       [NUM_WARPS-1:0] warp_abort,
    input warp_ctx_t                  ctx_table [NUM_WARPS],

    // TRAP REPORTS
    sct_trap_if.dispatch trap_sched[NUM_PARTITIONS],
    sct_trap_if.dispatch trap_alu  [NUM_PARTITIONS],
    sct_trap_if.dispatch trap_mma  [NUM_PARTITIONS],
    sct_trap_if.dispatch trap_lsu
);

  import "DPI-C" function void sct_dpi_init(
    input int slot,
    input int pc,
    input int mask,
    input int regs
  );

  import "DPI-C" function void sct_dpi_abort(
    input int slot,
    input int value
  );

  import "DPI-C" function void sct_dpi_ctx(
    input int slot,
    input int cta,
    input int warp_in_cta,
    input int launch_mask,
    input int regs,
    input int threads,
    input int smem_bytes
  );

  import "DPI-C" function void sct_dpi_trap(
    input int unit,
    input int part,
    input int slot,
    input int mask,
    input int pc,
    input int cause
  );

  // UNIT CODES
  localparam int UnitSched = 0;
  localparam int UnitAlu = 1;
  localparam int UnitLsu = 2;
  localparam int UnitMma = 3;

  logic      [NUM_WARPS-1:0] abort_q;
  warp_ctx_t                 ctx_q   [NUM_WARPS];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      abort_q <= '0;
      for (int slot = 0; slot < NUM_WARPS; slot++) ctx_q[slot] <= '0;
    end else begin
      if (init_valid) begin
        sct_dpi_init(int'(init_warp), int'(init_pc), int'(init_mask), int'(init_regs));
      end
      for (int slot = 0; slot < NUM_WARPS; slot++) begin
        if (warp_abort[slot] != abort_q[slot]) sct_dpi_abort(slot, int'(warp_abort[slot]));
        if (ctx_table[slot] != ctx_q[slot]) begin
          sct_dpi_ctx(slot, int'(ctx_table[slot].cta), int'(ctx_table[slot].warp_in_cta),
                      int'(ctx_table[slot].launch_mask), int'(ctx_table[slot].regs),
                      int'(ctx_table[slot].cta_threads), int'(ctx_table[slot].smem_bytes));
        end
      end
      abort_q <= warp_abort;
      ctx_q   <= ctx_table;
    end
  end

  for (genvar p = 0; p < NUM_PARTITIONS; p++) begin : g_part
    always_ff @(posedge clk_i) begin
      if (rst_ni && trap_sched[p].valid) begin
        sct_dpi_trap(UnitSched, p, int'(trap_sched[p].warp), int'(trap_sched[p].mask),
                     int'(trap_sched[p].pc), int'(trap_sched[p].cause));
      end
      if (rst_ni && trap_alu[p].valid) begin
        sct_dpi_trap(UnitAlu, p, int'(trap_alu[p].warp), int'(trap_alu[p].mask),
                     int'(trap_alu[p].pc), int'(trap_alu[p].cause));
      end
      if (rst_ni && trap_mma[p].valid) begin
        sct_dpi_trap(UnitMma, p, int'(trap_mma[p].warp), int'(trap_mma[p].mask),
                     int'(trap_mma[p].pc), int'(trap_mma[p].cause));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && trap_lsu.valid) begin
      sct_dpi_trap(UnitLsu, 0, int'(trap_lsu.warp), int'(trap_lsu.mask), int'(trap_lsu.pc),
                   int'(trap_lsu.cause));
    end
  end

endmodule
