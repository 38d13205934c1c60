// APB control, status and counter registers.
module sct_regs
  import sct_cfg_pkg::*;
  import sct_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic        psel_i,
    input  logic        penable_i,
    input  logic        pwrite_i,
    // Byte lanes of the address and the unused CTRL bits are ignored.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [11:0] paddr_i,
    input  logic [31:0] pwdata_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [31:0] prdata_o,
    output logic        pready_o,
    output logic        pslverr_o,

    input logic axi_rd_beat_i,
    input logic axi_wr_beat_i,

    sct_ctrl_if.regs      ctrl,
    sct_status_if.regs    status,
    sct_perf_part_if.regs perf_part[NUM_PARTITIONS],
    sct_perf_mem_if.regs  perf_mem
);

  // REGISTER MAP
  localparam logic [9:0] ADDR_ID = 10'h000;
  localparam logic [9:0] ADDR_CTRL = 10'h001;
  localparam logic [9:0] ADDR_STATUS = 10'h002;
  localparam logic [9:0] ADDR_TRAP_CTA = 10'h004;
  localparam logic [9:0] ADDR_TRAP_INFO = 10'h005;
  localparam logic [9:0] ADDR_TRAP_MASK = 10'h006;
  localparam logic [9:0] ADDR_TRAP_PC = 10'h007;
  localparam logic [9:0] ADDR_COUNTER_BASE = 10'h040;  // byte offset 0x100

  localparam logic [15:0] ID_MAGIC = 16'h5C7A;
  localparam logic [7:0] ID_VERSION = 8'h10;  // release 1.0
  localparam logic [15:0] YIELD_LIMIT_RESET = 16'd64;

  // Counter index, in address order from 0x100.
  typedef enum int unsigned {
    CNT_CYCLES,
    CNT_ISSUED0,
    CNT_ISSUED1,
    CNT_FMA_BUSY0,
    CNT_FMA_BUSY1,
    CNT_ALU_BUSY0,
    CNT_ALU_BUSY1,
    CNT_SFU_BUSY0,
    CNT_SFU_BUSY1,
    CNT_REPLAY_MSHR,
    CNT_REPLAY_WTRACK,
    CNT_REPLAY_ORDER,
    CNT_REPLAY_BANK,
    CNT_REPLAY_PORT,
    CNT_BANK_CONFLICT0,
    CNT_BANK_CONFLICT1,
    CNT_ICACHE_HIT,
    CNT_ICACHE_MISS,
    CNT_DCACHE_HIT,
    CNT_DCACHE_MISS,
    CNT_AXI_RD_BEATS,
    CNT_AXI_WR_BEATS,
    CNT_ATOMICS,
    CNT_REPLAY_BEHIND,
    CNT_SMEM_ROUNDS,
    CNT_SMEM_BUSY,
    CNT_MSHR_FULL,
    CNT_MISS_QUEUED,
    CNT_STALL_SB0,
    CNT_STALL_SB1,
    CNT_STALL_EMPTY0,
    CNT_STALL_EMPTY1,
    CNT_MMA_BUSY0,
    CNT_MMA_BUSY1,
    NUM_COUNTERS
  } counter_e;

  // APB HANDSHAKE
  logic       access;
  logic       ack_q;
  logic [9:0] word_addr;
  logic       write;
  logic       read;

  assign access = psel_i && penable_i;
  assign word_addr = paddr_i[11:2];
  assign pready_o = access && ack_q;
  assign write = pready_o && pwrite_i;
  assign read = pready_o && !pwrite_i;

  // One wait state, so the read mux has a full cycle.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) ack_q <= 1'b0;
    else ack_q <= access && !ack_q;
  end

  // CONTROL
  logic        enable_q;
  logic        mode_q;
  logic [15:0] yield_limit_q;
  logic        inval_q;
  logic        clear_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      enable_q <= 1'b1;
      mode_q <= 1'b0;
      yield_limit_q <= YIELD_LIMIT_RESET;
      inval_q <= 1'b0;
      clear_q <= 1'b0;
    end else begin
      inval_q <= 1'b0;
      clear_q <= 1'b0;
      if (write && word_addr == ADDR_CTRL) begin
        enable_q <= pwdata_i[0];
        mode_q <= pwdata_i[1];
        inval_q <= pwdata_i[2];
        clear_q <= pwdata_i[3];
        yield_limit_q <= pwdata_i[31:16];
      end
    end
  end

  assign ctrl.enable = enable_q;
  assign ctrl.sched_mode = mode_q;
  assign ctrl.yield_limit = yield_limit_q;
  assign ctrl.icache_inval = inval_q;

  // LAST TRAP
  logic  trap_seen_q;
  // The status field of a trap report is always DONE_TRAP and is not kept.
  /* verilator lint_off UNUSEDSIGNAL */
  done_t trap_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      trap_seen_q <= 1'b0;
      trap_q <= '0;
    end else if (status.trap_valid) begin
      trap_seen_q <= 1'b1;
      trap_q <= status.trap;
    end
  end

  // EVENTS
  logic [NUM_COUNTERS-1:0] event_strobe;
  logic [1:0] issued;
  logic [1:0] stall_sb;
  logic [1:0] stall_empty;
  logic [1:0] fma_busy;
  logic [1:0] alu_busy;
  logic [1:0] sfu_busy;
  logic [1:0] mma_busy;
  logic [1:0] bank_conflict;

  for (genvar p = 0; p < 2; p++) begin : g_part_events
    if (p < NUM_PARTITIONS) begin : g_present
      assign issued[p] = perf_part[p].issued;
      assign stall_sb[p] = perf_part[p].stall_scoreboard;
      assign stall_empty[p] = perf_part[p].stall_empty;
      assign fma_busy[p] = perf_part[p].fma_busy;
      assign alu_busy[p] = perf_part[p].alu_busy;
      assign sfu_busy[p] = perf_part[p].sfu_busy;
      assign mma_busy[p] = perf_part[p].mma_busy;
      assign bank_conflict[p] = perf_part[p].bank_conflict;
    end else begin : g_absent
      assign issued[p] = 1'b0;
      assign stall_sb[p] = 1'b0;
      assign stall_empty[p] = 1'b0;
      assign fma_busy[p] = 1'b0;
      assign alu_busy[p] = 1'b0;
      assign sfu_busy[p] = 1'b0;
      assign mma_busy[p] = 1'b0;
      assign bank_conflict[p] = 1'b0;
    end
  end

  always_comb begin
    event_strobe = '0;
    event_strobe[CNT_CYCLES] = 1'b1;
    event_strobe[CNT_ISSUED0+:2] = issued;
    event_strobe[CNT_FMA_BUSY0+:2] = fma_busy;
    event_strobe[CNT_ALU_BUSY0+:2] = alu_busy;
    event_strobe[CNT_SFU_BUSY0+:2] = sfu_busy;
    event_strobe[CNT_MMA_BUSY0+:2] = mma_busy;
    event_strobe[CNT_BANK_CONFLICT0+:2] = bank_conflict;
    event_strobe[CNT_REPLAY_MSHR] = perf_mem.replay[WAIT_MSHR];
    event_strobe[CNT_REPLAY_WTRACK] = perf_mem.replay[WAIT_WTRACK];
    event_strobe[CNT_REPLAY_ORDER] = perf_mem.replay[WAIT_ORDER];
    event_strobe[CNT_REPLAY_BANK] = perf_mem.replay[WAIT_BANK];
    event_strobe[CNT_REPLAY_PORT] = perf_mem.replay[WAIT_PORT] || perf_mem.replay[WAIT_SLOT];
    event_strobe[CNT_REPLAY_BEHIND] = perf_mem.replay[WAIT_BEHIND];
    event_strobe[CNT_MSHR_FULL] = perf_mem.mshr_full;
    event_strobe[CNT_MISS_QUEUED] = perf_mem.miss_queued;
    event_strobe[CNT_STALL_SB0+:2] = stall_sb;
    event_strobe[CNT_STALL_EMPTY0+:2] = stall_empty;
    event_strobe[CNT_ICACHE_HIT] = perf_mem.icache_hit;
    event_strobe[CNT_ICACHE_MISS] = perf_mem.icache_miss;
    event_strobe[CNT_DCACHE_HIT] = perf_mem.dcache_hit;
    event_strobe[CNT_DCACHE_MISS] = perf_mem.dcache_miss;
    event_strobe[CNT_AXI_RD_BEATS] = axi_rd_beat_i;
    event_strobe[CNT_AXI_WR_BEATS] = axi_wr_beat_i;
    event_strobe[CNT_ATOMICS] = perf_mem.atomic;
    event_strobe[CNT_SMEM_ROUNDS] = perf_mem.smem_round;
    event_strobe[CNT_SMEM_BUSY] = perf_mem.smem_busy;
  end

  // COUNTERS
  // The strobes are registered first, because several arrive late from deep logic in the pipes
  // and the memory units, so a counter lags its event by one cycle. Each counter also keeps its
  // next value ready, so that the strobe only selects it.
  logic [NUM_COUNTERS-1:0] event_q;
  logic [31:0] counter_q[NUM_COUNTERS];
  logic [31:0] counter_next_q[NUM_COUNTERS];  // counter_q + 1

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_q) event_q <= '0;
    else event_q <= event_strobe;
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      if (!rst_ni || clear_q) begin
        counter_q[i] <= '0;
        counter_next_q[i] <= 32'd1;
      end else if (event_q[i]) begin
        counter_q[i] <= counter_next_q[i];
        counter_next_q[i] <= counter_next_q[i] + 32'd1;
      end
    end
  end

  // READ MUX
  logic [31:0] read_data;
  logic        mapped;

  always_comb begin
    read_data = '0;
    mapped = 1'b1;
    unique case (word_addr)
      ADDR_ID: begin
        read_data = {ID_MAGIC, ID_VERSION, 4'(BUILD_ID), 4'(NUM_PARTITIONS)};
      end
      ADDR_CTRL: begin
        read_data = {yield_limit_q, 12'd0, 1'b0, 1'b0, mode_q, enable_q};
      end
      ADDR_STATUS: begin
        read_data = {
          10'd0,
          status.resident_warps,
          3'd0,
          status.resident_ctas,
          6'd0,
          ctrl.icache_busy,
          status.idle
        };
      end
      ADDR_TRAP_CTA:  read_data = trap_q.cta;
      ADDR_TRAP_INFO: read_data = {trap_seen_q, 19'd0, trap_q.cause, 3'd0, trap_q.warp};
      ADDR_TRAP_MASK: read_data = trap_q.mask;
      ADDR_TRAP_PC:   read_data = trap_q.pc;
      default: begin
        // Select by compare, so that no index runs past the last counter.
        mapped = 1'b0;
        for (int i = 0; i < NUM_COUNTERS; i++) begin
          if (word_addr == ADDR_COUNTER_BASE + 10'(i)) begin
            read_data = counter_q[i];
            mapped = 1'b1;
          end
        end
      end
    endcase
  end

  assign prdata_o  = (read && mapped) ? read_data : '0;
  assign pslverr_o = pready_o && !mapped;

endmodule
