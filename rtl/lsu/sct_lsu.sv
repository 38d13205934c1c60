// Load-store unit: address generation, coalescing into line requests, and result return.
module sct_lsu
  import sct_cfg_pkg::*;
  import sct_pkg::*;
  import sct_mem_pkg::*;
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

  typedef enum logic [2:0] {
    OP_GLOAD  = 3'd0,
    OP_GSTORE = 3'd1,
    OP_GATOM  = 3'd2,
    OP_SHARED = 3'd3,
    OP_FENCE  = 3'd4
  } op_class_e;

  typedef enum logic [1:0] {
    Q_LINE   = 2'd0,
    Q_ACCEPT = 2'd1,  // handed to shared memory or the fence queue, or retired
    Q_RETIRE = 2'd2,  // every lane trapped
    Q_BEHIND = 2'd3   // a local step refused behind an older instruction
  } q_kind_e;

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

  logic [LIT_W-1:0] open_lit_q[NUM_WARPS][MEM_SLOTS];
  logic [ASLOT_W-1:0] open_slot_q[NUM_WARPS][MEM_SLOTS];

  logic lit_free;
  logic [LIT_W-1:0] lit_idx;
  logic lit_alloc;
  logic slot_free;
  logic [ASLOT_W-1:0] slot_idx;
  logic slot_alloc;
  logic new_lit;
  logic new_slot;
  logic c_free;
  logic c_done;

  assign new_lit = (addr_class == OP_GLOAD) && !addr_inst_q.replay && (addr_go != '0);
  assign new_slot = (addr_class == OP_GATOM) && !addr_inst_q.replay && (addr_go != '0);
  assign addr_take = addr_valid_q && c_free && (!new_lit || lit_free) && (!new_slot || slot_free);
  assign lit_alloc = addr_take && new_lit;
  assign slot_alloc = addr_take && new_slot;

  // C-TO-Q MOVE
  logic             q_valid_q;
  q_kind_e          q_kind_q;
  logic             q_acc;
  logic             q_ref;
  logic             q_free;
  logic             q_load;
  logic             q_final;
  q_kind_e          q_load_kind;
  lane_mask_t       move_lanes;
  logic       [4:0] lead;
  line_addr_t       lead_line;
  lane_mask_t       line_lanes;
  logic             store_hold;
  logic             store_mis;
  logic             store_first_mis;  // a store whose misaligned lanes are still to be recorded
  logic             lt_free;
  dmem_tag_t        lt_idx;
  logic             smem_free;
  logic             smem_start;
  logic             fq_room;
  logic             fq_push;
  lsu_trap_t        c_trap;
  logic             local_ok;
  logic             q_accept_final;
  mem_seq_t         next_q           [NUM_WARPS];  // oldest unaccepted number per warp
  mem_seq_t         c_next;

  // The warp's store error mask takes a store's misaligned lanes only once the warp's older
  // bursts have their responses, because it follows the responses of one store at a time. A
  // store that is not its warp's oldest is refused before its lanes are recorded, so that an
  // older store replayed later cannot take them.
  assign store_hold = (c_class_q == OP_GSTORE) && (c_mis_q != '0) && (c_rem_q != '0) &&
      store_busy[c_inst_q.warp];
  assign store_first_mis = (c_class_q == OP_GSTORE) && (c_mis_q != '0);
  assign store_mis = q_load && (q_load_kind == Q_LINE) && store_first_mis && (c_rem_q != '0);

  always_comb begin
    lead = '0;
    for (int l = WARP_SIZE - 1; l >= 0; l--) begin
      if (c_rem_q[l]) lead = 5'(l);
    end
    lead_line = c_addr_q[lead][31:LINE_OFF_W];
    for (int l = 0; l < WARP_SIZE; l++) begin
      line_lanes[l] = c_rem_q[l] && (c_addr_q[l][31:LINE_OFF_W] == lead_line);
    end
    if (c_class_q == OP_GATOM) line_lanes = lane_mask_t'(1) << lead;
  end

  always_comb begin
    q_load      = 1'b0;
    q_load_kind = Q_LINE;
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
          q_load_kind = Q_BEHIND;
          move_lanes  = '0;
        end
      end else if (c_local_q) begin
        if (!local_ok) begin
          q_load      = 1'b1;
          q_load_kind = Q_BEHIND;
        end else if (c_class_q == OP_FENCE) begin
          q_load      = fq_room;
          q_load_kind = Q_ACCEPT;
          fq_push     = fq_room;
        end else if ((c_class_q == OP_SHARED) && (c_go_q != '0)) begin
          q_load      = smem_free;
          q_load_kind = Q_ACCEPT;
          smem_start  = smem_free;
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
      c_valid_q <= 1'b0;
      c_local_q <= 1'b0;
      c_mis_q   <= '0;
      c_range_q <= '0;
      c_rem_q   <= '0;
    end else begin
      if (addr_take) begin
        c_valid_q <= 1'b1;
        c_mis_q   <= addr_mis;
        c_range_q <= addr_range;
        c_rem_q   <= ((addr_class == OP_SHARED) || (addr_class == OP_FENCE)) ? '0 : addr_go;
        c_local_q <= (addr_class == OP_SHARED) || (addr_class == OP_FENCE) || (addr_go == '0);
      end else if (c_free) begin
        c_valid_q <= 1'b0;
        c_rem_q   <= '0;
        c_local_q <= 1'b0;
        c_mis_q   <= '0;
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
      c_slot_q  <= addr_inst_q.replay ?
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

  // STORE LINE IMAGE
  logic [ LINE_BITS-1:0] store_data;
  logic [LINE_BYTES-1:0] store_strb;

  always_comb begin
    store_data = '0;
    store_strb = '0;
    for (int l = 0; l < WARP_SIZE; l++) begin
      logic  [3:0] lane_strb;
      word_t       lane_word;
      logic  [4:0] word_idx;

      case (c_size_q)
        SIZE_BYTE: begin
          lane_strb = 4'b0001 << c_addr_q[l][1:0];
          lane_word = {4{c_data_q[l][7:0]}};
        end
        SIZE_HALF: begin
          lane_strb = 4'b0011 << c_addr_q[l][1:0];
          lane_word = {2{c_data_q[l][15:0]}};
        end
        default: begin
          lane_strb = 4'b1111;
          lane_word = c_data_q[l];
        end
      endcase
      word_idx = c_addr_q[l][LINE_OFF_W-1:2];
      // Later lanes overwrite earlier ones, so the highest lane wins a shared byte.
      for (int k = 0; k < WORDS; k++) begin
        for (int j = 0; j < 4; j++) begin
          if (line_lanes[l] && (word_idx == 5'(k)) && lane_strb[j]) begin
            store_data[(k*4+j)*8+:8] = lane_word[j*8+:8];
            store_strb[k*4+j]        = 1'b1;
          end
        end
      end
    end
  end

  // LINE REQUEST STAGE
  logic                        q_valid_d;
  dmem_kind_e                  q_dkind_q;
  // The immediate and group mask are not needed past the check stage.
  /* verilator lint_off UNUSEDSIGNAL */
  lsu_inst_t                   q_inst_q;
  /* verilator lint_on UNUSEDSIGNAL */
  line_addr_t                  q_line_q;
  lane_mask_t                  q_lanes_q;
  dmem_tag_t                   q_tag_q;
  logic       [ LINE_BITS-1:0] q_wdata_q [2];
  logic       [LINE_BYTES-1:0] q_wstrb_q [2];
  logic                        q_wsel_q;  // store data buffer of the staged request
  logic       [           4:0] q_word_q;
  logic       [           4:0] q_lane_q;
  word_t                       q_adata_q;
  logic       [     LIT_W-1:0] q_lit_q;
  logic       [   ASLOT_W-1:0] q_slot_q;
  cause_e                      q_cause_q;
  logic                        q_retire_gnt;
  logic                        local_q_req;
  logic                        local_gnt;
  logic                        q_adv;
  logic                        q_line_req;
  logic                        q_order_ok;
  logic                        q_order_go;
  logic                        q_line_go;
  logic                        q_behind;
  logic                        q_wt_wait;  // a store behind the write tracker's waiters
  logic                        q_take;

  // ORDER AT THE LOCAL STEPS
  // A local step is an acceptance, so it is taken only by the warp's oldest instruction. The
  // acceptance of this cycle counts, so an instruction right behind another loses no cycle.
  assign c_next = next_q[c_inst_q.warp] +
      mem_seq_t'(q_accept_final && (q_inst_q.warp == c_inst_q.warp));
  assign local_ok = (c_inst_q.seq == c_next);

  // ORDER AT THE L1D
  // Only the warp's oldest unaccepted instruction reaches the L1D. A later one is refused here,
  // because an older refusal is known only once the L1D has decided it.
  assign q_line_req = q_valid_q && (q_kind_q == Q_LINE);
  assign q_order_ok = (q_inst_q.seq == next_q[q_inst_q.warp]);
  assign q_order_go = q_line_req && q_order_ok;
  assign q_line_go = q_order_go && !q_wt_wait;
  assign q_behind = (q_line_req && !q_order_ok) || (q_valid_q && (q_kind_q == Q_BEHIND));
  assign q_adv = q_valid_q && ((q_kind_q == Q_LINE) ? (!q_line_go || dmem.req_ready) :
      (q_kind_q != Q_RETIRE));
  assign q_ref = q_behind || q_wt_wait || (q_line_go && dmem.req_ready && dmem.req_refuse);
  assign q_take = q_line_go && dmem.req_ready && !dmem.req_refuse;
  assign q_acc = q_adv && !q_ref;
  assign q_accept_final = q_acc && q_final_q;
  assign q_free = !q_valid_q || q_acc;
  assign q_valid_d = q_load || (q_valid_q && !q_adv);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      q_valid_q <= 1'b0;
      q_kind_q  <= Q_LINE;
      q_final_q <= 1'b0;
    end else begin
      q_valid_q <= q_valid_d;
      if (q_load) begin
        q_kind_q  <= q_load_kind;
        q_final_q <= q_final;
      end else if (q_retire_gnt) begin
        // A retirement is accepted in the cycle after its final writeback is granted, so the
        // acceptance and the staging register's loads do not wait on the writeback arbitration.
        q_kind_q <= Q_ACCEPT;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (q_load) begin
      case (c_class_q)
        OP_GLOAD:  q_dkind_q <= DMEM_LOAD;
        OP_GSTORE: q_dkind_q <= DMEM_STORE;
        default:   q_dkind_q <= DMEM_ATOMIC;
      endcase
      q_inst_q  <= c_inst_q;
      q_line_q  <= lead_line;
      // A retirement carries the failed lanes instead.
      // A retirement carries the failed lanes, a refused local step every lane.
      q_lanes_q <= (q_load_kind == Q_RETIRE) ? c_trap.mask :
          (q_load_kind == Q_BEHIND) ? c_inst_q.mask : move_lanes;
      q_cause_q <= c_trap.cause;
      q_tag_q   <= (c_class_q == OP_GATOM) ? dmem_tag_t'(c_slot_q) : lt_idx;
      q_word_q  <= c_addr_q[lead][LINE_OFF_W-1:2];
      q_lane_q  <= lead;
      q_adata_q <= (c_inst_q.mem.kind == MEM_LR) ? '0 : c_data_q[lead];
      q_lit_q   <= c_lit_q;
      q_slot_q  <= c_slot_q;
    end
  end

  // STORE DATA BUFFERS
  // The line image is written to the buffer that the staged request does not use, in every
  // cycle in which the check stage holds a store, and the staging register takes that buffer
  // when it loads the store. The wide write then does not wait for the L1D's decision.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) q_wsel_q <= 1'b0;
    else if (q_load && (c_class_q == OP_GSTORE)) q_wsel_q <= !q_wsel_q;
  end

  always_ff @(posedge clk_i) begin
    if (c_valid_q && (c_class_q == OP_GSTORE)) begin
      q_wdata_q[!q_wsel_q] <= store_data;
      q_wstrb_q[!q_wsel_q] <= store_strb;
    end
  end

  assign dmem.req_valid = q_line_go;
  assign dmem.req_kind = q_dkind_q;
  assign dmem.req_warp = q_inst_q.warp;
  assign dmem.req_line = q_line_q;
  assign dmem.req_lanes = q_lanes_q;
  assign dmem.req_tag = q_tag_q;
  assign dmem.req_last = q_final_q;
  assign dmem.req_gen = gen_q[q_inst_q.warp];
  assign dmem.req_pc = q_inst_q.pc;
  assign dmem.req_wdata = q_wdata_q[q_wsel_q];
  assign dmem.req_wstrb = q_wstrb_q[q_wsel_q];
  assign dmem.req_word = q_word_q;
  assign dmem.req_lane = q_lane_q;
  assign dmem.req_adata = q_adata_q;

  always_comb begin
    case (q_inst_q.mem.kind)
      MEM_LR:  dmem.req_amo = AMO_LR;
      MEM_SC:  dmem.req_amo = AMO_SC;
      default: dmem.req_amo = q_inst_q.mem.amo;
    endcase
  end

  // EVENTS
  wait_res_e refuse_res;
  wait_res_e res_now;  // resource of a refusal other than behind

  assign res_now = q_wt_wait ? WAIT_WTRACK : dmem.req_res;
  assign refuse_res = q_behind ? WAIT_BEHIND : res_now;

  // WAKE-UP
  // Only the oldest instruction of a warp waits on an L1D resource, so there is one waiter per
  // warp. Each cycle the oldest waiters on a resource are woken, as many as the L1D freed
  // entries of it and the woken replays gave back, and a refusal of this cycle takes part as
  // the youngest waiter. A waiter dropped in this cycle takes no wake.
  localparam int unsigned RANK_W = $clog2(NUM_WARPS + 1);

  logic                                  res_ref;
  logic       [NUM_WARPS-1:0]            wait_q;
  logic       [NUM_WARPS-1:0]            waiting;
  logic       [   WAKE_W-1:0]            freed        [NUM_WAIT_RES];
  logic       [   WAKE_W-1:0]            returned_q   [NUM_WAIT_RES];
  wait_res_e                             wait_res_q   [NUM_WARPS];
  logic       [NUM_WARPS-1:0][NUM_WARPS-1:0] wait_older;
  logic       [NUM_WARPS-1:0]            woken;
  logic                                  arrive_woken;
  logic       [NUM_WAIT_RES-1:0]         arrive_woken_of;  // a refusal for each resource
  logic       [NUM_WARPS-1:0]            wake_q;
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [NUM_WARPS-1:0]            wait_grant;  // the order alone is used
  /* verilator lint_on UNUSEDSIGNAL */

  assign res_ref = q_ref && !q_behind;

  sct_sched_age #(
      .SLOTS(NUM_WARPS)
  ) u_wait_age (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .young_valid_i(res_ref),
      .young_slot_i (q_inst_q.warp),
      .request_i    ('0),
      .grant_o      (wait_grant),
      .older_o      (wait_older)
  );

  function automatic logic [WAKE_W-1:0] freed_of(input wait_res_e res,
                                                 input logic [WAKE_W-1:0] count[NUM_WAIT_RES]);
    return (32'(res) < NUM_WAIT_RES) ? count[res] : '0;
  endfunction

  assign waiting = wait_q & ~drop_warp;

  always_comb begin
    for (int r = 0; r < NUM_WAIT_RES; r++) freed[r] = dmem.wake_count[r] + returned_q[r];
  end

  for (genvar w = 0; w < NUM_WARPS; w++) begin : g_wait
    logic [RANK_W-1:0] rank;

    always_comb begin
      rank = '0;
      for (int v = 0; v < NUM_WARPS; v++) begin
        rank = rank + RANK_W'(waiting[v] && (wait_res_q[v] == wait_res_q[w]) && wait_older[w][v]);
      end
    end

    assign woken[w] = waiting[w] && (WAKE_W'(rank) < freed_of(wait_res_q[w], freed));
  end

  // The waiters are counted for every resource ahead of the L1D's decision, which then only
  // selects the resource of its refusal.
  always_comb begin
    for (int r = 0; r < NUM_WAIT_RES; r++) begin
      logic [RANK_W-1:0] count;
      count = '0;
      for (int v = 0; v < NUM_WARPS; v++) begin
        count = count + RANK_W'(waiting[v] && (wait_res_q[v] == wait_res_e'(r)));
      end
      arrive_woken_of[r] = WAKE_W'(count) < freed[r];
    end
    arrive_woken = 1'b0;
    for (int r = 0; r < NUM_WAIT_RES; r++) begin
      if (res_now == wait_res_e'(r)) arrive_woken = arrive_woken_of[r];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wait_q <= '0;
      wake_q <= '0;
    end else begin
      wait_q <= wait_q & ~woken & ~drop_warp;
      wake_q <= woken;
      if (res_ref) begin
        wait_q[q_inst_q.warp] <= !arrive_woken;
        wake_q[q_inst_q.warp] <= arrive_woken;
      end
      if (warp_ctl.init_valid) begin
        wait_q[warp_ctl.init_warp] <= 1'b0;
        wake_q[warp_ctl.init_warp] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (res_ref) wait_res_q[q_inst_q.warp] <= res_now;
  end

  // WAKES GIVEN BACK
  // A woken replay that is dropped, or whose request is decided without taking an entry of the
  // resource it was woken for, gives its wake back to the next waiter. Without this an abort,
  // or a refusal for another reason, would leave the other waiters with no free to wake them.
  logic     [NUM_WARPS-1:0] woke_q;
  wait_res_e                woke_res_q   [NUM_WARPS];
  mem_seq_t                 woke_seq_q   [NUM_WARPS];
  logic     [NUM_WARPS-1:0] woke_set;
  logic     [NUM_WARPS-1:0] woke_end;
  logic     [NUM_WARPS-1:0] give_back;
  logic                     req_took;

  always_comb begin
    case (woke_res_q[q_inst_q.warp])
      WAIT_MSHR:   req_took = !dmem.req_refuse && dmem.req_alloc;
      WAIT_WTRACK: req_took = !q_wt_wait && !dmem.req_refuse && (q_dkind_q == DMEM_STORE);
      default:     req_took = 1'b1;
    endcase
  end

  always_comb begin
    for (int w = 0; w < NUM_WARPS; w++) begin
      logic decided;
      decided = ((q_line_go && dmem.req_ready) || q_wt_wait) &&
          (q_inst_q.warp == warp_id_t'(w)) && (q_inst_q.seq == woke_seq_q[w]);
      woke_set[w]  = woken[w] && !drop_warp[w];
      woke_end[w]  = woke_q[w] && (decided || drop_entry[w][mem_slot_of(woke_seq_q[w])]);
      give_back[w] = woke_end[w] && !(decided && req_took);
    end
    if (res_ref && arrive_woken) woke_set[q_inst_q.warp] = 1'b1;
    if (warp_ctl.init_valid) begin
      woke_set[warp_ctl.init_warp]  = 1'b0;
      woke_end[warp_ctl.init_warp]  = woke_q[warp_ctl.init_warp];
      give_back[warp_ctl.init_warp] = 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      woke_q <= '0;
      for (int r = 0; r < NUM_WAIT_RES; r++) returned_q[r] <= '0;
    end else begin
      woke_q <= (woke_q & ~woke_end) | woke_set;
      for (int r = 0; r < NUM_WAIT_RES; r++) begin
        logic [WAKE_W-1:0] count;
        count = '0;
        for (int w = 0; w < NUM_WARPS; w++) begin
          count = count + WAKE_W'(give_back[w] && (woke_res_q[w] == wait_res_e'(r)));
        end
        returned_q[r] <= count;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int w = 0; w < NUM_WARPS; w++) begin
      if (woke_set[w]) begin
        woke_res_q[w] <= (res_ref && (q_inst_q.warp == warp_id_t'(w))) ? res_now : wait_res_q[w];
        woke_seq_q[w] <= next_q[w];
      end
    end
  end

  // WRITE TRACKER ORDER
  // A store line waits behind every other warp that waits on the tracker or holds a wake of it,
  // so a fresh store cannot take the entry that woke a waiter. The woken line itself goes on,
  // and so does a fresh line while an entry that freed with no waiter left to wake is unused.
  localparam int unsigned CREDIT_W = WAKE_W + 1;

  logic [NUM_WARPS-1:0] wt_claim;
  logic                 q_wt_holder;
  logic                 wt_others;
  logic [   RANK_W-1:0] wt_woken;
  logic                 wt_fresh_take;
  logic [ CREDIT_W-1:0] wt_credit_q;  // entries freed that woke no waiter

  for (genvar w = 0; w < NUM_WARPS; w++) begin : g_wt_claim
    assign wt_claim[w] = (wait_q[w] && (wait_res_q[w] == WAIT_WTRACK)) ||
        (woke_q[w] && (woke_res_q[w] == WAIT_WTRACK));
  end

  assign q_wt_holder = woke_q[q_inst_q.warp] && (woke_res_q[q_inst_q.warp] == WAIT_WTRACK) &&
      (q_inst_q.seq == woke_seq_q[q_inst_q.warp]);
  assign wt_others = |(wt_claim & ~(NUM_WARPS'(1) << q_inst_q.warp));
  assign q_wt_wait = q_order_go && (q_dkind_q == DMEM_STORE) && !q_wt_holder && wt_others &&
      (wt_credit_q == '0);
  assign wt_fresh_take = q_take && (q_dkind_q == DMEM_STORE) && !q_wt_holder && wt_others;

  always_comb begin
    wt_woken = '0;
    for (int w = 0; w < NUM_WARPS; w++) begin
      wt_woken = wt_woken + RANK_W'(woken[w] && (wait_res_q[w] == WAIT_WTRACK));
    end
    if (res_ref && arrive_woken && (res_now == WAIT_WTRACK)) wt_woken = wt_woken + 1'b1;
  end

  // The count starts at zero with the first waiter, which the L1D refused for a full tracker.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) wt_credit_q <= '0;
    else if ((wt_claim == '0) && !(res_ref && (res_now == WAIT_WTRACK))) wt_credit_q <= '0;
    else
      wt_credit_q <= wt_credit_q + CREDIT_W'(freed[WAIT_WTRACK]) - CREDIT_W'(wt_woken) -
          CREDIT_W'(wt_fresh_take);
  end

  // HELD ALLOCATIONS
  // A woken miss waiter holds an allocation until its replay's request is decided, so a fresh
  // miss cannot take the entry that woke it. The L1D counts the entries freed in the previous
  // cycle as held too, because they are handed out only now.
  logic     [NUM_WARPS-1:0] hold_q;
  mem_seq_t                 hold_seq_q   [NUM_WARPS];
  logic     [NUM_WARPS-1:0] hold_wake;    // woken for a freed unit
  logic     [NUM_WARPS-1:0] hold_drop;    // dropped or launched
  logic                     hold_arrive;  // a refusal woken in its own cycle
  logic                     hold_decided;  // the held request is decided
  logic     [NUM_WARPS-1:0] hold_set;
  logic     [NUM_WARPS-1:0] hold_end;
  logic     [ HELD_W-1:0]   held_count_q;
  logic     [ HELD_W-1:0]   held_base;

  always_comb begin
    for (int w = 0; w < NUM_WARPS; w++) begin
      hold_wake[w] = woken[w] && (wait_res_q[w] == WAIT_MSHR) && !drop_warp[w];
      hold_drop[w] = hold_q[w] && drop_warp[w];
    end
    if (warp_ctl.init_valid) begin
      hold_wake[warp_ctl.init_warp] = 1'b0;
      hold_drop[warp_ctl.init_warp] = hold_q[warp_ctl.init_warp];
    end
  end

  assign hold_decided = q_line_go && dmem.req_ready && hold_q[q_inst_q.warp] &&
      (q_inst_q.seq == hold_seq_q[q_inst_q.warp]) && !hold_drop[q_inst_q.warp];
  assign hold_arrive = res_ref && arrive_woken && (res_now == WAIT_MSHR) &&
      !hold_wake[q_inst_q.warp] &&
      !(warp_ctl.init_valid && (warp_ctl.init_warp == q_inst_q.warp));

  always_comb begin
    hold_set = hold_wake;
    hold_end = hold_drop;
    if (hold_arrive) hold_set[q_inst_q.warp] = 1'b1;
    if (hold_decided) hold_end[q_inst_q.warp] = 1'b1;
  end

  // Only the request in the staging register can start or end a hold on the L1D's decision of
  // this cycle. The count is summed without it, and the decision selects one step up or down.
  assign held_base = held_count_q - HELD_W'($countones(hold_drop)) +
      HELD_W'($countones(hold_wake));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      hold_q       <= '0;
      held_count_q <= '0;
    end else begin
      hold_q <= (hold_q & ~hold_end) | hold_set;
      if (hold_arrive && !hold_decided) held_count_q <= held_base + HELD_W'(1);
      else if (hold_decided && !hold_arrive) held_count_q <= held_base - HELD_W'(1);
      else held_count_q <= held_base;
    end
  end

  // A waiter's number is that of its warp's oldest instruction.
  always_ff @(posedge clk_i) begin
    for (int w = 0; w < NUM_WARPS; w++) begin
      if (hold_set[w]) hold_seq_q[w] <= next_q[w];
    end
  end

  assign dmem.req_held   = hold_q[q_inst_q.warp] && (q_inst_q.seq == hold_seq_q[q_inst_q.warp]);
  // An allocation given back stays reserved until the next waiter holds it.
  assign dmem.held_count = held_count_q + HELD_W'(returned_q[WAIT_MSHR]);

  // OLDEST UNACCEPTED NUMBER
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int w = 0; w < NUM_WARPS; w++) next_q[w] <= '0;
    end else begin
      if (q_accept_final) next_q[q_inst_q.warp] <= next_q[q_inst_q.warp] + 1'b1;
      if (warp_ctl.init_valid) next_q[warp_ctl.init_warp] <= '0;
    end
  end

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
  // give its load entry, atomic slot or store. A local step refused behind recorded nothing, so
  // a dropped one is retired here through the local port.
  logic          [MEM_SLOTS-1:0] recheck_q   [NUM_WARPS];  // refused at a local step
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
      recheck_q[q_inst_q.warp][mem_slot_of(q_inst_q.seq)] <= (q_kind_q == Q_BEHIND);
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

  assign chk_recheck = recheck_q[addr_inst_q.warp][mem_slot_of(addr_inst_q.seq)];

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
      .slot_free_o(slot_free),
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

  // Q_RETIRE writeback of an instruction whose lanes all trapped, or a dropped local step
  lsu_wb_t         retire_wb;
  lsu_trap_t       retire_trap;
  logic [PART_W-1:0] retire_part;

  assign local_q_req = q_valid_q && (q_kind_q == Q_RETIRE);
  assign q_retire_gnt = local_q_req && local_gnt;

  always_comb begin
    retire_wb         = '0;
    retire_wb.last    = 1'b1;
    retire_trap       = '0;
    if (local_q_req) begin
      retire_part       = q_inst_q.part;
      retire_wb.warp    = q_inst_q.lwarp;
      retire_wb.rd      = q_inst_q.rd;
      retire_wb.rd_we   = q_inst_q.rd_we && (mem_class(q_inst_q.mem.kind) != RETIRE_STORE);
      retire_wb.rclass  = mem_class(q_inst_q.mem.kind);
      retire_trap.warp  = q_inst_q.warp;
      retire_trap.mask  = q_lanes_q;
      retire_trap.pc    = q_inst_q.pc;
      retire_trap.cause = q_cause_q;
    end else begin
      retire_part       = part_of(drop_local_warp);
      retire_wb.warp    = local_of(drop_local_warp);
      retire_wb.rd      = drop_rd_q[drop_local_warp][drop_local_slot];
      retire_wb.rd_we   = drop_we_q[drop_local_warp][drop_local_slot];
      retire_wb.rclass  = drop_class_q[drop_local_warp][drop_local_slot];
    end
  end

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
