// Instruction cache: flop tags, one data RAM and four refill entries.
module sct_fetch_icache
  import sct_cfg_pkg::*;
  import sct_pkg::*;
#(
    parameter  int unsigned CACHE_BYTES = ICACHE_BYTES,
    localparam int unsigned WAYS        = 4,
    localparam int unsigned WAY_W       = 2,
    localparam int unsigned BEATS       = LINE_BYTES / (AXI_DATA_W / 8),
    localparam int unsigned BEAT_W      = $clog2(BEATS),
    localparam int unsigned SETS        = CACHE_BYTES / (LINE_BYTES * WAYS),
    localparam int unsigned SET_W       = $clog2(SETS),
    localparam int unsigned OFFSET_W    = $clog2(LINE_BYTES),
    localparam int unsigned TAG_W       = 32 - OFFSET_W - SET_W,
    localparam int unsigned ROWS        = SETS * WAYS * BEATS,
    localparam int unsigned ROW_W       = $clog2(ROWS),
    localparam int unsigned REFILL_W    = $clog2(NUM_REFILL)
) (
    input logic clk_i,
    input logic rst_ni,

    // LOOKUP
    input  logic                      lookup_valid_i,      // never while a refill beat arrives
    input  logic [31:OFFSET_W-BEAT_W] lookup_addr_i,       // row address of the packet
    output logic                      lookup_hit_o,
    output logic                      lookup_wait_o,       // miss: wait for wait_id_o to finish
    output logic [      REFILL_W-1:0] lookup_wait_id_o,
    output logic                      lookup_wait_line_o,  // that entry refills this line
    output logic [    AXI_DATA_W-1:0] rdata_o,             // row of the hit, one cycle later

    // REFILL COMPLETION
    output logic                done_valid_o,
    output logic [REFILL_W-1:0] done_id_o,
    output logic                done_err_o,

    // INVALIDATION
    input  logic inval_i,
    output logic busy_o,

    sct_refill_if.fetch refill
);

  typedef enum logic [1:0] {
    ENTRY_FREE = 2'd0,
    ENTRY_REQ  = 2'd1,  // address not yet taken by the L1D
    ENTRY_DATA = 2'd2   // waiting for beats
  } entry_state_e;

  // TAGS
  logic         [     TAG_W-1:0] tag_q                                         [      SETS] [WAYS];
  logic         [      WAYS-1:0] valid_q                                       [      SETS];
  logic         [     WAY_W-1:0] victim_ptr_q                                  [      SETS];

  // REFILL ENTRIES
  entry_state_e                  entry_state_q                                 [NUM_REFILL];
  logic         [     TAG_W-1:0] entry_tag_q                                   [NUM_REFILL];
  logic         [     SET_W-1:0] entry_set_q                                   [NUM_REFILL];
  logic         [     WAY_W-1:0] entry_way_q                                   [NUM_REFILL];
  logic         [    BEAT_W-1:0] entry_beat_q                                  [NUM_REFILL];
  logic         [NUM_REFILL-1:0] entry_err_q;
  logic         [NUM_REFILL-1:0] entry_stale_q;  // invalidated while in flight
  logic                          busy_q;

  // LOOKUP
  logic         [     TAG_W-1:0] lookup_tag;
  logic         [     SET_W-1:0] lookup_set;
  logic         [    BEAT_W-1:0] lookup_beat;
  logic         [      WAYS-1:0] way_hit;
  logic         [     WAY_W-1:0] hit_way;

  assign lookup_tag  = lookup_addr_i[31-:TAG_W];
  assign lookup_set  = lookup_addr_i[OFFSET_W+:SET_W];
  assign lookup_beat = lookup_addr_i[OFFSET_W-1-:BEAT_W];

  always_comb begin
    hit_way = '0;
    for (int way = 0; way < WAYS; way++) begin
      way_hit[way] = valid_q[lookup_set][way] && (tag_q[lookup_set][way] == lookup_tag);
      if (way_hit[way]) hit_way = WAY_W'(way);
    end
  end

  assign lookup_hit_o = |way_hit;

  // MISS HANDLING
  logic [NUM_REFILL-1:0] entry_busy;
  logic [NUM_REFILL-1:0] entry_match;
  logic [NUM_REFILL-1:0] entry_free;
  logic [WAYS-1:0] way_pending;
  logic [REFILL_W-1:0] match_id;
  logic [REFILL_W-1:0] free_id;
  logic any_match;
  logic any_free;

  always_comb begin
    way_pending = '0;
    match_id = '0;
    free_id = '0;
    for (int e = NUM_REFILL - 1; e >= 0; e--) begin
      entry_busy[e] = (entry_state_q[e] != ENTRY_FREE);
      entry_free[e] = !entry_busy[e];
      entry_match[e] = entry_busy[e] && (entry_set_q[e] == lookup_set) &&
          (entry_tag_q[e] == lookup_tag);
      if (entry_busy[e] && entry_set_q[e] == lookup_set) way_pending[entry_way_q[e]] = 1'b1;
      if (entry_match[e]) match_id = REFILL_W'(e);
      if (entry_free[e]) free_id = REFILL_W'(e);
    end
  end

  assign any_match = |entry_match;
  assign any_free  = |entry_free;

  // Victim: an invalid way first, else the set's round-robin way, skipping ways being refilled.
  logic [WAYS-1:0] way_open;
  logic [WAYS-1:0] way_empty;
  logic [WAY_W-1:0] victim_way;
  logic victim_found;

  assign way_open  = ~way_pending;
  assign way_empty = way_open & ~valid_q[lookup_set];

  always_comb begin
    logic [WAY_W-1:0] way;
    victim_way   = '0;
    victim_found = 1'b0;
    for (int step = WAYS - 1; step >= 0; step--) begin
      way = victim_ptr_q[lookup_set] + WAY_W'(step);
      if (way_open[way]) begin
        victim_way   = way;
        victim_found = 1'b1;
      end
    end
    for (int w = WAYS - 1; w >= 0; w--) begin
      if (way_empty[w]) victim_way = WAY_W'(w);
    end
  end

  logic allocate;
  logic [REFILL_W-1:0] retry_ptr_q;

  assign allocate = lookup_valid_i && !lookup_hit_o && !any_match && any_free && victim_found;

  // A miss that can neither merge nor allocate waits for any busy entry and then looks again.
  assign lookup_wait_line_o = any_match || allocate;

  always_comb begin
    lookup_wait_o = lookup_valid_i && !lookup_hit_o;
    if (any_match) lookup_wait_id_o = match_id;
    else if (allocate) lookup_wait_id_o = free_id;
    else lookup_wait_id_o = retry_ptr_q;
  end

  // REFILL REQUEST
  // An offered request stays put until taken, even if a lower entry is allocated meanwhile.
  logic [REFILL_W-1:0] req_id;
  logic req_any;
  logic req_hold_q;
  logic [REFILL_W-1:0] req_hold_id_q;

  always_comb begin
    req_id  = '0;
    req_any = 1'b0;
    for (int e = NUM_REFILL - 1; e >= 0; e--) begin
      if (entry_state_q[e] == ENTRY_REQ) begin
        req_id  = REFILL_W'(e);
        req_any = 1'b1;
      end
    end
    if (req_hold_q) req_id = req_hold_id_q;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      req_hold_q <= 1'b0;
      req_hold_id_q <= '0;
    end else begin
      req_hold_q <= refill.req_valid && !refill.req_ready;
      req_hold_id_q <= req_id;
    end
  end

  assign refill.req_valid = req_any;
  assign refill.req_id = req_id;
  assign refill.req_addr = {entry_tag_q[req_id], entry_set_q[req_id], {OFFSET_W{1'b0}}};

  // REFILL DATA
  logic [REFILL_W-1:0] rsp_id;
  logic rsp_done;

  assign rsp_id = refill.rsp_id;
  assign rsp_done = refill.rsp_valid && refill.rsp_last;

  assign done_valid_o = rsp_done;
  assign done_id_o = rsp_id;
  assign done_err_o = entry_err_q[rsp_id] || refill.rsp_err;

  // ENTRY STATE
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int e = 0; e < NUM_REFILL; e++) begin
        entry_state_q[e] <= ENTRY_FREE;
        entry_beat_q[e]  <= '0;
      end
      entry_err_q   <= '0;
      entry_stale_q <= '0;
      retry_ptr_q   <= '0;
    end else begin
      if (refill.req_valid && refill.req_ready) entry_state_q[req_id] <= ENTRY_DATA;

      if (refill.rsp_valid) begin
        entry_beat_q[rsp_id] <= entry_beat_q[rsp_id] + 1'b1;
        if (refill.rsp_err) entry_err_q[rsp_id] <= 1'b1;
        if (refill.rsp_last) entry_state_q[rsp_id] <= ENTRY_FREE;
      end

      if (allocate) begin
        entry_state_q[free_id] <= ENTRY_REQ;
        entry_beat_q[free_id]  <= '0;
        entry_err_q[free_id]   <= 1'b0;
        entry_stale_q[free_id] <= inval_i;
      end

      if (inval_i) begin
        for (int e = 0; e < NUM_REFILL; e++) begin
          if (entry_busy[e]) entry_stale_q[e] <= 1'b1;
        end
      end

      if (lookup_wait_o && !any_match && !allocate) retry_ptr_q <= retry_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (allocate) begin
      entry_tag_q[free_id] <= lookup_tag;
      entry_set_q[free_id] <= lookup_set;
      entry_way_q[free_id] <= victim_way;
    end
  end

  // TAG ARRAY
  logic install;

  assign install = rsp_done && !done_err_o && !entry_stale_q[rsp_id] && !inval_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int set = 0; set < SETS; set++) begin
        valid_q[set] <= '0;
        victim_ptr_q[set] <= '0;
      end
    end else begin
      // the victim stops hitting before its rows are overwritten
      if (allocate) begin
        valid_q[lookup_set][victim_way] <= 1'b0;
        victim_ptr_q[lookup_set] <= victim_way + 1'b1;
      end
      if (install) valid_q[entry_set_q[rsp_id]][entry_way_q[rsp_id]] <= 1'b1;
      if (inval_i) begin
        for (int set = 0; set < SETS; set++) valid_q[set] <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (install) tag_q[entry_set_q[rsp_id]][entry_way_q[rsp_id]] <= entry_tag_q[rsp_id];
  end

  // INVALIDATION
  always_ff @(posedge clk_i) begin
    if (!rst_ni) busy_q <= 1'b0;
    else if (inval_i) busy_q <= 1'b1;
    else if (!(|(entry_stale_q & entry_busy))) busy_q <= 1'b0;
  end

  assign busy_o = busy_q;

  // DATA ARRAY
  logic ram_ce;
  logic ram_we;
  logic [ROW_W-1:0] ram_addr;

  always_comb begin
    ram_we = refill.rsp_valid;
    ram_ce = refill.rsp_valid || (lookup_valid_i && lookup_hit_o);
    if (refill.rsp_valid) begin
      ram_addr = {entry_set_q[rsp_id], entry_way_q[rsp_id], entry_beat_q[rsp_id]};
    end else begin
      ram_addr = {lookup_set, hit_way, lookup_beat};
    end
  end

  sct_ram_sp #(
      .DEPTH(ROWS),
      .WIDTH(AXI_DATA_W)
  ) u_data (
      .clk_i  (clk_i),
      .ce_i   (ram_ce),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(refill.rsp_data),
      .rdata_o(rdata_o)
  );

endmodule
