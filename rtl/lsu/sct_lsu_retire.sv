// Writeback and trap arbitration of the LSU, store completions and the fence queue.
module sct_lsu_retire
  import sct_cfg_pkg::*;
  import sct_pkg::*;
  import sct_mem_pkg::*;
#(
    parameter  int unsigned ASLOTS   = 4,
    parameter  int unsigned FQ_DEPTH = 4,
    localparam int unsigned ASLOT_W  = $clog2(ASLOTS)
) (
    input logic clk_i,
    input logic rst_ni,
    input gen_t gen_i[NUM_WARPS],
    input logic init_valid_i,
    input warp_id_t init_warp_i,

    // STORES
    input  logic                       store_take_i,       // a store line is accepted by the L1D
    input  warp_id_t                   store_take_warp_i,
    input  logic       [ MEM_SLOT_W:0] drop_store_i       [NUM_WARPS],  // refused stores dropped
    input  logic                       store_mis_i,        // misaligned lanes of a store
    input  warp_id_t                   store_mis_warp_i,
    input  lane_mask_t                 store_mis_lanes_i,
    output logic       [NUM_WARPS-1:0] store_busy_o,       // write bursts outstanding

    // FENCE QUEUE
    output logic                    fq_room_o,
    input  logic                    fq_push_i,
    input  lsu_inst_t               fq_inst_i,
    input  logic                    atom_fence_req_i,
    input  logic      [ASLOT_W-1:0] atom_fence_slot_i,
    output logic                    atom_fence_gnt_o,
    output logic                    atom_fence_done_o,
    output logic      [ASLOT_W-1:0] atom_fence_done_slot_o,

    // WRITEBACK SOURCES
    input  logic                   load_valid_i,
    input  logic      [PART_W-1:0] load_part_i,
    input  lsu_wb_t                load_wb_i,
    input  lsu_trap_t              load_trap_i,
    output logic                   load_gnt_o,
    input  logic                   atom_valid_i,
    input  logic      [PART_W-1:0] atom_part_i,
    input  lsu_wb_t                atom_wb_i,
    input  lsu_trap_t              atom_trap_i,
    output logic                   atom_gnt_o,
    input  logic                   smem_valid_i,
    input  logic      [PART_W-1:0] smem_part_i,
    input  lsu_wb_t                smem_wb_i,
    input  lsu_trap_t              smem_trap_i,
    output logic                   smem_gnt_o,
    input  logic                   local_valid_i,
    input  logic      [PART_W-1:0] local_part_i,
    input  lsu_wb_t                local_wb_i,
    input  lsu_trap_t              local_trap_i,
    output logic                   local_gnt_o,

    sct_dmem_if.lsu dmem,
    sct_wb_if.pipe wb[NUM_PARTITIONS],
    sct_trap_if.source trap
);

  localparam int unsigned SOURCES = 7;
  localparam int unsigned FQ_W = $clog2(FQ_DEPTH);

  typedef enum int unsigned {
    SRC_LOAD  = 0,
    SRC_ATOM  = 1,
    SRC_SMEM  = 2,
    SRC_STORE = 3,
    SRC_FENCE = 4,
    SRC_LOCAL = 5,
    SRC_DROP  = 6
  } source_e;

  // FENCE QUEUE
  logic      [FQ_DEPTH-1:0] fq_atom_q;
  logic      [ ASLOT_W-1:0] fq_slot_q      [FQ_DEPTH];
  lsu_inst_t                fq_inst_q      [FQ_DEPTH];
  logic      [    FQ_W-1:0] fq_head_q;
  logic      [    FQ_W-1:0] fq_tail_q;
  logic      [      FQ_W:0] fq_count_q;
  logic                     fq_started_q;
  logic                     fq_done_q;
  logic                     fq_pop;
  logic                     fq_atom_push;
  logic                     fence_wb_valid;
  lsu_wb_t                  fence_wb;
  logic                     fence_gnt;

  // One entry enters per cycle, and a FENCE from the check stage goes ahead of an atomic.
  assign fq_room_o = (fq_count_q < (FQ_W + 1)'(FQ_DEPTH));
  assign fq_atom_push = atom_fence_req_i && fq_room_o && !fq_push_i;
  assign atom_fence_gnt_o = fq_atom_push;

  assign dmem.fence_valid = (fq_count_q != '0) && !fq_started_q;
  assign atom_fence_done_o = fq_done_q && fq_atom_q[fq_head_q];
  assign atom_fence_done_slot_o = fq_slot_q[fq_head_q];
  assign fence_wb_valid = fq_done_q && !fq_atom_q[fq_head_q];
  assign fq_pop = atom_fence_done_o || (fence_wb_valid && fence_gnt);

  always_comb begin
    fence_wb        = '0;
    fence_wb.warp   = fq_inst_q[fq_head_q].lwarp;
    fence_wb.rd     = fq_inst_q[fq_head_q].rd;
    fence_wb.last   = 1'b1;
    fence_wb.rclass = RETIRE_OTHER;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fq_head_q    <= '0;
      fq_tail_q    <= '0;
      fq_count_q   <= '0;
      fq_started_q <= 1'b0;
      fq_done_q    <= 1'b0;
      fq_atom_q    <= '0;
    end else begin
      if (dmem.fence_valid && dmem.fence_ready) fq_started_q <= 1'b1;
      if (dmem.fence_done) fq_done_q <= 1'b1;
      if (fq_pop) begin
        fq_started_q <= 1'b0;
        fq_done_q    <= 1'b0;
        fq_head_q    <= fq_head_q + FQ_W'(1);
      end
      if (fq_atom_push) begin
        fq_atom_q[fq_tail_q] <= 1'b1;
      end else if (fq_push_i) begin
        fq_atom_q[fq_tail_q] <= 1'b0;
      end
      if (fq_atom_push || fq_push_i) fq_tail_q <= fq_tail_q + FQ_W'(1);
      fq_count_q <= fq_count_q + (FQ_W + 1)'(fq_atom_push || fq_push_i) - (FQ_W + 1)'(fq_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (fq_atom_push) fq_slot_q[fq_tail_q] <= atom_fence_slot_i;
    else if (fq_push_i) fq_inst_q[fq_tail_q] <= fq_inst_i;
  end

  // STORE COMPLETIONS
  // A set store_mis_q means store_err_q holds the misaligned lanes of the warp's next store to
  // retire, which then takes no access fault.
  lane_mask_t                 store_err_q    [NUM_WARPS];
  logic       [NUM_WARPS-1:0] store_mis_q;
  logic                       store_stale;
  lane_mask_t                 store_err_all;
  logic                       store_wb_valid;
  lsu_wb_t                    store_wb;
  lsu_trap_t                  store_trap;
  logic                       store_gnt;

  assign store_stale = dmem.st_gen != gen_i[dmem.st_warp];
  assign store_err_all = store_err_q[dmem.st_warp] |
      ((dmem.st_err && !store_mis_q[dmem.st_warp]) ? dmem.st_lanes : '0);
  assign store_wb_valid = dmem.st_valid && !store_stale && dmem.st_last;
  assign dmem.st_ready = !store_wb_valid || store_gnt;

  always_comb begin
    store_wb         = '0;
    store_wb.warp    = local_of(dmem.st_warp);
    store_wb.last    = 1'b1;
    store_wb.rclass  = RETIRE_STORE;
    store_trap.warp  = dmem.st_warp;
    store_trap.mask  = store_err_all;
    store_trap.pc    = dmem.st_pc;
    store_trap.cause = store_mis_q[dmem.st_warp] ? CAUSE_STORE_MISALIGNED : CAUSE_STORE_FAULT;
  end

  // DROPPED STORES
  // A store whose remaining lanes were dropped retires once its warp has no burst left.
  localparam int unsigned BURST_W = 6;

  logic      [  BURST_W-1:0] store_bursts_q[NUM_WARPS];
  logic      [ MEM_SLOT_W:0] drop_pend_q   [NUM_WARPS];  // dropped stores still to retire
  word_t                     store_pc_q    [NUM_WARPS];
  logic      [NUM_WARPS-1:0] drop_ready;
  warp_id_t                  drop_warp;
  logic                      drop_wb_valid;
  lsu_wb_t                   drop_wb;
  lsu_trap_t                 drop_trap;
  logic                      drop_gnt;
  logic                      st_take;

  assign st_take = dmem.st_valid && dmem.st_ready && !store_stale;

  always_comb begin
    drop_warp = '0;
    for (int w = 0; w < NUM_WARPS; w++) begin
      drop_ready[w] = (drop_pend_q[w] != '0) && (store_bursts_q[w] == '0);
    end
    for (int w = NUM_WARPS - 1; w >= 0; w--) begin
      if (drop_ready[w]) drop_warp = warp_id_t'(w);
    end
    drop_wb         = '0;
    drop_wb.warp    = local_of(drop_warp);
    drop_wb.last    = 1'b1;
    drop_wb.rclass  = RETIRE_STORE;
    drop_trap.warp  = drop_warp;
    drop_trap.mask  = store_err_q[drop_warp];
    drop_trap.pc    = store_pc_q[drop_warp];
    drop_trap.cause = store_mis_q[drop_warp] ? CAUSE_STORE_MISALIGNED : CAUSE_STORE_FAULT;
  end

  assign drop_wb_valid = |drop_ready;

  for (genvar w = 0; w < NUM_WARPS; w++) begin : g_busy
    assign store_busy_o[w] = store_bursts_q[w] != '0;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int w = 0; w < NUM_WARPS; w++) begin
        store_bursts_q[w] <= '0;
        drop_pend_q[w]    <= '0;
      end
    end else begin
      for (int w = 0; w < NUM_WARPS; w++) begin
        store_bursts_q[w] <= store_bursts_q[w] +
            BURST_W'(store_take_i && (store_take_warp_i == warp_id_t'(w))) -
            BURST_W'(st_take && (dmem.st_warp == warp_id_t'(w)));
        drop_pend_q[w] <= drop_pend_q[w] + drop_store_i[w] -
            (MEM_SLOT_W + 1)'(drop_wb_valid && drop_gnt && (drop_warp == warp_id_t'(w)));
        if (init_valid_i && (init_warp_i == warp_id_t'(w))) begin
          store_bursts_q[w] <= '0;
          drop_pend_q[w]    <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (st_take) store_pc_q[dmem.st_warp] <= dmem.st_pc;
  end

  // The check stage sends misaligned lanes only while the warp has no burst outstanding, so
  // they never meet a completion of the same warp.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int w = 0; w < NUM_WARPS; w++) store_err_q[w] <= '0;
      store_mis_q <= '0;
    end else begin
      if (st_take) begin
        store_err_q[dmem.st_warp] <= dmem.st_last ? '0 : store_err_all;
        if (dmem.st_last) store_mis_q[dmem.st_warp] <= 1'b0;
      end
      if (store_mis_i) begin
        store_err_q[store_mis_warp_i] <= store_mis_lanes_i;
        store_mis_q[store_mis_warp_i] <= 1'b1;
      end
      if (drop_wb_valid && drop_gnt) begin
        store_err_q[drop_warp] <= '0;
        store_mis_q[drop_warp] <= 1'b0;
      end
      if (init_valid_i) begin
        store_err_q[init_warp_i] <= '0;
        store_mis_q[init_warp_i] <= 1'b0;
      end
    end
  end

  // SOURCE TABLE
  logic      [SOURCES-1:0] src_valid;
  logic      [ PART_W-1:0] src_part       [SOURCES];
  lsu_wb_t                 src_wb         [SOURCES];
  logic      [SOURCES-1:0] src_needs_trap;
  lsu_trap_t               src_trap       [SOURCES];
  logic      [SOURCES-1:0] src_go;

  always_comb begin
    src_valid[SRC_LOAD]       = load_valid_i;
    src_part[SRC_LOAD]        = load_part_i;
    src_wb[SRC_LOAD]          = load_wb_i;
    src_needs_trap[SRC_LOAD]  = load_trap_i.mask != '0;
    src_trap[SRC_LOAD]        = load_trap_i;
    src_valid[SRC_ATOM]       = atom_valid_i;
    src_part[SRC_ATOM]        = atom_part_i;
    src_wb[SRC_ATOM]          = atom_wb_i;
    src_needs_trap[SRC_ATOM]  = atom_trap_i.mask != '0;
    src_trap[SRC_ATOM]        = atom_trap_i;
    src_valid[SRC_SMEM]       = smem_valid_i;
    src_part[SRC_SMEM]        = smem_part_i;
    src_wb[SRC_SMEM]          = smem_wb_i;
    src_needs_trap[SRC_SMEM]  = smem_trap_i.mask != '0;
    src_trap[SRC_SMEM]        = smem_trap_i;
    src_valid[SRC_STORE]      = store_wb_valid;
    src_part[SRC_STORE]       = part_of(dmem.st_warp);
    src_wb[SRC_STORE]         = store_wb;
    src_needs_trap[SRC_STORE] = store_err_all != '0;
    src_trap[SRC_STORE]       = store_trap;
    src_valid[SRC_FENCE]      = fence_wb_valid;
    src_part[SRC_FENCE]       = fq_inst_q[fq_head_q].part;
    src_wb[SRC_FENCE]         = fence_wb;
    src_needs_trap[SRC_FENCE] = 1'b0;
    src_trap[SRC_FENCE]       = '0;
    src_valid[SRC_LOCAL]      = local_valid_i;
    src_part[SRC_LOCAL]       = local_part_i;
    src_wb[SRC_LOCAL]         = local_wb_i;
    src_needs_trap[SRC_LOCAL] = local_trap_i.mask != '0;
    src_trap[SRC_LOCAL]       = local_trap_i;
    src_valid[SRC_DROP]       = drop_wb_valid;
    src_part[SRC_DROP]        = part_of(drop_warp);
    src_wb[SRC_DROP]          = drop_wb;
    src_needs_trap[SRC_DROP]  = drop_trap.mask != '0;
    src_trap[SRC_DROP]        = drop_trap;
  end

  assign load_gnt_o = src_go[SRC_LOAD];
  assign atom_gnt_o = src_go[SRC_ATOM];
  assign smem_gnt_o = src_go[SRC_SMEM];
  assign store_gnt = src_go[SRC_STORE];
  assign fence_gnt = src_go[SRC_FENCE];
  assign local_gnt_o = src_go[SRC_LOCAL];
  assign drop_gnt = src_go[SRC_DROP];

  // WRITEBACK ARBITRATION
  logic [SOURCES-1:0] wb_gnt;
  logic [SOURCES-1:0] part_pick[NUM_PARTITIONS];
  logic [SOURCES-1:0] trap_want;
  logic [SOURCES-1:0] trap_gnt;
  logic [NUM_PARTITIONS-1:0] trap_wait;  // a trapping writeback not taken in this cycle
  logic [NUM_PARTITIONS-1:0] trap_retire;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_PARTITIONS-1:0] trap_ask;  // read only by the bound checker
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_PARTITIONS-1:0] trap_grant;

  for (genvar p = 0; p < NUM_PARTITIONS; p++) begin : g_wb
    logic                          out_valid_q;
    logic                          out_trap_q;
    lsu_wb_t                       out_q;
    logic                          out_free;
    logic    [        SOURCES-1:0] request;
    logic    [        SOURCES-1:0] pick;
    logic    [$clog2(SOURCES)-1:0] turn_q;
    logic                          load;
    lsu_wb_t                       load_value;

    assign out_free = !out_valid_q || wb[p].ready;
    assign trap_wait[p] = out_valid_q && out_trap_q && !wb[p].ready;
    assign trap_retire[p] = out_valid_q && out_trap_q && wb[p].ready;
    assign trap_ask[p] = (pick & src_needs_trap) != '0;
    assign trap_grant[p] = (pick & trap_gnt) != '0;

    // Round-robin from turn_q, so a stream of line writebacks cannot hold off a retirement.
    always_comb begin
      logic found;

      for (int s = 0; s < SOURCES; s++) begin
        request[s] = src_valid[s] && (src_part[s] == PART_W'(p)) && out_free;
      end
      pick  = '0;
      found = 1'b0;
      for (int k = 0; k < 2 * SOURCES; k++) begin
        logic [$clog2(SOURCES)-1:0] s;

        s = (k < SOURCES) ? ($clog2(SOURCES))'(k) : ($clog2(SOURCES))'(k - SOURCES);
        if (!found && (k >= int'(turn_q)) && request[s]) begin
          pick[s] = 1'b1;
          found   = 1'b1;
        end
      end
    end

    always_comb begin
      load       = 1'b0;
      load_value = '0;
      for (int s = 0; s < SOURCES; s++) begin
        if (src_go[s] && (src_part[s] == PART_W'(p))) begin
          load       = 1'b1;
          load_value = src_wb[s];
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        out_valid_q <= 1'b0;
        out_trap_q  <= 1'b0;
        turn_q      <= '0;
      end else begin
        if (load) out_valid_q <= 1'b1;
        else if (wb[p].ready) out_valid_q <= 1'b0;
        if (load) out_trap_q <= trap_grant[p];
        else if (wb[p].ready) out_trap_q <= 1'b0;
        for (int s = 0; s < SOURCES; s++) begin
          if (pick[s] && load) turn_q <= (s == SOURCES - 1) ? '0 : ($clog2(SOURCES))'(s + 1);
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (load) out_q <= load_value;
    end

    assign part_pick[p]  = pick;

    assign wb[p].valid   = out_valid_q;
    assign wb[p].warp    = out_q.warp;
    assign wb[p].rd      = out_q.rd;
    assign wb[p].rd_we   = out_q.rd_we;
    assign wb[p].mask    = out_q.mask;
    assign wb[p].whole   = out_q.whole;
    assign wb[p].data    = out_q.data;
    assign wb[p].last    = out_q.last;
    assign wb[p].rclass  = out_q.rclass;
    assign wb[p].fflags  = '0;
    assign wb[p].fcsr_we = 1'b0;
    assign wb[p].fcsr    = '0;
  end

  always_comb begin
    wb_gnt = '0;
    for (int p = 0; p < NUM_PARTITIONS; p++) wb_gnt = wb_gnt | part_pick[p];
  end

  // TRAP ARBITRATION
  // A source asks only once it holds its writeback grant, and not while another trapping
  // writeback waits for the collector, so one trap register serves both partitions.
  lsu_trap_t trap_value;
  logic      trap_load;
  logic      trap_taken;

  always_comb begin
    trap_want  = (trap_wait != '0) ? '0 : wb_gnt & src_needs_trap;
    trap_gnt   = '0;
    trap_taken = 1'b0;
    trap_value = '0;
    for (int s = 0; s < SOURCES; s++) begin
      if (trap_want[s] && !trap_taken) begin
        trap_gnt[s] = 1'b1;
        trap_taken  = 1'b1;
        trap_value  = src_trap[s];
      end
    end
    src_go    = wb_gnt & (~src_needs_trap | trap_gnt);
    trap_load = trap_taken;
  end

  // The report goes out with the collector's take of the writeback, which is its retirement, so
  // valid comes straight from ready. Dispatch registers it.
  assign trap.valid = trap_retire != '0;

  always_ff @(posedge clk_i) begin
    if (trap_load) begin
      trap.warp  <= trap_value.warp;
      trap.mask  <= trap_value.mask;
      trap.pc    <= trap_value.pc;
      trap.cause <= trap_value.cause;
    end
  end

endmodule
