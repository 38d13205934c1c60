// Global load tracking of the LSU and the per-line writeback of returned data.
module sct_lsu_load
  import sct_cfg_pkg::*;
  import sct_pkg::*;
  import sct_mem_pkg::*;
#(
    parameter  int unsigned ENTRIES = 64,
    localparam int unsigned LIT_W   = $clog2(ENTRIES)
) (
    input logic     clk_i,
    input logic     rst_ni,
    input logic     init_valid_i,
    input warp_id_t init_warp_i,

    // INSTRUCTION ENTRY
    input  logic                   alloc_i,
    // The entry keeps only the fields a writeback needs.
    /* verilator lint_off UNUSEDSIGNAL */
    input  lsu_inst_t              alloc_inst_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  warp_data_t             alloc_addr_i,
    input  lane_mask_t             alloc_mis_i,   // misaligned lanes of the first pass
    output logic                   lit_free_o,
    output logic       [LIT_W-1:0] lit_idx_o,

    // LINE TAGS
    output logic                   lt_free_o,
    output dmem_tag_t              lt_idx_o,
    input  logic                   lt_take_i,
    input  logic       [LIT_W-1:0] lt_lit_i,
    input  lane_mask_t             lt_lanes_i,

    // LINE REQUEST OUTCOME
    input logic                  line_done_i,
    input logic                  line_refused_i,
    input dmem_tag_t             line_tag_i,
    input logic      [LIT_W-1:0] line_lit_i,
    input logic                  line_final_i,

    // REPLAY ENTRIES DROPPED BY AN ABORT
    input logic [ENTRIES-1:0] drop_acc_i,

    sct_dmem_if.lsu dmem,

    // WRITEBACK
    output logic                   wb_valid_o,
    output logic      [PART_W-1:0] wb_part_o,
    output lsu_wb_t                wb_o,
    output lsu_trap_t              wb_trap_o,
    input  logic                   wb_gnt_i
);

  localparam int unsigned TAGS = 2 ** DMEM_TAG_W;
  localparam int unsigned OFF_BITS = WARP_SIZE * LINE_OFF_W;
  localparam int unsigned OFF_RAM_W = 256;

  typedef logic [LIT_W-1:0] lit_idx_t;

  // LOAD INSTRUCTION TABLE
  logic       [ENTRIES-1:0] lit_valid_q;
  logic       [ENTRIES-1:0] lit_acc_q;  // every lane accepted
  warp_id_t                 lit_warp_q                        [ENTRIES];
  lwarp_id_t                lit_lwarp_q                       [ENTRIES];
  logic       [ PART_W-1:0] lit_part_q                        [ENTRIES];
  reg_t                     lit_rd_q                          [ENTRIES];
  logic       [ENTRIES-1:0] lit_rd_we_q;
  mem_size_e                lit_size_q                        [ENTRIES];
  logic       [ENTRIES-1:0] lit_sign_q;
  word_t                    lit_pc_q                          [ENTRIES];
  logic       [        5:0] lit_pend_q                        [ENTRIES];
  lane_mask_t               lit_err_q                         [ENTRIES];
  // A set lit_mis_q marks lit_err_q as holding the misaligned lanes of the first pass.
  logic       [ENTRIES-1:0] lit_mis_q;
  // A set lit_relaunch_q marks an entry whose warp has launched again.
  logic       [ENTRIES-1:0] lit_relaunch_q;
  logic       [ENTRIES-1:0] lit_stale;

  always_comb begin
    lit_free_o = !(&lit_valid_q);
    lit_idx_o  = '0;
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (!lit_valid_q[e]) lit_idx_o = lit_idx_t'(e);
    end
    for (int e = 0; e < ENTRIES; e++) begin
      lit_stale[e] = lit_valid_q[e] && lit_relaunch_q[e];
    end
  end

  // RELAUNCH FLAGS
  // Each entry marks its own warp's relaunch, so the stale check is a register rather than a
  // generation lookup, which would sit ahead of the writeback grant and the request stage.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      lit_relaunch_q <= '0;
    end else begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (init_valid_i && lit_valid_q[e] && (lit_warp_q[e] == init_warp_i)) begin
          lit_relaunch_q[e] <= 1'b1;
        end
      end
      if (alloc_i) begin
        lit_relaunch_q[lit_idx_o] <= init_valid_i && (alloc_inst_i.warp == init_warp_i);
      end
    end
  end

  // LINE TAG TABLE
  logic       [TAGS-1:0] lt_valid_q;
  lit_idx_t              lt_lit_q   [TAGS];
  lane_mask_t            lt_lanes_q [TAGS];

  always_comb begin
    lt_free_o = !(&lt_valid_q);
    lt_idx_o  = '0;
    for (int t = TAGS - 1; t >= 0; t--) begin
      if (!lt_valid_q[t]) lt_idx_o = dmem_tag_t'(t);
    end
  end

  // OFFSET RAM
  // The entry's offsets are written a cycle after allocation, so the response path never
  // waits on the allocation in the same cycle. No line of the entry can return that early.
  logic     [OFF_RAM_W-1:0] off_wdata_q;
  // The RAM row is wider than the 32 offsets.
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [OFF_RAM_W-1:0] off_rdata;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                     off_write_q;
  lit_idx_t                 off_widx_q;
  logic                     off_ce;
  lit_idx_t                 off_addr;
  logic                     r0_pop;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) off_write_q <= 1'b0;
    else off_write_q <= alloc_i;
  end

  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      off_widx_q  <= lit_idx_o;
      off_wdata_q <= '0;
      for (int l = 0; l < WARP_SIZE; l++) begin
        off_wdata_q[l*LINE_OFF_W+:LINE_OFF_W] <= alloc_addr_i[l][LINE_OFF_W-1:0];
      end
    end
  end

  assign off_ce   = off_write_q || r0_pop;
  assign off_addr = off_write_q ? off_widx_q : lt_lit_q[dmem.ld_tag];

  sct_ram_sp #(
      .DEPTH(ENTRIES),
      .WIDTH(OFF_RAM_W)
  ) u_off_ram (
      .clk_i  (clk_i),
      .ce_i   (off_ce),
      .we_i   (off_write_q),
      .addr_i (off_addr),
      .wdata_i(off_wdata_q),
      .rdata_o(off_rdata)
  );

  // RESPONSE STAGE
  logic                       r1_valid_q;
  logic                       r1_fresh_q;
  logic       [LINE_BITS-1:0] r1_data_q;
  logic       [    BEATS-1:0] r1_err_q;
  lit_idx_t                   r1_lit_q;
  lane_mask_t                 r1_lanes_q;
  logic       [ OFF_BITS-1:0] r1_off_q;
  logic       [ OFF_BITS-1:0] r1_off;
  logic                       r1_adv;

  // An offset write takes the RAM port, so the response waits a cycle.
  assign dmem.ld_ready = (!r1_valid_q || r1_adv) && !off_write_q;
  assign r0_pop = dmem.ld_valid && dmem.ld_ready;
  assign r1_off = r1_fresh_q ? off_rdata[OFF_BITS-1:0] : r1_off_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      r1_valid_q <= 1'b0;
      r1_fresh_q <= 1'b0;
    end else begin
      if (r0_pop) r1_valid_q <= 1'b1;
      else if (r1_adv) r1_valid_q <= 1'b0;
      r1_fresh_q <= r0_pop;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r0_pop) begin
      r1_data_q  <= dmem.ld_data;
      r1_err_q   <= dmem.ld_err;
      r1_lit_q   <= lt_lit_q[dmem.ld_tag];
      r1_lanes_q <= lt_lanes_q[dmem.ld_tag];
    end
    r1_off_q <= r1_off;
  end

  // LANE EXTRACTION
  warp_data_t lane_data;
  lane_mask_t lane_err;
  lane_mask_t lane_good;

  always_comb begin
    for (int l = 0; l < WARP_SIZE; l++) begin
      logic  [LINE_OFF_W-1:0] off;
      word_t                  word;
      logic  [          15:0] shifted;

      off = r1_off[l*LINE_OFF_W+:LINE_OFF_W];
      word = r1_data_q[int'(off[LINE_OFF_W-1:2])*32+:32];
      shifted = 16'(word >> (8 * int'(off[1:0])));
      case (lit_size_q[r1_lit_q])
        SIZE_BYTE: begin
          lane_data[l] = {{24{lit_sign_q[r1_lit_q] && shifted[7]}}, shifted[7:0]};
        end
        SIZE_HALF: begin
          lane_data[l] = {{16{lit_sign_q[r1_lit_q] && shifted[15]}}, shifted[15:0]};
        end
        default: lane_data[l] = word;
      endcase
      lane_err[l] = r1_lanes_q[l] && r1_err_q[off[LINE_OFF_W-1:LINE_OFF_W-2]];
    end
    lane_good = r1_lanes_q & ~lane_err;
  end

  // FINAL LINE
  // Lines are added to an entry only until its last lane is accepted, so a set accept flag
  // with one line pending marks the final line without looking at this cycle's request.
  logic       line_acc;
  logic       r1_stale;
  logic       r1_final;
  lane_mask_t r1_err_all;
  logic       r1_needs_wb;

  assign line_acc = line_done_i && !line_refused_i;
  assign r1_stale = lit_stale[r1_lit_q];
  assign r1_final = !r1_stale && lit_acc_q[r1_lit_q] && (lit_pend_q[r1_lit_q] == 6'd1);
  // Misaligned lanes come first, so an entry that has them takes no access fault.
  assign r1_err_all = lit_err_q[r1_lit_q] | (lit_mis_q[r1_lit_q] ? '0 : lane_err);
  assign r1_needs_wb = !r1_stale && ((lane_good != '0) || r1_final);
  assign r1_adv = r1_valid_q && (!r1_needs_wb || wb_gnt_i);

  // DROPPED INSTRUCTIONS
  // An entry whose remaining lanes were dropped retires here once its accepted lines are back.
  logic     [ENTRIES-1:0] drained;
  lit_idx_t               drained_idx;
  logic                   drained_go;
  lit_idx_t               out_idx;

  always_comb begin
    drained_idx = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      drained[e] = lit_valid_q[e] && lit_acc_q[e] && (lit_pend_q[e] == '0) && !lit_stale[e];
    end
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (drained[e]) drained_idx = lit_idx_t'(e);
    end
  end

  // The search over the table is registered, so it stays off the writeback arbitration. The
  // entry found is checked again when it is offered, because it may have retired or been left
  // behind by a relaunch since.
  logic     drain_q;
  lit_idx_t drain_idx_q;
  logic     drain_ok;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) drain_q <= 1'b0;
    else drain_q <= |drained;
  end

  always_ff @(posedge clk_i) begin
    drain_idx_q <= drained_idx;
  end

  assign drain_ok = drain_q && drained[drain_idx_q];
  assign drained_go = !r1_valid_q && drain_ok && wb_gnt_i;
  assign out_idx = r1_valid_q ? r1_lit_q : drain_idx_q;

  assign wb_valid_o = r1_valid_q ? r1_needs_wb : drain_ok;
  assign wb_part_o = lit_part_q[out_idx];

  always_comb begin
    wb_o            = '0;
    wb_o.warp       = lit_lwarp_q[out_idx];
    wb_o.rd         = lit_rd_q[out_idx];
    wb_o.rd_we      = lit_rd_we_q[out_idx];
    wb_o.mask       = r1_valid_q ? lane_good : '0;
    wb_o.data       = lane_data;
    wb_o.last       = r1_valid_q ? r1_final : 1'b1;
    wb_o.rclass     = RETIRE_LOAD;
    wb_trap_o.warp  = lit_warp_q[out_idx];
    wb_trap_o.mask  = r1_valid_q ? (r1_final ? r1_err_all : '0) : lit_err_q[out_idx];
    wb_trap_o.pc    = lit_pc_q[out_idx];
    wb_trap_o.cause = lit_mis_q[out_idx] ? CAUSE_LOAD_MISALIGNED : CAUSE_LOAD_FAULT;
  end

  // TABLE STATE
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      lit_valid_q <= '0;
      lit_acc_q   <= '0;
      lt_valid_q  <= '0;
      for (int e = 0; e < ENTRIES; e++) lit_pend_q[e] <= '0;
    end else begin
      for (int e = 0; e < ENTRIES; e++) begin
        logic inc;
        logic dec;

        inc = line_acc && (line_lit_i == lit_idx_t'(e));
        dec = r1_adv && (r1_lit_q == lit_idx_t'(e));
        // The writeback grant comes late, so it only selects between the two sums.
        lit_pend_q[e] <= dec ? lit_pend_q[e] + 6'(inc) - 6'(1) : lit_pend_q[e] + 6'(inc);
        if ((inc && line_final_i) || drop_acc_i[e]) lit_acc_q[e] <= 1'b1;
        // An entry left behind by a relaunched warp frees once its lines are back.
        if (lit_stale[e] && (lit_pend_q[e] == '0) && !inc) lit_valid_q[e] <= 1'b0;
      end
      if (r1_adv && r1_final) lit_valid_q[r1_lit_q] <= 1'b0;
      if (drained_go) lit_valid_q[drain_idx_q] <= 1'b0;
      if (alloc_i) begin
        lit_valid_q[lit_idx_o] <= 1'b1;
        lit_acc_q[lit_idx_o]   <= 1'b0;
        lit_pend_q[lit_idx_o]  <= '0;
      end
      if (lt_take_i) lt_valid_q[lt_idx_o] <= 1'b1;
      if (line_done_i && line_refused_i) lt_valid_q[line_tag_i] <= 1'b0;
      if (r0_pop) lt_valid_q[dmem.ld_tag] <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      lit_warp_q[lit_idx_o]  <= alloc_inst_i.warp;
      lit_lwarp_q[lit_idx_o] <= alloc_inst_i.lwarp;
      lit_part_q[lit_idx_o]  <= alloc_inst_i.part;
      lit_rd_q[lit_idx_o]    <= alloc_inst_i.rd;
      lit_rd_we_q[lit_idx_o] <= alloc_inst_i.rd_we;
      lit_size_q[lit_idx_o]  <= alloc_inst_i.mem.size;
      lit_sign_q[lit_idx_o]  <= alloc_inst_i.mem.sign_ext;
      lit_pc_q[lit_idx_o]    <= alloc_inst_i.pc;
      lit_err_q[lit_idx_o]   <= alloc_mis_i;
      lit_mis_q[lit_idx_o]   <= alloc_mis_i != '0;
    end
    if (r1_adv) lit_err_q[r1_lit_q] <= r1_err_all;
    if (lt_take_i) begin
      lt_lit_q[lt_idx_o]   <= lt_lit_i;
      lt_lanes_q[lt_idx_o] <= lt_lanes_i;
    end
  end

endmodule
