// Warp launches, aborts and context entries, sampled on dispatch's interface ports.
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
    input warp_ctx_t                  ctx_table [NUM_WARPS]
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

endmodule
