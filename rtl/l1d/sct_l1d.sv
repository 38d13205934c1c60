// Non-blocking write-through L1 data cache with the AXI master and the atomic port.
module sct_l1d
  import sct_cfg_pkg::*;
  import sct_pkg::*;
  import sct_mem_pkg::*;
#(
    parameter int unsigned CACHE_BYTES = L1D_BYTES,
    parameter int unsigned WAYS = 4,
    parameter int unsigned WTRACK_ENTRIES = 48,
    parameter int unsigned ATOMQ_ENTRIES = 16
) (
    input logic clk_i,
    input logic rst_ni,
    sct_dmem_if.l1d dmem,
    sct_refill_if.l1d refill,
    sct_axi_if.master axi,
    sct_atom_if.master atom,
    sct_perf_mem_if.l1d perf
);

  localparam int unsigned FRAMES = CACHE_BYTES / LINE_BYTES;
  localparam int unsigned SETS = FRAMES / WAYS;
  localparam int unsigned SET_W = $clog2(SETS);
  localparam int unsigned WAY_W = $clog2(WAYS);
  localparam int unsigned FRAME_W = $clog2(FRAMES);
  localparam int unsigned TAG_BITS = LINE_W - SET_W;

  typedef logic [SET_W-1:0] set_t;
  typedef logic [TAG_BITS-1:0] tag_t;
  typedef logic [WAY_W-1:0] way_t;

  // Ports accept nothing until the first cycle after reset.
  logic active_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) active_q <= 1'b0;
    else active_q <= 1'b1;
  end

  // TAGS
  logic [WAYS-1:0] valid_q [SETS];
  way_t            victim_q[SETS];

  set_t            req_set;
  tag_t            req_tag;
  logic [WAYS-1:0] way_hit;
  logic            hit;
  way_t            hit_way;

  assign req_set = dmem.req_line[SET_W-1:0];
  assign req_tag = dmem.req_line[LINE_W-1:SET_W];

  always_comb begin
    hit_way = '0;
    for (int w = 0; w < WAYS; w++) begin
      if (way_hit[w]) hit_way = way_t'(w);
    end
    hit = |way_hit;
  end

  // UNITS
  logic                       miss_line_busy;
  logic                       miss_ok;
  logic                       miss_take;
  line_addr_t                 hold_line;
  logic                       wr_hit;
  logic       [          7:0] wr_alloc_count;
  logic       [          7:0] wr_done_count;
  logic                       at_hit;
  logic       [          7:0] at_alloc_count;
  logic       [          7:0] at_done_count;
  logic                       fence_start;
  logic                       fence_stale;
  logic                       fence_misses_done;
  logic                       install_valid;
  line_addr_t                 install_line;
  logic       [LINE_BITS-1:0] install_data;
  logic                       ans_valid;
  logic                       ans_ready;
  dmem_tag_t                  ans_tag;
  logic       [LINE_BITS-1:0] ans_data;
  logic       [    BEATS-1:0] ans_err;
  logic                       unit_freed;
  logic                       slot_freed;
  logic                       wt_alloc;
  logic [$clog2(WTRACK_ENTRIES):0] wt_free;
  logic                       wt_ok;
  logic                       wt_room;
  logic                       wt_freed;
  logic                       aq_alloc;
  logic [$clog2(ATOMQ_ENTRIES):0] aq_free;
  logic                       aq_ok;
  logic                       aq_freed;
  logic                       aq_sent;

  // Allocations held for woken replays, and those freed in the previous cycle, which the LSU
  // hands to waiters in this one.
  logic              miss_merge;
  logic [HELD_W:0]   reserved;

  assign reserved = (HELD_W + 1)'(dmem.held_count) + (HELD_W + 1)'(dmem.wake_count[WAIT_MSHR]);

  // Tracker entries are kept for woken stores in the same way.
  logic [HELD_W:0] wt_reserved;

  assign wt_reserved = (HELD_W + 1)'(dmem.wt_held_count) +
      (HELD_W + 1)'(dmem.wake_count[WAIT_WTRACK]);
  assign wt_ok = dmem.req_wt_held ? (wt_free != '0) : (32'(wt_free) > 32'(wt_reserved));

  // Atomic queue entries are kept for woken atomic lanes the same way.
  logic [HELD_W:0] port_reserved;

  assign port_reserved = (HELD_W + 1)'(dmem.port_held_count) +
      (HELD_W + 1)'(dmem.wake_count[WAIT_PORT]);
  assign aq_ok = dmem.req_port_held ? (aq_free != '0) : (32'(aq_free) > 32'(port_reserved));

  sct_l1d_miss u_miss (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .active_i           (active_q),
      .req_line_i         (dmem.req_line),
      .line_busy_o        (miss_line_busy),
      .miss_ok_o          (miss_ok),
      .held_i             (dmem.req_held),
      .merge_o            (miss_merge),
      .reserved_i         (reserved),
      .miss_i             (miss_take),
      .miss_tag_i         (dmem.req_tag),
      .hold_line_o        (hold_line),
      .wr_hit_i           (wr_hit),
      .wr_alloc_count_i   (wr_alloc_count),
      .wr_done_count_i    (wr_done_count),
      .at_hit_i           (at_hit),
      .at_alloc_count_i   (at_alloc_count),
      .at_done_count_i    (at_done_count),
      .fence_start_i      (fence_start),
      .fence_stale_i      (fence_stale),
      .fence_misses_done_o(fence_misses_done),
      .install_valid_o    (install_valid),
      .install_line_o     (install_line),
      .install_data_o     (install_data),
      .ans_valid_o        (ans_valid),
      .ans_ready_i        (ans_ready),
      .ans_tag_o          (ans_tag),
      .ans_data_o         (ans_data),
      .ans_err_o          (ans_err),
      .unit_freed_o       (unit_freed),
      .slot_freed_o       (slot_freed),
      .refill             (refill),
      .axi                (axi)
  );

  sct_l1d_write #(
      .ENTRIES(WTRACK_ENTRIES)
  ) u_write (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .alloc_i      (wt_alloc),
      .alloc_line_i (dmem.req_line),
      .alloc_wdata_i(dmem.req_wdata),
      .alloc_wstrb_i(dmem.req_wstrb),
      .alloc_warp_i (dmem.req_warp),
      .alloc_lanes_i(dmem.req_lanes),
      .alloc_last_i (dmem.req_last),
      .alloc_gen_i  (dmem.req_gen),
      .alloc_pc_i   (dmem.req_pc),
      .free_o       (wt_free),
      .wbuf_room_o  (wt_room),
      .lookup_line_i(hold_line),
      .lookup_hit_o (wr_hit),
      .alloc_count_o(wr_alloc_count),
      .done_count_o (wr_done_count),
      .st_valid_o   (dmem.st_valid),
      .st_ready_i   (dmem.st_ready),
      .st_warp_o    (dmem.st_warp),
      .st_lanes_o   (dmem.st_lanes),
      .st_err_o     (dmem.st_err),
      .st_last_o    (dmem.st_last),
      .st_gen_o     (dmem.st_gen),
      .st_pc_o      (dmem.st_pc),
      .freed_o      (wt_freed),
      .active_i     (active_q),
      .axi          (axi)
  );

  sct_l1d_atom #(
      .ENTRIES(ATOMQ_ENTRIES)
  ) u_atom (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .active_i     (active_q),
      .alloc_i      (aq_alloc),
      .alloc_line_i (dmem.req_line),
      .alloc_word_i (dmem.req_word),
      .alloc_op_i   (dmem.req_amo),
      .alloc_data_i (dmem.req_adata),
      .alloc_warp_i (dmem.req_warp),
      .alloc_lane_i (dmem.req_lane),
      .alloc_tag_i  (dmem.req_tag),
      .free_o       (aq_free),
      .lookup_line_i(hold_line),
      .lookup_hit_o (at_hit),
      .alloc_count_o(at_alloc_count),
      .done_count_o (at_done_count),
      .at_valid_o   (dmem.at_valid),
      .at_tag_o     (dmem.at_tag),
      .at_lane_o    (dmem.at_lane),
      .at_data_o    (dmem.at_data),
      .at_err_o     (dmem.at_err),
      .freed_o      (aq_freed),
      .sent_o       (aq_sent),
      .atom         (atom)
  );

  // DATA ARRAY AND LOAD OUTPUT
  // The queue takes a push only when it has room without the pop of the same cycle, so the
  // hit and answer decisions do not wait for the LSU's ready. The third entry keeps back-to-back
  // hits at one a cycle.
  localparam int unsigned OUT_DEPTH = 3;
  localparam int unsigned OUT_W = 2;

  logic      [ LINE_BITS-1:0] out_data_q                                       [OUT_DEPTH];
  dmem_tag_t                  out_tag_q                                        [OUT_DEPTH];
  logic      [     BEATS-1:0] out_err_q                                        [OUT_DEPTH];
  logic      [     OUT_W-1:0] out_head_q;
  logic      [     OUT_W-1:0] out_tail_q;
  logic      [     OUT_W-1:0] out_count_q;
  logic                       landing_q;  // a hit read returns data this cycle
  dmem_tag_t                  landing_tag_q;
  logic                       out_pop;
  logic                       out_push;
  logic                       read_ok;

  logic      [   FRAME_W-1:0] install_frame;
  way_t                       install_way;
  set_t                       install_set;
  logic      [     BEATS-1:0] data_ce;
  logic      [AXI_DATA_W-1:0] data_rdata                                       [    BEATS];
  logic      [ LINE_BITS-1:0] data_line;
  logic                       hit_read;

  assign out_pop = dmem.ld_valid && dmem.ld_ready;
  assign ans_ready = !landing_q && (out_count_q < OUT_W'(OUT_DEPTH));
  assign out_push = landing_q || (ans_valid && ans_ready);

  // A hit reads only when its data will find room in the output queue next cycle.
  assign read_ok = !install_valid &&
      (({1'b0, out_count_q} + (OUT_W + 1)'(out_push)) < (OUT_W + 1)'(OUT_DEPTH));

  assign install_set = install_line[SET_W-1:0];

  always_comb begin
    install_way = victim_q[install_set];
    for (int w = WAYS - 1; w >= 0; w--) begin
      if (!valid_q[install_set][w]) install_way = way_t'(w);
    end
  end

  assign install_frame = {install_set, install_way};

  for (genvar b = 0; b < BEATS; b++) begin : g_data
    assign data_ce[b] = install_valid || hit_read;

    sct_ram_sp #(
        .DEPTH(FRAMES),
        .WIDTH(AXI_DATA_W)
    ) u_data_ram (
        .clk_i  (clk_i),
        .ce_i   (data_ce[b]),
        .we_i   (install_valid),
        .addr_i (install_valid ? install_frame : {req_set, hit_way}),
        .wdata_i(install_data[b*AXI_DATA_W+:AXI_DATA_W]),
        .rdata_o(data_rdata[b])
    );

    assign data_line[b*AXI_DATA_W+:AXI_DATA_W] = data_rdata[b];
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      landing_q   <= 1'b0;
      out_head_q  <= '0;
      out_tail_q  <= '0;
      out_count_q <= '0;
    end else begin
      landing_q <= hit_read;
      if (out_push)
        out_tail_q <= (out_tail_q == OUT_W'(OUT_DEPTH - 1)) ? OUT_W'(0) : out_tail_q + OUT_W'(1);
      if (out_pop)
        out_head_q <= (out_head_q == OUT_W'(OUT_DEPTH - 1)) ? OUT_W'(0) : out_head_q + OUT_W'(1);
      out_count_q <= out_count_q + OUT_W'(out_push) - OUT_W'(out_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (hit_read) landing_tag_q <= dmem.req_tag;
    if (out_push) begin
      out_data_q[out_tail_q] <= landing_q ? data_line : ans_data;
      out_tag_q[out_tail_q]  <= landing_q ? landing_tag_q : ans_tag;
      out_err_q[out_tail_q]  <= landing_q ? '0 : ans_err;
    end
  end

  assign dmem.ld_valid = (out_count_q != '0);
  assign dmem.ld_tag   = (out_head_q < OUT_W'(OUT_DEPTH)) ? out_tag_q[out_head_q] : '0;
  assign dmem.ld_data  = (out_head_q < OUT_W'(OUT_DEPTH)) ? out_data_q[out_head_q] : '0;
  assign dmem.ld_err   = (out_head_q < OUT_W'(OUT_DEPTH)) ? out_err_q[out_head_q] : '0;

  // REQUEST DECISION
  logic is_load;
  logic is_store;
  logic is_atomic;
  logic req_take;
  logic evict;

  assign is_load   = dmem.req_valid && (dmem.req_kind == DMEM_LOAD);
  assign is_store  = dmem.req_valid && (dmem.req_kind == DMEM_STORE);
  assign is_atomic = dmem.req_valid && (dmem.req_kind == DMEM_ATOMIC);

  // LINE HOLDS
  // A store or atomic refused for order keeps new misses off its line until a store or atomic
  // of its warp is accepted or the warp drops, so later loads cannot refuse it again and again.
  // Only a warp's oldest instruction reaches the L1D, so one line per warp is enough.
  logic       [NUM_WARPS-1:0] order_hold_q;
  line_addr_t                 order_line_q     [NUM_WARPS];
  logic                       order_held;  // the request line is held
  logic                       order_set;
  logic                       order_clear;
  logic                       order_released;

  always_comb begin
    order_held = 1'b0;
    for (int w = 0; w < NUM_WARPS; w++) begin
      if (order_hold_q[w] && (order_line_q[w] == dmem.req_line)) order_held = 1'b1;
    end
  end

  assign order_set = (is_store || is_atomic) && dmem.req_ready && dmem.req_refuse &&
      (dmem.req_res == WAIT_ORDER);
  assign order_clear = (is_store || is_atomic) && req_take && order_hold_q[dmem.req_warp];
  assign order_released = order_clear || ((order_hold_q & dmem.order_drop) != '0);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      order_hold_q <= '0;
    end else begin
      order_hold_q <= order_hold_q & ~dmem.order_drop;
      if (order_clear) order_hold_q[dmem.req_warp] <= 1'b0;
      if (order_set) order_hold_q[dmem.req_warp] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (order_set) order_line_q[dmem.req_warp] <= dmem.req_line;
  end

  always_comb begin
    dmem.req_ready  = 1'b0;
    dmem.req_refuse = 1'b0;
    dmem.req_res    = WAIT_MSHR;
    hit_read        = 1'b0;
    miss_take       = 1'b0;
    wt_alloc        = 1'b0;
    aq_alloc        = 1'b0;
    if (!active_q) begin
      dmem.req_ready = 1'b0;
    end else if (is_load) begin
      if (hit) begin
        dmem.req_ready = read_ok;
        hit_read       = read_ok;
      end else if (order_held && !miss_merge) begin
        dmem.req_ready  = 1'b1;
        dmem.req_refuse = 1'b1;
        dmem.req_res    = WAIT_ORDER;
      end else if (miss_ok) begin
        dmem.req_ready = 1'b1;
        miss_take      = 1'b1;
      end else begin
        dmem.req_ready  = 1'b1;
        dmem.req_refuse = 1'b1;
        dmem.req_res    = WAIT_MSHR;
      end
    end else if (is_store || is_atomic) begin
      if (miss_line_busy) begin
        dmem.req_ready  = 1'b1;
        dmem.req_refuse = 1'b1;
        dmem.req_res    = WAIT_ORDER;
      end else if (is_store && !wt_ok) begin
        dmem.req_ready  = 1'b1;
        dmem.req_refuse = 1'b1;
        dmem.req_res    = WAIT_WTRACK;
      end else if (is_store) begin
        dmem.req_ready = wt_room;
        wt_alloc       = wt_room;
      end else if (aq_ok) begin
        dmem.req_ready = 1'b1;
        aq_alloc       = 1'b1;
      end else begin
        dmem.req_ready  = 1'b1;
        dmem.req_refuse = 1'b1;
        dmem.req_res    = WAIT_PORT;
      end
    end
  end

  assign req_take = dmem.req_valid && dmem.req_ready && !dmem.req_refuse;
  assign dmem.req_alloc = miss_take && !miss_merge;
  assign evict = wt_alloc || aq_alloc;

  // FENCE
  typedef enum logic [1:0] {
    FENCE_IDLE = 2'd0,
    FENCE_WAIT = 2'd1,
    FENCE_DONE = 2'd2
  } fence_state_e;

  fence_state_e       fence_state_q;
  logic         [7:0] fence_wr_q;
  logic         [7:0] fence_at_q;
  logic               fence_ready_wait;
  logic               fence_wr_ok;
  logic               fence_at_ok;
  logic               fence_wr_ok_q;
  logic               fence_at_ok_q;

  assign dmem.fence_ready = active_q && (fence_state_q == FENCE_IDLE);
  assign fence_start = dmem.fence_valid && dmem.fence_ready;
  // The done counts step by one, so each meets its target once and the match is kept.
  assign fence_wr_ok = fence_wr_ok_q || (wr_done_count == fence_wr_q);
  assign fence_at_ok = fence_at_ok_q || (at_done_count == fence_at_q);
  assign fence_ready_wait = (fence_state_q == FENCE_WAIT) && fence_misses_done && fence_wr_ok &&
      fence_at_ok;
  assign fence_stale = fence_ready_wait;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fence_state_q   <= FENCE_IDLE;
      fence_wr_q      <= '0;
      fence_at_q      <= '0;
      fence_wr_ok_q   <= 1'b0;
      fence_at_ok_q   <= 1'b0;
      dmem.fence_done <= 1'b0;
    end else begin
      dmem.fence_done <= fence_ready_wait;
      fence_wr_ok_q   <= (fence_state_q == FENCE_WAIT) && fence_wr_ok && !fence_ready_wait;
      fence_at_ok_q   <= (fence_state_q == FENCE_WAIT) && fence_at_ok && !fence_ready_wait;
      case (fence_state_q)
        FENCE_IDLE: begin
          if (fence_start) begin
            fence_state_q <= FENCE_WAIT;
            fence_wr_q    <= wr_alloc_count;
            fence_at_q    <= at_alloc_count;
          end
        end
        FENCE_WAIT: begin
          if (fence_ready_wait) fence_state_q <= FENCE_IDLE;
        end
        default: fence_state_q <= FENCE_IDLE;
      endcase
    end
  end

  // TAG STATE
  // The fence invalidation comes last, so it also removes a line installed in the same cycle.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int s = 0; s < SETS; s++) begin
        valid_q[s]  <= '0;
        victim_q[s] <= '0;
      end
    end else begin
      for (int s = 0; s < SETS; s++) begin
        for (int w = 0; w < WAYS; w++) begin
          if (evict && (set_t'(s) == req_set) && way_hit[w]) valid_q[s][w] <= 1'b0;
          if (install_valid && (set_t'(s) == install_set) && (way_t'(w) == install_way)) begin
            valid_q[s][w] <= 1'b1;
          end
          if (fence_stale) valid_q[s][w] <= 1'b0;
        end
      end
      if (install_valid && (install_way == victim_q[install_set])) begin
        victim_q[install_set] <= install_way + way_t'(1);
      end
    end
  end

  // One tag array per way keeps each array of the Large build under 4,096 bits.
  for (genvar w = 0; w < WAYS; w++) begin : g_way
    tag_t tag_q[SETS];

    assign way_hit[w] = valid_q[req_set][w] && (tag_q[req_set] == req_tag);

    always_ff @(posedge clk_i) begin
      if (install_valid && (install_way == way_t'(w))) begin
        tag_q[install_set] <= install_line[LINE_W-1:SET_W];
      end
    end
  end

  // WAKE-UPS
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int r = 0; r < NUM_WAIT_RES; r++) dmem.wake_count[r] <= '0;
    end else begin
      // A replay refused again, for a full pending-request table say, gives its wake back in
      // the LSU and waits for the next one.
      dmem.wake_count[WAIT_MSHR]   <= WAKE_W'(unit_freed);
      dmem.wake_count[WAIT_WTRACK] <= WAKE_W'(wt_freed);
      // Every waiter on an ordering hold is woken, since one free can release many of them.
      // The end of a line hold wakes the loads refused behind it the same way.
      dmem.wake_count[WAIT_ORDER]  <= (slot_freed || order_released) ? WAKE_W'(NUM_WARPS) : '0;
      dmem.wake_count[WAIT_BANK]   <= '0;
      dmem.wake_count[WAIT_PORT]   <= WAKE_W'(aq_freed);
      dmem.wake_count[WAIT_SLOT]   <= '0;
    end
  end

  // COUNTERS
  assign perf.dcache_hit = is_load && req_take && hit;
  assign perf.dcache_miss = is_load && req_take && !hit;
  assign perf.atomic = aq_sent;
  assign perf.mshr_full = &u_miss.mshr_busy;
  assign perf.miss_queued = !u_miss.mq_empty;

endmodule
