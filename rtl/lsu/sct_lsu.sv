// Load-store unit: address generation, coalescing into line requests, and result return.
module sct_lsu
  import sct_cfg_pkg::*;
  import sct_pkg::*;
  import sct_mem_pkg::*;
  import sct_lsu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    sct_warp_ctl_if.unit warp_ctl,
    sct_lsu_in_if.lsu pipe[NUM_PARTITIONS],
    sct_wb_if.pipe wb[NUM_PARTITIONS],
    sct_lsu_evt_if.lsu evt[NUM_PARTITIONS],
    sct_ctx_if.reader ctx,
    sct_trap_if.source trap,
    sct_dmem_if.lsu dmem,
    sct_perf_mem_if.lsu perf
);

  localparam int unsigned LIT_ENTRIES = LOAD_ENTRIES;
  localparam int unsigned ASLOTS = 4;
  localparam int unsigned LIT_W = $clog2(LIT_ENTRIES);
  localparam int unsigned ASLOT_W = $clog2(ASLOTS);
  localparam int unsigned UNIT_W = $clog2(ASLOTS + 1);

  typedef logic [MEM_SLOT_W-1:0] mem_slot_t;

  // LAUNCH GENERATIONS
  gen_t gen_q[NUM_WARPS];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int w = 0; w < NUM_WARPS; w++) gen_q[w] <= '0;
    end else if (warp_ctl.init_valid) begin
      gen_q[warp_ctl.init_warp] <= gen_q[warp_ctl.init_warp] + gen_t'(1);
    end
  end

  // ADDRESS STAGE
  logic       addr_valid_q;
  lsu_inst_t  addr_inst_q;
  warp_data_t addr_q;
  warp_data_t addr_data_q;
  logic       addr_take;
  op_class_e  addr_class;
  mem_size_e  addr_size;
  lane_mask_t addr_mis;
  lane_mask_t addr_range;
  lane_mask_t addr_go;
  warp_data_t addr_phys;

  sct_lsu_addr u_addr (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .pipe   (pipe),
      .ctx    (ctx),
      .valid_o(addr_valid_q),
      .take_i (addr_take),
      .inst_o (addr_inst_q),
      .addr_o (addr_q),
      .data_o (addr_data_q),
      .size_o (addr_size),
      .mis_o  (addr_mis),
      .range_o(addr_range),
      .go_o   (addr_go),
      .phys_o (addr_phys)
  );

  always_comb begin
    if (addr_inst_q.mem.kind == MEM_FENCE) addr_class = OP_FENCE;
    else if (addr_inst_q.mem.shared) addr_class = OP_SHARED;
    else if (addr_inst_q.mem.kind == MEM_LOAD) addr_class = OP_GLOAD;
    else if (addr_inst_q.mem.kind == MEM_STORE) addr_class = OP_GSTORE;
    else addr_class = OP_GATOM;
  end

  // RESULT RETURN SIGNALS
  logic load_wb_valid;
  logic [PART_W-1:0] load_wb_part;
  lsu_wb_t load_wb;
  lsu_trap_t load_wb_trap;
  logic load_wb_gnt;
  logic atom_fence_req;
  logic [ASLOT_W-1:0] atom_fence_slot;
  logic atom_fence_gnt;
  logic atom_fence_done;
  logic [ASLOT_W-1:0] atom_fence_done_slot;
  logic atom_wb_valid;
  logic [PART_W-1:0] atom_wb_part;
  lsu_wb_t atom_wb;
  lsu_trap_t atom_wb_trap;
  logic atom_wb_gnt;
  logic smem_wb_valid;
  logic [PART_W-1:0] smem_wb_part;
  lsu_wb_t smem_wb;
  lsu_trap_t smem_wb_trap;
  logic smem_wb_gnt;
  logic [NUM_WARPS-1:0] store_busy;

  // CHECK STAGE
  logic c_valid_q;
  lsu_inst_t c_inst_q;
  op_class_e c_class_q;
  mem_size_e c_size_q;
  warp_data_t c_addr_q;
  warp_data_t c_data_q;
  lane_mask_t c_rem_q;
  lane_mask_t c_mis_q;
  lane_mask_t c_range_q;
  lane_mask_t c_go_q;
  logic q_final_q;
  logic c_local_q;  // a shared hand-over, fence or retire is still due
  logic [LIT_W-1:0] c_lit_q;
  logic [ASLOT_W-1:0] c_slot_q;
  logic c_noslot_q;  // an atomic that took no slot, refused at its first move

  logic [LIT_W-1:0] open_lit_q[NUM_WARPS][MEM_SLOTS];
  logic [ASLOT_W-1:0] open_slot_q[NUM_WARPS][MEM_SLOTS];

  logic lit_free;
  logic [LIT_W-1:0] lit_idx;
  logic lit_alloc;
  logic [UNIT_W-1:0] slot_free;  // free atomic slots
  logic [ASLOT_W-1:0] slot_idx;
  logic slot_alloc;
  logic slot_ok;
  logic new_lit;
  logic new_slot;
  logic addr_recheck;
  logic c_free;
  logic c_done;
  logic [MEM_SLOTS-1:0] recheck_q[NUM_WARPS];  // refused before anything was recorded
  logic [UNIT_W-1:0] unit_free[LSU_UNITS];
  warp_id_t unit_warp[LSU_UNITS];
  mem_seq_t unit_seq[LSU_UNITS];
  logic unit_step[LSU_UNITS];
  logic unit_held[LSU_UNITS];
  logic unit_room[LSU_UNITS];

  // An atomic asks for a slot at its first pass, and again in a replay that recorded nothing.
  // Without one it goes on and is refused at its first move, so the stage never waits for a
  // slot that the replays behind it would free.
  assign addr_recheck = recheck_q[addr_inst_q.warp][mem_slot_of(addr_inst_q.seq)];
  assign new_lit = (addr_class == OP_GLOAD) && !addr_inst_q.replay && (addr_go != '0);
  assign new_slot = (addr_class == OP_GATOM) && (!addr_inst_q.replay || addr_recheck) &&
      (addr_go != '0);
  assign addr_take = addr_valid_q && c_free && (!new_lit || lit_free);
  assign lit_alloc = addr_take && new_lit;
  assign slot_ok = unit_room[UNIT_SLOT] || unit_held[UNIT_SLOT];
  assign slot_alloc = addr_take && new_slot && slot_ok;

  // C-TO-Q MOVE
  q_kind_e    q_kind_q;
  logic       q_ref;
  logic       q_free;
  logic       q_load;
  logic       q_final;
  q_kind_e    q_load_kind;
  wait_res_e  q_load_res;
  lane_mask_t move_lanes;
  lane_mask_t line_lanes;
  logic       store_hold;
  logic       store_mis;
  logic       store_first_mis;  // a store whose misaligned lanes are still to be recorded
  logic       lt_free;
  dmem_tag_t  lt_idx;
  logic       smem_free;
  logic       smem_start;
  logic       smem_ok;
  logic       smem_spare;
  logic       fq_room;
  logic       fq_push;
  lsu_trap_t  c_trap;
  logic       local_ok;
  logic       q_accept_final;

  // The warp's store error mask takes a store's misaligned lanes only once the warp's older
  // bursts have their responses, because it follows the responses of one store at a time. A
  // store that is not its warp's oldest is refused before its lanes are recorded, so that an
  // older store replayed later cannot take them.
  assign store_hold = (c_class_q == OP_GSTORE) && (c_mis_q != '0) && (c_rem_q != '0) &&
      store_busy[c_inst_q.warp];
  assign store_first_mis = (c_class_q == OP_GSTORE) && (c_mis_q != '0);
  assign store_mis = q_load && (q_load_kind == Q_LINE) && store_first_mis && (c_rem_q != '0);

  // A shared instruction that finds no room in shared memory is refused instead of waiting
  // here ahead of every instruction behind it. The spare register behind the waiting register
  // is taken by an instruction other than the held replay only while no replay waits for it.
  assign smem_ok = smem_free || (smem_spare && (unit_room[UNIT_BANK] || unit_held[UNIT_BANK]));

  always_comb begin
    q_load      = 1'b0;
    q_load_kind = Q_LINE;
    q_load_res  = WAIT_BEHIND;
    move_lanes  = '0;
    smem_start  = 1'b0;
    fq_push     = 1'b0;
    if (c_valid_q && !store_hold && q_free) begin
      if (c_rem_q != '0) begin
        if ((c_class_q != OP_GLOAD) || lt_free) begin
          q_load     = 1'b1;
          move_lanes = line_lanes;
        end
        if (store_first_mis && !local_ok) begin
          q_load_kind = Q_REFUSE;
          move_lanes  = '0;
        end
        if (c_noslot_q) begin
          q_load_kind = Q_REFUSE;
          q_load_res  = local_ok ? WAIT_SLOT : WAIT_BEHIND;
          move_lanes  = c_rem_q;
        end
      end else if (c_local_q) begin
        if (!local_ok) begin
          q_load      = 1'b1;
          q_load_kind = Q_REFUSE;
        end else if (c_class_q == OP_FENCE) begin
          q_load      = fq_room;
          q_load_kind = Q_ACCEPT;
          fq_push     = fq_room;
        end else if ((c_class_q == OP_SHARED) && (c_go_q != '0)) begin
          q_load      = 1'b1;
          q_load_kind = smem_ok ? Q_ACCEPT : Q_REFUSE;
          q_load_res  = WAIT_BANK;
          smem_start  = smem_ok;
        end else begin
          q_load      = 1'b1;
          q_load_kind = Q_RETIRE;
        end
      end
    end
  end

  assign q_final = ((c_rem_q & ~move_lanes) == '0);
  assign c_done  = q_load && q_final;
  assign c_free  = !c_valid_q || c_done || (q_ref && !q_final_q);

  // CHECK STAGE STATE
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      c_valid_q  <= 1'b0;
      c_local_q  <= 1'b0;
      c_noslot_q <= 1'b0;
      c_mis_q    <= '0;
      c_range_q  <= '0;
      c_rem_q    <= '0;
    end else begin
      if (addr_take) begin
        c_valid_q <= 1'b1;
        c_noslot_q <= new_slot && !slot_ok;
        c_mis_q <= addr_mis;
        c_range_q <= addr_range;
        c_rem_q <= ((addr_class == OP_SHARED) || (addr_class == OP_FENCE)) ? '0 : addr_go;
        c_local_q <= (addr_class == OP_SHARED) || (addr_class == OP_FENCE) || (addr_go == '0);
      end else if (c_free) begin
        c_valid_q <= 1'b0;
        c_noslot_q <= 1'b0;
        c_rem_q <= '0;
        c_local_q <= 1'b0;
        c_mis_q <= '0;
        c_range_q <= '0;
      end else if (q_load) begin
        // The failed lanes go with the first move, to a store table, shared memory or a retirement.
        c_rem_q   <= c_rem_q & ~move_lanes;
        c_mis_q   <= '0;
        c_range_q <= '0;
        if (c_rem_q == '0) c_local_q <= 1'b0;
      end
    end
  end

  // OPEN INSTRUCTIONS
  // Table entries of each unaccepted instruction by warp and number, found again by its
  // replays and by a drop.
  op_class_e open_class_q[NUM_WARPS][MEM_SLOTS];
  logic [NUM_WARPS-1:0][MEM_SLOTS-1:0] drop_entry;  // refused entries the scheduler dropped
  logic [NUM_WARPS-1:0] drop_warp;

  always_ff @(posedge clk_i) begin
    if (addr_take && !addr_inst_q.replay)
      open_class_q[addr_inst_q.warp][mem_slot_of(addr_inst_q.seq)] <= addr_class;
  end

  always_ff @(posedge clk_i) begin
    if (addr_take) begin
      c_inst_q  <= addr_inst_q;
      c_go_q    <= addr_go;
      c_class_q <= addr_class;
      c_size_q  <= addr_size;
      c_data_q  <= addr_data_q;
      c_addr_q  <= (addr_class == OP_SHARED) ? addr_phys : addr_q;
      c_lit_q   <= addr_inst_q.replay ?
          open_lit_q[addr_inst_q.warp][mem_slot_of(addr_inst_q.seq)] : lit_idx;
      c_slot_q  <= (addr_inst_q.replay && !addr_recheck) ?
          open_slot_q[addr_inst_q.warp][mem_slot_of(addr_inst_q.seq)] : slot_idx;
    end
    if (lit_alloc) open_lit_q[addr_inst_q.warp][mem_slot_of(addr_inst_q.seq)] <= lit_idx;
    if (slot_alloc) open_slot_q[addr_inst_q.warp][mem_slot_of(addr_inst_q.seq)] <= slot_idx;
  end

  // FAILED LANES
  // Misaligned lanes make up the report when there are any, and the range lanes are then dropped.
  assign c_trap.warp = c_inst_q.warp;
  assign c_trap.pc = c_inst_q.pc;
  assign c_trap.mask = (c_mis_q != '0) ? c_mis_q : c_range_q;
  assign c_trap.cause = (c_mis_q == '0) ? CAUSE_SHARED_RANGE :
      (c_inst_q.mem.kind == MEM_LOAD) ? CAUSE_LOAD_MISALIGNED : CAUSE_STORE_MISALIGNED;

  // LINE REQUEST STAGE
  dmem_kind_e                 q_dkind_q;
  // The immediate and group mask are not needed past the check stage.
  /* verilator lint_off UNUSEDSIGNAL */
  lsu_inst_t                  q_inst_q;
  /* verilator lint_on UNUSEDSIGNAL */
  lane_mask_t                 q_lanes_q;
  dmem_tag_t                  q_tag_q;
  logic       [          4:0] q_lane_q;
  logic       [    LIT_W-1:0] q_lit_q;
  logic       [  ASLOT_W-1:0] q_slot_q;
  logic                       q_line_req;
  logic                       q_order_ok;
  logic                       q_line_go;
  logic                       q_take;
  logic                       local_q_req;
  logic                       local_gnt;
  logic       [   PART_W-1:0] retire_part;
  lsu_wb_t                    retire_wb;
  lsu_trap_t                  retire_trap;

  // EVENTS
  wait_res_e                  refuse_res;
  logic                       local_ref;
  wait_res_e                  local_res;

  // ORDER, WAKE-UPS AND HELD ALLOCATIONS
  logic       [NUM_WARPS-1:0] wake_q;

  assign unit_free[UNIT_BANK] = UNIT_W'(smem_spare);
  assign unit_warp[UNIT_BANK] = c_inst_q.warp;
  assign unit_seq[UNIT_BANK]  = c_inst_q.seq;
  assign unit_step[UNIT_BANK] = q_load;
  assign unit_free[UNIT_SLOT] = slot_free;
  assign unit_warp[UNIT_SLOT] = addr_inst_q.warp;
  assign unit_seq[UNIT_SLOT]  = addr_inst_q.seq;
  assign unit_step[UNIT_SLOT] = addr_take;

  sct_lsu_order #(
      .UNIT_W(UNIT_W)
  ) u_order (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .init_valid_i  (warp_ctl.init_valid),
      .init_warp_i   (warp_ctl.init_warp),
      .drop_entry_i  (drop_entry),
      .drop_warp_i   (drop_warp),
      .local_warp_i  (c_inst_q.warp),
      .local_seq_i   (c_inst_q.seq),
      .local_ok_o    (local_ok),
      .req_warp_i    (q_inst_q.warp),
      .req_seq_i     (q_inst_q.seq),
      .req_kind_i    (q_dkind_q),
      .req_go_i      (q_line_go),
      .refuse_i      (q_ref),
      .refuse_res_i  (refuse_res),
      .local_refuse_i(local_ref),
      .local_res_i   (local_res),
      .accept_i      (q_accept_final),
      .order_ok_o    (q_order_ok),
      .unit_free_i   (unit_free),
      .unit_warp_i   (unit_warp),
      .unit_seq_i    (unit_seq),
      .unit_step_i   (unit_step),
      .unit_held_o   (unit_held),
      .unit_room_o   (unit_room),
      .wake_o        (wake_q),
      .dmem          (dmem)
  );

  // Acceptance is sent in the cycle the L1D takes the last line, so the warp's next memory
  // instruction can issue a cycle earlier. The scheduler only registers it.
  for (genvar p = 0; p < NUM_PARTITIONS; p++) begin : g_evt
    logic mine;

    assign mine = (q_inst_q.part == PART_W'(p));
    assign evt[p].accept_valid = mine && q_accept_final;
    assign evt[p].accept_warp = q_inst_q.lwarp;

    always_ff @(posedge clk_i) begin
      if (!rst_ni) evt[p].refuse_valid <= 1'b0;
      else evt[p].refuse_valid <= mine && q_ref;
    end

    always_ff @(posedge clk_i) begin
      if (mine && q_ref) begin
        evt[p].refuse_warp <= q_inst_q.lwarp;
        evt[p].refuse_mask <= q_lanes_q | (q_final_q ? '0 : c_rem_q);
        evt[p].refuse_res    <= refuse_res;
        evt[p].refuse_seq    <= q_inst_q.seq;
      end
    end

    for (genvar l = 0; l < WARPS_PER_PARTITION; l++) begin : g_wake
      assign evt[p].wake[l] = wake_q[l*NUM_PARTITIONS+p];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      perf.replay <= '0;
    end else begin
      for (int r = 0; r < NUM_WAIT_RES; r++) begin
        perf.replay[r] <= q_ref && (refuse_res == wait_res_e'(r));
      end
    end
  end

  // DROPPED INSTRUCTIONS
  // The scheduler names each dropped entry by warp and number, and the tables of the number
  // give its load entry, atomic slot or store. An instruction refused before anything of it
  // was recorded is retired here through the local port when it is dropped.
  logic          [MEM_SLOTS-1:0] drop_pend_q [NUM_WARPS];
  reg_t                          drop_rd_q   [NUM_WARPS] [MEM_SLOTS];
  logic          [MEM_SLOTS-1:0] drop_we_q   [NUM_WARPS];
  retire_class_e                 drop_class_q[NUM_WARPS] [MEM_SLOTS];
  logic          [LIT_ENTRIES-1:0] drop_lit;
  logic          [ASLOTS-1:0]    drop_slot;
  logic          [ MEM_SLOT_W:0] drop_store  [NUM_WARPS];
  logic                          drop_local_valid;
  warp_id_t                      drop_local_warp;
  mem_slot_t                     drop_local_slot;

  for (genvar p = 0; p < NUM_PARTITIONS; p++) begin : g_drop
    for (genvar l = 0; l < WARPS_PER_PARTITION; l++) begin : g_warp
      assign drop_entry[l*NUM_PARTITIONS+p] = evt[p].drop[l];
      assign drop_warp[l*NUM_PARTITIONS+p]  = |evt[p].drop[l];
    end
  end

  // A line hold of the L1D ends with any drop of its warp, since only an abort drops.
  assign dmem.order_drop = drop_warp |
      (warp_ctl.init_valid ? (NUM_WARPS'(1) << warp_ctl.init_warp) : '0);

  always_comb begin
    drop_lit  = '0;
    drop_slot = '0;
    for (int w = 0; w < NUM_WARPS; w++) begin
      drop_store[w] = '0;
      for (int m = 0; m < MEM_SLOTS; m++) begin
        if (drop_entry[w][m] && !recheck_q[w][m]) begin
          case (open_class_q[w][m])
            OP_GLOAD:  drop_lit[open_lit_q[w][m]] = 1'b1;
            OP_GATOM:  drop_slot[open_slot_q[w][m]] = 1'b1;
            OP_GSTORE: drop_store[w] = drop_store[w] + 1'b1;
            default:   ;
          endcase
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int w = 0; w < NUM_WARPS; w++) drop_pend_q[w] <= '0;
    end else begin
      for (int w = 0; w < NUM_WARPS; w++) begin
        drop_pend_q[w] <= drop_pend_q[w] | (drop_entry[w] & recheck_q[w]);
      end
      if (drop_local_valid && !local_q_req && local_gnt)
        drop_pend_q[drop_local_warp][drop_local_slot] <= 1'b0;
      if (warp_ctl.init_valid) drop_pend_q[warp_ctl.init_warp] <= '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (q_ref) begin
      recheck_q[q_inst_q.warp][mem_slot_of(q_inst_q.seq)] <= (q_kind_q == Q_REFUSE);
      drop_rd_q[q_inst_q.warp][mem_slot_of(q_inst_q.seq)] <= q_inst_q.rd;
      drop_we_q[q_inst_q.warp][mem_slot_of(q_inst_q.seq)] <=
          q_inst_q.rd_we && (mem_class(q_inst_q.mem.kind) != RETIRE_STORE);
      drop_class_q[q_inst_q.warp][mem_slot_of(q_inst_q.seq)] <= mem_class(q_inst_q.mem.kind);
    end
  end

  always_comb begin
    drop_local_valid = 1'b0;
    drop_local_warp  = '0;
    drop_local_slot  = '0;
    for (int w = NUM_WARPS - 1; w >= 0; w--) begin
      for (int m = MEM_SLOTS - 1; m >= 0; m--) begin
        if (drop_pend_q[w][m]) begin
          drop_local_valid = 1'b1;
          drop_local_warp  = warp_id_t'(w);
          drop_local_slot  = mem_slot_t'(m);
        end
      end
    end
  end

  // PORT VIEWS FOR THE CHECKER
  // Read only by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [NUM_PARTITIONS-1:0] chk_refuse_valid;
  lane_mask_t [NUM_PARTITIONS-1:0] chk_refuse_mask;
  logic       [NUM_PARTITIONS-1:0] chk_wb_valid;
  logic       [NUM_PARTITIONS-1:0] chk_wb_ready;
  lane_mask_t [NUM_PARTITIONS-1:0] chk_wb_mask;
  logic       [NUM_PARTITIONS-1:0] chk_wb_last;
  logic                            chk_line_split;
  logic                            chk_mis_trap;
  logic                            chk_recheck;
  /* verilator lint_on UNUSEDSIGNAL */

  assign chk_recheck = addr_recheck;

  assign chk_line_split = q_load && !q_final && (q_load_kind == Q_LINE) &&
      ((c_class_q == OP_GLOAD) || (c_class_q == OP_GSTORE));
  assign chk_mis_trap = trap.valid &&
      ((trap.cause == CAUSE_LOAD_MISALIGNED) || (trap.cause == CAUSE_STORE_MISALIGNED));

  for (genvar p = 0; p < NUM_PARTITIONS; p++) begin : g_view
    assign chk_refuse_valid[p] = evt[p].refuse_valid;
    assign chk_refuse_mask[p]  = evt[p].refuse_mask;
    assign chk_wb_valid[p]     = wb[p].valid;
    assign chk_wb_ready[p]     = wb[p].ready;
    assign chk_wb_mask[p]      = wb[p].mask;
    assign chk_wb_last[p]      = wb[p].last;
  end

  // RESULT RETURN
  sct_lsu_load #(
      .ENTRIES(LIT_ENTRIES)
  ) u_load (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .init_valid_i  (warp_ctl.init_valid),
      .init_warp_i   (warp_ctl.init_warp),
      .alloc_i       (lit_alloc),
      .alloc_inst_i  (addr_inst_q),
      .alloc_addr_i  (addr_q),
      .alloc_mis_i   (addr_mis),
      .lit_free_o    (lit_free),
      .lit_idx_o     (lit_idx),
      .lt_free_o     (lt_free),
      .lt_idx_o      (lt_idx),
      .lt_take_i     (q_load && (c_class_q == OP_GLOAD) && (c_rem_q != '0)),
      .lt_lit_i      (c_lit_q),
      .lt_lanes_i    (move_lanes),
      .line_done_i   (q_line_req && (!q_order_ok || dmem.req_ready) && (q_dkind_q == DMEM_LOAD)),
      .line_refused_i(q_ref),
      .line_tag_i    (q_tag_q),
      .line_lit_i    (q_lit_q),
      .line_final_i  (q_final_q),
      .drop_acc_i    (drop_lit),
      .dmem          (dmem),
      .wb_valid_o    (load_wb_valid),
      .wb_part_o     (load_wb_part),
      .wb_o          (load_wb),
      .wb_trap_o     (load_wb_trap),
      .wb_gnt_i      (load_wb_gnt)
  );

  sct_lsu_atom #(
      .SLOTS(ASLOTS)
  ) u_atom (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .gen_i(gen_q),
      .alloc_i(slot_alloc),
      .alloc_inst_i(addr_inst_q),
      .alloc_gen_i(gen_q[addr_inst_q.warp]),
      .alloc_mis_i(addr_mis),
      .free_o(slot_free),
      .slot_idx_o(slot_idx),
      .lane_done_i(q_take && (q_dkind_q == DMEM_ATOMIC)),
      .lane_slot_i(q_slot_q),
      .lane_i(q_lane_q),
      .lane_final_i(q_final_q),
      .drop_acc_i(drop_slot),
      .at_valid_i(dmem.at_valid),
      .at_tag_i(dmem.at_tag),
      .at_lane_i(dmem.at_lane),
      .at_data_i(dmem.at_data),
      .at_err_i(dmem.at_err),
      .fence_req_o(atom_fence_req),
      .fence_slot_o(atom_fence_slot),
      .fence_gnt_i(atom_fence_gnt),
      .fence_done_i(atom_fence_done),
      .fence_done_slot_i(atom_fence_done_slot),
      .wb_valid_o(atom_wb_valid),
      .wb_part_o(atom_wb_part),
      .wb_o(atom_wb),
      .wb_trap_o(atom_wb_trap),
      .wb_gnt_i(atom_wb_gnt)
  );

  sct_lsu_smem u_smem (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .free_o    (smem_free),
      .spare_o   (smem_spare),
      .start_i   (smem_start),
      .inst_i    (c_inst_q),
      .lanes_i   (c_go_q),
      .addr_i    (c_addr_q),
      .data_i    (c_data_q),
      .trap_i    (c_trap),
      .wb_valid_o(smem_wb_valid),
      .wb_part_o (smem_wb_part),
      .wb_o      (smem_wb),
      .wb_trap_o (smem_wb_trap),
      .wb_gnt_i  (smem_wb_gnt),
      .round_o   (perf.smem_round),
      .busy_o    (perf.smem_busy)
  );

  // LINE REQUEST STAGE AND LOCAL RETIREMENT
  sct_lsu_line #(
      .LIT_ENTRIES(LIT_ENTRIES),
      .ASLOTS     (ASLOTS)
  ) u_line (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .gen_i         (gen_q),
      .check_valid_i (c_valid_q),
      .check_class_i (c_class_q),
      .check_inst_i  (c_inst_q),
      .check_size_i  (c_size_q),
      .check_addr_i  (c_addr_q),
      .check_data_i  (c_data_q),
      .check_lit_i   (c_lit_q),
      .check_slot_i  (c_slot_q),
      .trap_lanes_i  (c_trap.mask),
      .trap_cause_i  (c_trap.cause),
      .check_rem_i   (c_rem_q),
      .line_lanes_o  (line_lanes),
      .load_i        (q_load),
      .load_kind_i   (q_load_kind),
      .load_res_i    (q_load_res),
      .load_final_i  (q_final),
      .load_lanes_i  (move_lanes),
      .tag_i         (lt_idx),
      .order_ok_i    (q_order_ok),
      .free_o        (q_free),
      .kind_o        (q_kind_q),
      .final_o       (q_final_q),
      .inst_o        (q_inst_q),
      .dkind_o       (q_dkind_q),
      .lanes_o       (q_lanes_q),
      .tag_o         (q_tag_q),
      .lane_o        (q_lane_q),
      .lit_o         (q_lit_q),
      .slot_o        (q_slot_q),
      .line_req_o    (q_line_req),
      .line_go_o     (q_line_go),
      .refuse_o      (q_ref),
      .refuse_res_o  (refuse_res),
      .local_refuse_o(local_ref),
      .local_res_o   (local_res),
      .take_o        (q_take),
      .accept_final_o(q_accept_final),
      .drop_warp_i   (drop_local_warp),
      .drop_rd_i     (drop_rd_q[drop_local_warp][drop_local_slot]),
      .drop_we_i     (drop_we_q[drop_local_warp][drop_local_slot]),
      .drop_class_i  (drop_class_q[drop_local_warp][drop_local_slot]),
      .retire_req_o  (local_q_req),
      .retire_part_o (retire_part),
      .retire_wb_o   (retire_wb),
      .retire_trap_o (retire_trap),
      .local_gnt_i   (local_gnt),
      .dmem          (dmem)
  );

  sct_lsu_retire #(
      .ASLOTS(ASLOTS)
  ) u_retire (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .gen_i(gen_q),
      .init_valid_i(warp_ctl.init_valid),
      .init_warp_i(warp_ctl.init_warp),
      .store_take_i(q_take && (q_dkind_q == DMEM_STORE)),
      .store_take_warp_i(q_inst_q.warp),
      .drop_store_i(drop_store),
      .store_mis_i(store_mis),
      .store_mis_warp_i(c_inst_q.warp),
      .store_mis_lanes_i(c_mis_q),
      .store_busy_o(store_busy),
      .fq_room_o(fq_room),
      .fq_push_i(fq_push),
      .fq_inst_i(c_inst_q),
      .atom_fence_req_i(atom_fence_req),
      .atom_fence_slot_i(atom_fence_slot),
      .atom_fence_gnt_o(atom_fence_gnt),
      .atom_fence_done_o(atom_fence_done),
      .atom_fence_done_slot_o(atom_fence_done_slot),
      .load_valid_i(load_wb_valid),
      .load_part_i(load_wb_part),
      .load_wb_i(load_wb),
      .load_trap_i(load_wb_trap),
      .load_gnt_o(load_wb_gnt),
      .atom_valid_i(atom_wb_valid),
      .atom_part_i(atom_wb_part),
      .atom_wb_i(atom_wb),
      .atom_trap_i(atom_wb_trap),
      .atom_gnt_o(atom_wb_gnt),
      .smem_valid_i(smem_wb_valid),
      .smem_part_i(smem_wb_part),
      .smem_wb_i(smem_wb),
      .smem_trap_i(smem_wb_trap),
      .smem_gnt_o(smem_wb_gnt),
      .local_valid_i(local_q_req || drop_local_valid),
      .local_part_i(retire_part),
      .local_wb_i(retire_wb),
      .local_trap_i(retire_trap),
      .local_gnt_o(local_gnt),
      .dmem(dmem),
      .wb(wb),
      .trap(trap)
  );

endmodule
