// Unit testbench of the L1D against a versioned memory, an AXI slave and an atomic-port model.
module tb_l1d;

  import sct_cfg_pkg::*;
  import sct_pkg::*;
  import sct_mem_pkg::*;

  localparam int unsigned NLINES = 256;
  localparam int unsigned NWORDS = NLINES * WORDS;
  localparam logic [31:0] BASE = 32'h8000_0000;
  localparam int unsigned RANDOM_CYCLES = 40000;
  localparam int unsigned RESET_CYCLE = 15000;
  localparam int unsigned DRAIN_LIMIT = 20000;
  localparam int unsigned TAGS = 64;
  localparam int unsigned ATOMQ_ENTRIES = 16;
  localparam int unsigned ID_SLOTS = 64;
  localparam int unsigned STREAM_LAT = 40;
  localparam int unsigned STREAM_FIRST = 48;  // clear of the lines that inject errors
  localparam int unsigned STREAM_LINES = 160;
  localparam int unsigned CACHE_SETS = L1D_BYTES / LINE_BYTES / 4;
  localparam int unsigned WATCH_LINE = 230;
  localparam int unsigned HIT_LINE = 240;  // fills the load output queue with held answers
  localparam int unsigned ORDER_LINE = 241;
  localparam int unsigned HOLD_LINE = 248;  // lock line of the line hold phases
  localparam int unsigned HOLD_DELAY = 40;  // from the wake to the replay of the held request
  localparam int unsigned RACE_STORE_LINE = 250;
  localparam int unsigned RACE_LOAD_LINE = 251;
  localparam int unsigned RACE_BUSY_LINE = 252;  // keeps the fill engine on its held answers
  localparam int unsigned SLOW_ATOMIC_LINE = 200;  // eight lines of atomics against a slow port
  localparam int unsigned SLOW_LOAD_LINE = 180;  // twenty lines of loads between them
  localparam int unsigned SLOW_ATOMICS = 240;
  localparam logic [1:0] SLOT_FULL = 2'd2;  // slot state with every beat in, before the engine

  // CLOCK AND RESET
  logic clk;
  logic rst_n;
  int   cycle;
  int   errors;

  initial clk = 1'b0;
  always #5 clk = !clk;

  // DUT
  sct_dmem_if dmem ();
  sct_refill_if refill ();
  sct_axi_if axi ();
  sct_atom_if atom ();
  sct_perf_mem_if perf ();

  sct_l1d #(
      .ATOMQ_ENTRIES(ATOMQ_ENTRIES)
  ) u_dut (
      .clk_i (clk),
      .rst_ni(rst_n),
      .dmem  (dmem),
      .refill(refill),
      .axi   (axi),
      .atom  (atom),
      .perf  (perf)
  );

  // CHECKING HELPERS
  task automatic fail(input string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  function automatic bit line_in_range(input logic [31:0] addr);
    return (addr >= BASE) && (addr < BASE + NLINES * LINE_BYTES);
  endfunction

  function automatic int line_idx(input logic [31:0] addr);
    return int'((addr - BASE) >> 7);
  endfunction

  // Error injection by address: reads of these lines fail on one beat, writes and atomics fail.
  function automatic logic [BEATS-1:0] read_err(input int idx);
    if ((idx == 5) || (idx == 29)) return 4'b0001 << (idx % 4);
    if (idx == 40) return 4'b1001;
    return '0;
  endfunction

  function automatic bit write_err(input int idx);
    return (idx == 11) || (idx == 37);
  endfunction

  function automatic bit atom_err(input int idx);
    return idx == 13;
  endfunction

  // VERSIONED MEMORY
  logic [31:0] vers       [NWORDS]                                                        [$];
  int          op_ver     [longint];  // {op sequence, word} to the version its write made
  int          last_op    [NWORDS];  // latest accepted store or atomic touching the word
  int          fence_floor[NWORDS];
  int          op_seq;

  function automatic logic [31:0] mem_now(input int w);
    return vers[w][vers[w].size()-1];
  endfunction

  task automatic mem_write(input int w, input logic [31:0] value);
    vers[w].push_back(value);
  endtask

  function automatic bit legal_value(input int w, input int floor_ver, input logic [31:0] value);
    for (int v = floor_ver; v < vers[w].size(); v++) begin
      if (vers[w][v] == value) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Floor of a word for a load accepted now, as a version index, or -1 when its write is pending.
  function automatic int floor_of(input int w);
    int floor_ver;

    floor_ver = fence_floor[w];
    if (last_op[w] >= 0) begin
      longint key;

      key = longint'(last_op[w]) * NWORDS + w;
      if (!op_ver.exists(key)) return -1 - last_op[w];
      if (op_ver[key] > floor_ver) floor_ver = op_ver[key];
    end
    return floor_ver;
  endfunction

  // OUTSTANDING LOADS
  bit tag_busy   [TAGS];
  int tag_line   [TAGS];
  int tag_floor  [TAGS] [WORDS];
  int loads_done;
  int loads_err;

  // STORES IN FLIGHT, in acceptance order
  typedef struct {
    int                    seq;
    int                    line;
    logic [LINE_BITS-1:0]  wdata;
    logic [LINE_BYTES-1:0] wstrb;
    warp_id_t              warp;
    lane_mask_t            lanes;
    bit                    last;
    gen_t                  gen;
    word_t                 pc;
    bit                    acked;
  } store_t;

  store_t st_axi         [     $];  // waiting for the slave to take the burst
  store_t st_done        [     $];  // burst answered, waiting for the completion
  int     line_wr_pending[NLINES];
  int     stores_done;

  // ATOMICS IN FLIGHT
  typedef struct {
    int         seq;
    int         word;
    amo_op_e    op;
    word_t      data;
    warp_id_t   warp;
    logic [4:0] lane;
    dmem_tag_t  tag;
  } atomic_t;

  atomic_t at_port[$];  // accepted by the L1D, not yet on the port
  typedef struct {
    atomic_t a;
    word_t   result;
    bit      err;
  } at_result_t;
  at_result_t        at_expect      [       $];
  int                line_at_pending[  NLINES];
  int                atomics_done;
  int                reservation    [    1024];

  // AXI READ SLAVE
  bit                rd_active      [ID_SLOTS];
  int                rd_line        [ID_SLOTS];
  int                rd_beat        [ID_SLOTS];
  int                rd_time        [ID_SLOTS];
  logic       [31:0] rd_snap        [ID_SLOTS] [WORDS];
  int                refills_done;
  int                fills_seen;

  // AXI WRITE SLAVE
  typedef struct {
    logic [31:0] addr;
    int          len;
  } aw_t;

  aw_t                      aw_q         [         $];
  logic    [AXI_DATA_W-1:0] w_data_q     [         $];
  logic    [AXI_STRB_W-1:0] w_strb_q     [         $];
  int                       b_time_q     [         $];
  bit                       b_err_q      [         $];

  // ATOMIC PORT MODEL
  atomic_t                  port_q       [         $];
  int                       port_time_q  [         $];

  // REFILL DRIVER
  bit                       rf_busy      [NUM_REFILL];
  int                       rf_line      [NUM_REFILL];
  int                       rf_beat      [NUM_REFILL];

  // FENCE
  bit                       fence_busy;
  int                       fence_wr_seq;
  int                       fence_at_seq;
  int                       fences_done;
  int                       rd_epoch     [  ID_SLOTS];
  int                       fence_epoch  [  ID_SLOTS];
  int                       epoch;

  // REQUEST DRIVER
  typedef struct {
    dmem_kind_e            kind;
    int                    line;
    dmem_tag_t             tag;
    logic [LINE_BITS-1:0]  wdata;
    logic [LINE_BYTES-1:0] wstrb;
    lane_mask_t            lanes;
    warp_id_t              warp;
    bit                    last;
    gen_t                  gen;
    word_t                 pc;
    amo_op_e               amo;
    logic [4:0]            word;
    logic [4:0]            lane;
    word_t                 adata;
    bit                    held;  // a replay woken by a freed allocation
    bit                    port_held;  // an atomic lane woken by a freed queue entry
  } req_t;

  // Load misses refused for an allocation wait for the L1D's wake count, oldest first, and
  // retry holding the allocation that woke them, as the LSU does.
  req_t  mshr_wait_q[$];
  int    held_tb;
  int    given_back;  // woken replays decided without an allocation, woken again next cycle
  int    given_back_q;
  int    held_refused;
  int    held_taken;

  // Atomic lanes refused for the queue wait for the port wake count in the same way, and the
  // testbench keeps its own count of busy queue entries to predict each decision.
  req_t  port_wait_q[$];
  int    port_held_tb;
  int    port_given_back;
  int    port_given_back_q;
  int    aq_busy_tb;
  int    aq_freed_tb;  // entries freed at the last edge, reported in this cycle
  int    aq_freed_next;
  int    aq_busy_max;
  int    port_decisions;
  int    port_held_taken;
  int    port_reserved_refusals;  // fresh lanes refused with entries free but held
  int    loads_past_full_queue;
  bit    port_slow;
  req_t  retry_q[$];
  int    retry_time_q[$];
  bit    req_active;
  req_t  req_cur;
  int    refusals[NUM_WAIT_RES];
  bit    traffic_on;
  int    hot_base;
  int    mode;  // 0 mixed, 1 miss storm, 2 store flood, 3 atomic flood
  int    read_lat;
  int    write_lat;
  int    atom_lat;

  // DIRECTED PHASES
  req_t  directed_q[$];
  bit    fence_req;
  bit    hold_answers;
  bit    stream_mode;
  int    stream_id;  // ID whose burst the slave is sending
  bit    watch_on;
  bit    watch_done;
  int    watch_refused;
  bit    watch_taken;
  word_t watch_value;
  bit    watch_tag[TAGS];  // a load of the watched line accepted after its store
  int    watch_checked;
  bit    reload_on;
  int    reload_hits;
  int    stream_cycles;
  int    stream_beats;
  int    stream_installs[NLINES];
  int    set_last[CACHE_SETS][2];  // the two lines each set installed last, newest first
  bit    answers_steady;  // the load output takes every answer
  bit    snipe_on;  // load the line the engine installs next, to merge in its install cycle
  bit    fence_stream;  // a new fence as soon as the last ends
  bit    stream_writes;  // memory behind the cache changes on streamed lines
  int    merge_at_install;
  int    install_at_inval;
  int    engine_waits_max;
  int    watch_line;

  // STORES AND ATOMICS TIMED AGAINST A LAST BEAT
  bit    timed_armed;
  req_t  timed_req;
  int    timed_line;
  int    timed_offset;  // presentation cycle minus the last beat of timed_line
  int    timed_at;
  int    timed_seen;
  int    slot_last_beat;
  int    slot_free_cycle;
  int    slot_answers;
  int    slot_answer_cycle;  // the latest answer the slot handed to the output queue
  bit        order_by_wake;  // order refusals replay on wake_count[WAIT_ORDER] only
  req_t      order_waiter_q[$];
  int        order_refused_at;
  wait_res_e order_res;
  int    order_wake_at;
  int    order_replay_at;
  bit    order_replay_refused;

  // LINE HOLD
  // The held request waits for its wake and replays HOLD_DELAY cycles later, so a load of
  // another warp that misses the line after a fence reaches the L1D first.
  bit        hold_probe;
  int        hold_line;
  req_t      hold_store_q[$];
  int        hold_store_time;
  int        hold_store_refusals;
  wait_res_e hold_store_res;
  int        hold_store_taken_at;
  bit        hold_free_at_take;  // a slot freed in the cycle of the acceptance
  int        hold_first_load_at;
  int        hold_wake_at;
  int        hold_probe_seen_at;
  bit        hold_probe_hit;
  int        hold_load_refused;
  wait_res_e hold_load_res;
  int        hold_load_taken_at;
  bit        hold_drop_req;
  int        hold_drop_at;
  int        hold_release_wake_at;

  // FENCE AGAINST A LAST BEAT
  bit    race_armed;
  int    race_line;
  int    race_ar;
  int    race_last;
  int    race_inval;
  int    race_b;
  int    race_load_at;
  bit    race_slot_waiting;  // the refill's slot waited for the fill engine at the invalidation
  bit    race_load_hit;
  bit    b_gate;  // hold write responses until b_gate_at
  int    b_gate_at;
  int    b_gate_offset;  // B response minus the predicted last beat of race_line
  int    fences_started;
  int    fence_start_cycle;

  // AR after the last beat of the same ID, while a miss waits and only that MSHR is free
  int    last_beat_cycle[32];
  bit    last_beat_new[32];
  bit    ar_due[32];
  int    ar_checked;
  int    gap_count[8];  // rlast to next AR of the ID, 7 and more in the last bin

  task automatic drive_request(input req_t r);
    dmem.req_valid <= 1'b1;
    dmem.req_kind  <= r.kind;
    dmem.req_warp  <= r.warp;
    dmem.req_line  <= line_addr_t'((BASE + r.line * LINE_BYTES) >> LINE_OFF_W);
    dmem.req_lanes <= r.lanes;
    dmem.req_tag   <= r.tag;
    dmem.req_last  <= r.last;
    dmem.req_gen   <= r.gen;
    dmem.req_pc    <= r.pc;
    dmem.req_wdata <= r.wdata;
    dmem.req_wstrb <= r.wstrb;
    dmem.req_amo   <= r.amo;
    dmem.req_word  <= r.word;
    dmem.req_lane  <= r.lane;
    dmem.req_adata <= r.adata;
    dmem.req_held  <= r.held;
    dmem.req_port_held <= r.port_held;
  endtask

  function automatic int pick_line();
    int r;

    r = $urandom_range(0, 99);
    if ((mode != 1) && (r < 60)) return (hot_base + $urandom_range(0, 7)) % NLINES;
    if (mode == 1) return $urandom_range(0, NLINES - 1);
    return (hot_base + $urandom_range(0, 47)) % NLINES;
  endfunction

  function automatic int free_tag();
    int start;

    start = $urandom_range(0, TAGS - 1);
    for (int k = 0; k < TAGS; k++) begin
      if (!tag_busy[(start+k)%TAGS]) return (start + k) % TAGS;
    end
    return -1;
  endfunction

  function automatic req_t new_request();
    req_t r;
    int   pick;

    r.kind = DMEM_LOAD;
    r.tag = '0;
    r.wdata = '0;
    r.wstrb = '0;
    r.last = 1'b0;
    r.gen = '0;
    r.amo = AMO_ADD;
    r.word = '0;
    r.lane = '0;
    r.adata = '0;
    r.line = pick_line();
    r.warp = warp_id_t'($urandom_range(0, NUM_WARPS - 1));
    r.pc = $urandom & 32'hFFFF_FFFC;
    r.lanes = $urandom;
    if (r.lanes == '0) r.lanes = 32'h1;
    pick = $urandom_range(0, 99);
    case (mode)
      1: pick = (pick < 92) ? 0 : pick;
      2: pick = (pick < 80) ? 70 : pick - 80;
      3: pick = (pick < 60) ? 95 : pick - 60;
      default: ;
    endcase
    if (pick < 62) begin
      r.kind = DMEM_LOAD;
    end else if (pick < 90) begin
      r.kind = DMEM_STORE;
      r.last = $urandom_range(0, 1);
      for (int b = 0; b < LINE_BYTES; b++) begin
        r.wdata[b*8+:8] = 8'($urandom);
        case ($urandom_range(
            0, 3
        ))
          0: r.wstrb[b] = 1'b1;
          1: r.wstrb[b] = (b / 4) % 5 == $urandom_range(0, 4);
          default: r.wstrb[b] = 1'b0;
        endcase
      end
      if (r.wstrb == '0) r.wstrb[$urandom_range(0, LINE_BYTES-1)] = 1'b1;
    end else begin
      r.kind  = DMEM_ATOMIC;
      r.amo   = amo_op_e'($urandom_range(0, 10));
      r.word  = 5'($urandom_range(0, WORDS - 1));
      r.lane  = 5'($urandom_range(0, 31));
      r.tag   = dmem_tag_t'($urandom_range(0, 3));
      r.adata = $urandom;
      if (r.amo == AMO_LR) r.adata = '0;
    end
    return r;
  endfunction

  // ATOMIC SEMANTICS
  function automatic word_t amo_new(input amo_op_e op, input word_t old, input word_t src);
    case (op)
      AMO_SWAP, AMO_SC: return src;
      AMO_ADD: return old + src;
      AMO_XOR: return old ^ src;
      AMO_AND: return old & src;
      AMO_OR: return old | src;
      AMO_MIN: return ($signed(old) < $signed(src)) ? old : src;
      AMO_MAX: return ($signed(old) > $signed(src)) ? old : src;
      AMO_MINU: return (old < src) ? old : src;
      AMO_MAXU: return (old > src) ? old : src;
      default: return old;
    endcase
  endfunction

  // MODEL RESET
  task automatic model_reset();
    for (int t = 0; t < TAGS; t++) tag_busy[t] = 1'b0;
    for (int i = 0; i < ID_SLOTS; i++) rd_active[i] = 1'b0;
    for (int l = 0; l < NLINES; l++) begin
      line_wr_pending[l] = 0;
      line_at_pending[l] = 0;
    end
    for (int w = 0; w < NWORDS; w++) begin
      last_op[w] = -1;
      fence_floor[w] = 0;
    end
    for (int i = 0; i < NUM_REFILL; i++) rf_busy[i] = 1'b0;
    for (int i = 0; i < 1024; i++) reservation[i] = -1;
    st_axi.delete();
    st_done.delete();
    at_port.delete();
    at_expect.delete();
    aw_q.delete();
    w_data_q.delete();
    w_strb_q.delete();
    b_time_q.delete();
    b_err_q.delete();
    port_q.delete();
    port_time_q.delete();
    retry_q.delete();
    retry_time_q.delete();
    mshr_wait_q.delete();
    order_waiter_q.delete();
    port_wait_q.delete();
    port_held_tb = 0;
    port_given_back = 0;
    port_given_back_q = 0;
    aq_busy_tb = 0;
    aq_freed_tb = 0;
    aq_freed_next = 0;
    held_tb = 0;
    given_back = 0;
    given_back_q = 0;
    req_active = 1'b0;
    fence_busy = 1'b0;
    fence_req = 1'b0;
    directed_q.delete();
    for (int t = 0; t < TAGS; t++) watch_tag[t] = 1'b0;
    for (int i = 0; i < 32; i++) begin
      last_beat_new[i] = 1'b0;
      ar_due[i] = 1'b0;
    end
  endtask

  // PORTS DURING RESET
  // The reset is synchronous, so the check starts one edge after it is asserted.
  logic rst_seen = 1'b0;

  always @(posedge clk) begin
    rst_seen <= !rst_n;
    if (!rst_n && rst_seen) begin
      if (axi.ar_valid || axi.aw_valid || axi.w_valid || axi.r_ready || axi.b_ready)
        fail("AXI master active in reset");
      if (atom.req_valid || atom.rsp_ready) fail("atomic port active in reset");
    end
  end

  // MAIN MODEL
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      dmem.req_valid   <= 1'b0;
      dmem.req_held    <= 1'b0;
      dmem.held_count  <= '0;
      dmem.req_wt_held <= 1'b0;
      dmem.wt_held_count <= '0;
      dmem.req_port_held <= 1'b0;
      dmem.port_held_count <= '0;
      dmem.order_drop  <= '0;
      held_tb = 0;
      given_back = 0;
      given_back_q = 0;
      mshr_wait_q.delete();
      port_held_tb = 0;
      port_given_back = 0;
      port_given_back_q = 0;
      port_wait_q.delete();
      aq_busy_tb = 0;
      aq_freed_tb = 0;
      aq_freed_next = 0;
      dmem.fence_valid <= 1'b0;
      dmem.ld_ready    <= 1'b0;
      dmem.st_ready    <= 1'b0;
      axi.ar_ready     <= 1'b0;
      axi.aw_ready     <= 1'b0;
      axi.w_ready      <= 1'b0;
      axi.r_valid      <= 1'b0;
      axi.b_valid      <= 1'b0;
      atom.req_ready   <= 1'b0;
      atom.rsp_valid   <= 1'b0;
      refill.req_valid <= 1'b0;
    end else begin
      // LOAD RESPONSES
      if (dmem.ld_valid && dmem.ld_ready) begin
        int t;
        int idx;

        t = int'(dmem.ld_tag);
        if (!tag_busy[t]) begin
          fail($sformatf("load response for idle tag %0d", t));
        end else begin
          idx = tag_line[t];
          if (dmem.ld_err != read_err(idx)) begin
            fail($sformatf("line %0d error beats %b, expected %b", idx, dmem.ld_err, read_err(idx)
                 ));
          end
          for (int k = 0; k < WORDS; k++) begin
            int w;
            int fl;
            logic [31:0] got;
            logic [BEATS-1:0] bad;

            bad = read_err(idx);
            if (bad[k/8]) continue;
            w  = idx * WORDS + k;
            fl = tag_floor[t][k];
            if (fl < 0) begin
              longint key;

              key = longint'(-1 - fl) * NWORDS + w;
              if (!op_ver.exists(key)) begin
                fail($sformatf("line %0d word %0d answered before its own write landed", idx, k));
                continue;
              end
              fl = op_ver[key];
            end
            got = dmem.ld_data[k*32+:32];
            if (!legal_value(w, fl, got)) begin
              fail($sformatf(
                   "line %0d word %0d: %h is stale or never written (floor %0d of %0d, now %h)",
                   idx,
                   k,
                   got,
                   fl,
                   vers[w].size(),
                   mem_now(
                       w
                   )
                   ));
            end
          end
          if (watch_tag[t]) begin
            if (dmem.ld_data[31:0] != watch_value)
              fail($sformatf("load after the store read %h, the store wrote %h", dmem.ld_data[31:0],
                             watch_value));
            watch_tag[t] = 1'b0;
            watch_checked++;
          end
          tag_busy[t] = 1'b0;
          loads_done++;
          if (read_err(idx) != '0) loads_err++;
        end
      end
      dmem.ld_ready <= !hold_answers && (answers_steady || ($urandom_range(0, 9) != 0));

      // STORE COMPLETIONS
      if (dmem.st_valid && dmem.st_ready) begin
        if (st_done.size() == 0 || !st_done[0].acked) begin
          fail("store completion without an answered burst");
        end else begin
          store_t s;

          s = st_done.pop_front();
          if ((dmem.st_warp != s.warp) || (dmem.st_lanes != s.lanes) || (dmem.st_last != s.last) ||
              (dmem.st_gen != s.gen) || (dmem.st_pc != s.pc))
            fail("store completion fields differ from the request");
          if (dmem.st_err != write_err(s.line)) fail("store completion error flag wrong");
          stores_done++;
        end
      end
      dmem.st_ready <= ($urandom_range(0, 7) != 0);

      // ATOMIC COMPLETIONS
      if (dmem.at_valid) begin
        if (at_expect.size() == 0) begin
          fail("atomic completion with nothing outstanding");
        end else begin
          at_result_t e;

          e = at_expect.pop_front();
          if ((dmem.at_tag != e.a.tag) || (dmem.at_lane != e.a.lane) || (dmem.at_err != e.err) ||
              (!e.err && (dmem.at_data != e.result)))
            fail($sformatf(
                 "atomic completion %h/%0d differs from %h/%0d",
                 dmem.at_data,
                 dmem.at_err,
                 e.result,
                 e.err
                 ));
          atomics_done++;
        end
      end

      // FENCE
      if (dmem.fence_done) begin
        if (!fence_busy) fail("fence done without a fence");
        foreach (st_axi[i]) if (st_axi[i].seq < fence_wr_seq) fail("fence ended before a write");
        foreach (st_done[i]) begin
          if (!st_done[i].acked && (st_done[i].seq < fence_wr_seq))
            fail("fence ended before a write response");
        end
        foreach (at_port[i])
        if (at_port[i].seq < fence_at_seq) fail("fence ended before an atomic");
        foreach (port_q[i]) begin
          if (port_q[i].seq < fence_at_seq) fail("fence ended before an atomic response");
        end
        for (int i = 0; i < 32; i++) begin
          if (rd_active[i] && (rd_epoch[i] == fence_epoch[i]))
            fail($sformatf("fence ended before the refill on ARID %0d", i));
        end
        for (int w = 0; w < NWORDS; w++) fence_floor[w] = vers[w].size() - 1;
        fence_busy = 1'b0;
        fences_done++;
      end
      if (dmem.fence_valid && dmem.fence_ready) begin
        dmem.fence_valid <= 1'b0;
        fences_started++;
        fence_start_cycle = cycle;
        fence_wr_seq = op_seq;
        fence_at_seq = op_seq;
        for (int i = 0; i < 32; i++) fence_epoch[i] = rd_active[i] ? rd_epoch[i] : -1;
      end else if (!fence_busy && (fence_req || fence_stream ||
                                   (traffic_on && ($urandom_range(0, 399) == 0)))) begin
        fence_busy = 1'b1;
        fence_req = 1'b0;
        dmem.fence_valid <= 1'b1;
      end

      // ATOMIC QUEUE DECISION
      // An atomic lane is never held off. Unless the line refuses it for order, it takes an
      // entry when one is free and held for it, or when the free entries exceed the held ones
      // and those freed at the last edge, and is refused for the port otherwise.
      aq_freed_tb = aq_freed_next;
      aq_freed_next = 0;
      if (int'(dmem.wake_count[WAIT_PORT]) != aq_freed_tb)
        fail($sformatf("port wake count %0d with %0d queue entries freed at the last edge",
                       dmem.wake_count[WAIT_PORT], aq_freed_tb));
      if ((dmem.wake_count[WAIT_BANK] != '0) || (dmem.wake_count[WAIT_SLOT] != '0))
        fail("wake count of an LSU resource from the L1D");
      if (dmem.req_valid && (req_cur.kind == DMEM_ATOMIC)) begin
        if (!dmem.req_ready) begin
          fail("atomic lane held off with req_ready low");
        end else if (!dmem.req_refuse || (dmem.req_res != WAIT_ORDER)) begin
          int spare;
          bit room;

          spare = ATOMQ_ENTRIES - aq_busy_tb;
          room = req_cur.port_held ? (spare > 0) :
              (spare > int'(dmem.port_held_count) + aq_freed_tb);
          port_decisions++;
          if (room && dmem.req_refuse)
            fail($sformatf("atomic lane refused for %0d with %0d queue entries free, held %0d",
                           dmem.req_res, spare, req_cur.port_held));
          else if (!room && !dmem.req_refuse)
            fail($sformatf("atomic lane taken with %0d entries free, %0d held, %0d just freed",
                           spare, dmem.port_held_count, aq_freed_tb));
          else if (!room && (dmem.req_res != WAIT_PORT))
            fail($sformatf("atomic lane refused for %0d with the queue short", dmem.req_res));
          if (req_cur.port_held && dmem.req_refuse)
            fail("an atomic lane woken by a freed entry was refused for the queue again");
          if (dmem.req_refuse && (spare > 0)) port_reserved_refusals++;
          if (!dmem.req_refuse && req_cur.port_held) port_held_taken++;
        end
      end
      if (dmem.req_valid && dmem.req_ready && (req_cur.kind == DMEM_LOAD) && !dmem.req_refuse &&
          (aq_busy_tb == ATOMQ_ENTRIES))
        loads_past_full_queue++;

      // REQUEST HANDSHAKE
      if (dmem.req_valid && dmem.req_ready && hold_probe && (req_cur.line == hold_line)) begin
        if ((req_cur.kind != DMEM_LOAD) && (req_cur.warp == warp_id_t'(0))) begin
          if (dmem.req_refuse) begin
            hold_store_refusals++;
            if (hold_store_refusals == 1) hold_store_res = dmem.req_res;
          end else begin
            hold_store_taken_at = cycle;
            hold_free_at_take = u_dut.slot_freed;
          end
        end else if (req_cur.warp == warp_id_t'(1)) begin
          if (!dmem.req_refuse && (hold_first_load_at < 0)) hold_first_load_at = cycle;
        end else if (req_cur.kind == DMEM_LOAD) begin
          if (hold_probe_seen_at < 0) begin
            hold_probe_seen_at = cycle;
            hold_probe_hit = u_dut.hit;
          end
          if (dmem.req_refuse) begin
            hold_load_refused++;
            hold_load_res = dmem.req_res;
          end else begin
            hold_load_taken_at = cycle;
          end
        end
      end
      if (dmem.req_valid && dmem.req_ready) begin
        if (req_cur.held) begin
          held_tb--;
          if (dmem.req_refuse || !dmem.req_alloc) given_back++;
        end
        if (req_cur.port_held) begin
          port_held_tb--;
          if (dmem.req_refuse) port_given_back++;
        end
        if (timed_armed && (req_cur.kind != DMEM_LOAD) && (req_cur.line == timed_line)) begin
          if (timed_seen < 0) begin
            timed_seen = cycle;
            if (dmem.req_refuse) begin
              order_refused_at = cycle;
              order_res = dmem.req_res;
            end
          end else if (dmem.req_refuse) begin
            order_replay_refused = 1'b1;
          end else begin
            order_replay_at = cycle;
          end
        end
        if (race_armed && (req_cur.kind == DMEM_LOAD) && (req_cur.line == race_line) &&
            !dmem.req_refuse) begin
          race_load_at  = cycle;
          race_load_hit = u_dut.hit;
        end
        if (watch_on && (req_cur.kind != DMEM_LOAD) && (req_cur.line == watch_line)) begin
          if (dmem.req_refuse) watch_refused++;
          else if (hold_answers) fail("store accepted while its line still owed held answers");
          else watch_taken = 1'b1;
        end
        if (dmem.req_refuse) begin
          refusals[dmem.req_res]++;
          if (req_cur.kind == DMEM_LOAD) tag_busy[req_cur.tag] = 1'b0;
          // A held miss may be refused again only for a queued line or a full request table.
          if (req_cur.held && (dmem.req_res == WAIT_MSHR)) begin
            held_refused++;
            if (!u_dut.u_miss.mq_match && !u_dut.u_miss.prt_full)
              fail("a miss woken by a freed allocation was refused for the allocation again");
          end
          req_cur.port_held = 1'b0;
          if (hold_probe && (req_cur.kind != DMEM_LOAD) && (req_cur.line == hold_line) &&
              (req_cur.warp == warp_id_t'(0))) begin
            hold_store_q.push_back(req_cur);
          end else if ((req_cur.kind == DMEM_LOAD) && (dmem.req_res == WAIT_MSHR)) begin
            req_cur.held = 1'b0;
            mshr_wait_q.push_back(req_cur);
          end else if ((req_cur.kind == DMEM_ATOMIC) && (dmem.req_res == WAIT_PORT)) begin
            port_wait_q.push_back(req_cur);
          end else if (order_by_wake && (dmem.req_res == WAIT_ORDER)) begin
            order_waiter_q.push_back(req_cur);
          end else begin
            req_cur.held = 1'b0;
            retry_q.push_back(req_cur);
            retry_time_q.push_back(cycle + $urandom_range(3, 40));
          end
        end else begin
          if (req_cur.held) held_taken++;
          case (req_cur.kind)
            DMEM_LOAD: begin
              tag_line[req_cur.tag] = req_cur.line;
              watch_tag[req_cur.tag] = watch_taken && (req_cur.line == watch_line);
              if (reload_on && u_dut.hit) reload_hits++;
              for (int k = 0; k < WORDS; k++)
              tag_floor[req_cur.tag][k] = floor_of(req_cur.line * WORDS + k);
            end
            DMEM_STORE: begin
              store_t s;

              s.seq = op_seq;
              s.line = req_cur.line;
              s.wdata = req_cur.wdata;
              s.wstrb = req_cur.wstrb;
              s.warp = req_cur.warp;
              s.lanes = req_cur.lanes;
              s.last = req_cur.last;
              s.gen = req_cur.gen;
              s.pc = req_cur.pc;
              s.acked = 1'b0;
              for (int k = 0; k < WORDS; k++) begin
                if (req_cur.wstrb[k*4+:4] != '0) last_op[req_cur.line*WORDS+k] = op_seq;
              end
              foreach (rd_active[i]) begin
                if (rd_active[i] && (rd_line[i] == req_cur.line) && (i < 32))
                  fail("store accepted while a refill of its line is in flight");
              end
              op_seq++;
              st_axi.push_back(s);
              line_wr_pending[req_cur.line]++;
            end
            default: begin
              atomic_t a;

              a.seq = op_seq;
              a.word = req_cur.line * WORDS + int'(req_cur.word);
              a.op = req_cur.amo;
              a.data = req_cur.adata;
              a.warp = req_cur.warp;
              a.lane = req_cur.lane;
              a.tag = req_cur.tag;
              last_op[a.word] = op_seq;
              foreach (rd_active[i]) begin
                if (rd_active[i] && (rd_line[i] == req_cur.line) && (i < 32))
                  fail("atomic accepted while a refill of its line is in flight");
              end
              op_seq++;
              at_port.push_back(a);
              line_at_pending[req_cur.line]++;
              aq_busy_tb++;
              if (aq_busy_tb > aq_busy_max) aq_busy_max = aq_busy_tb;
            end
          endcase
        end
        req_active = 1'b0;
        dmem.req_valid <= 1'b0;
      end

      if (!req_active && (stream_mode || ($urandom_range(0, 3) != 0))) begin
        req_t r;
        bit   have;
        bit   directed;

        have = 1'b0;
        directed = 1'b0;
        if (snipe_on && (u_dut.u_miss.u_fill.fe_state_q == 2'd1) &&  // FE_LOAD
            (u_dut.u_miss.u_fill.fe_need_next == '0)) begin
          r = load_of(int'(u_dut.u_miss.u_fill.line_q[u_dut.u_miss.u_fill.fe_slot_q] - line_of(0)));
          have = 1'b1;
        end else if ((retry_q.size() != 0) && (retry_time_q[0] <= cycle)) begin
          r = retry_q.pop_front();
          void'(retry_time_q.pop_front());
          have = 1'b1;
        end else if (traffic_on) begin
          r = new_request();
          have = 1'b1;
        end else if (directed_q.size() != 0) begin
          r = directed_q.pop_front();
          have = 1'b1;
          directed = 1'b1;
        end
        if (have && (r.kind == DMEM_LOAD)) begin
          int t;

          t = free_tag();
          if (t < 0) begin
            have = 1'b0;
            if (directed) directed_q.push_front(r);
            if (r.held) begin
              retry_q.push_front(r);
              retry_time_q.push_front(cycle);
            end
          end else begin
            r.tag = dmem_tag_t'(t);
            tag_busy[t] = 1'b1;
          end
        end
        if (have) begin
          req_cur = r;
          req_active = 1'b1;
          drive_request(r);
        end
      end
      // WAKE-UPS OF MISS WAITERS
      begin
        int frees;

        frees = int'(dmem.wake_count[WAIT_MSHR]) + given_back_q;
        for (int k = 0; k < frees && mshr_wait_q.size() != 0; k++) begin
          req_t r;

          r = mshr_wait_q.pop_front();
          r.held = 1'b1;
          held_tb++;
          retry_q.push_front(r);
          retry_time_q.push_front(cycle);
        end
        given_back_q = given_back;
        given_back = 0;
      end

      // WAKE-UPS OF ORDER WAITERS
      if (hold_probe && (dmem.wake_count[WAIT_ORDER] != '0)) begin
        if ((hold_store_q.size() != 0) && (hold_store_time < 0)) begin
          hold_store_time = (hold_wake_at < 0) ? cycle + HOLD_DELAY : cycle;
          if (hold_wake_at < 0) hold_wake_at = cycle;
        end
        if (((hold_store_taken_at >= 0) || (hold_drop_at >= 0)) && (hold_release_wake_at < 0))
          hold_release_wake_at = cycle;
      end
      if ((hold_store_time >= 0) && (cycle >= hold_store_time) && (hold_store_q.size() != 0)) begin
        retry_q.push_front(hold_store_q.pop_front());
        retry_time_q.push_front(cycle);
        hold_store_time = -1;
      end
      dmem.order_drop <= hold_drop_req ? NUM_WARPS'(1) : '0;
      if (hold_drop_req) begin
        hold_drop_at  = cycle + 1;
        hold_drop_req = 1'b0;
      end
      if (dmem.wake_count[WAIT_ORDER] != '0) begin
        if ((order_waiter_q.size() != 0) && (order_wake_at < 0)) order_wake_at = cycle;
        while (order_waiter_q.size() != 0) begin
          retry_q.push_front(order_waiter_q.pop_back());
          retry_time_q.push_front(cycle);
        end
      end
      dmem.held_count <= HELD_W'(held_tb + given_back_q);

      // WAKE-UPS OF PORT WAITERS
      begin
        int frees;

        frees = int'(dmem.wake_count[WAIT_PORT]) + port_given_back_q;
        for (int k = 0; k < frees && port_wait_q.size() != 0; k++) begin
          req_t r;

          r = port_wait_q.pop_front();
          r.port_held = 1'b1;
          port_held_tb++;
          retry_q.push_front(r);
          retry_time_q.push_front(cycle);
        end
        port_given_back_q = port_given_back;
        port_given_back = 0;
      end
      dmem.port_held_count <= HELD_W'(port_held_tb + port_given_back_q);

      if (($urandom_range(0, 2999) == 0)) hot_base = $urandom_range(0, NLINES - 1);
      if ((cycle % 4000) == 0) begin
        mode = $urandom_range(0, 3);
        read_lat = (mode == 1) ? 200 : 60;
        write_lat = (mode == 2) ? 400 : 30;
        atom_lat = (mode == 3) ? 80 : 20;
      end

      // EXTERNAL WRITES BEHIND THE CACHE
      if (traffic_on && ($urandom_range(0, 49) == 0)) begin
        int w;

        w = $urandom_range(0, NWORDS - 1);
        mem_write(w, $urandom);
      end
      if (stream_writes && ($urandom_range(0, 3) == 0)) begin
        int w;

        w = STREAM_FIRST * WORDS + $urandom_range(0, 16 * WORDS - 1);
        mem_write(w, $urandom);
      end

      // FILL-SLOT PROBES
      if (u_dut.miss_take && u_dut.u_miss.slot_answered && u_dut.u_miss.slot_answer_merge &&
          u_dut.install_valid && (u_dut.u_miss.slot_count_q == 0) && (mshr_wait_q.size() != 0))
        merge_at_install++;
      if (u_dut.install_valid && u_dut.fence_stale) install_at_inval++;
      if (timed_armed && (slot_last_beat >= 0) && (slot_free_cycle < 0)) begin
        if (u_dut.ans_valid && u_dut.ans_ready) begin
          slot_answers++;
          slot_answer_cycle = cycle;
        end
        if (u_dut.slot_freed) slot_free_cycle = cycle;
      end
      if (race_armed && (race_ar >= 0) && u_dut.fence_stale && (race_inval < 0)) begin
        race_inval = cycle;
        for (int s = 0; s < u_dut.u_miss.u_fill.SLOTS; s++) begin
          if ((u_dut.u_miss.u_fill.state_q[s] == SLOT_FULL) &&
              (u_dut.u_miss.u_fill.line_q[s] == line_of(race_line)))
            race_slot_waiting = 1'b1;
        end
      end
      for (int s = 0; s < u_dut.u_miss.u_fill.SLOTS; s++) begin
        if (u_dut.u_chk.waiting_q[s] && (u_dut.u_chk.passed_q[s] > engine_waits_max))
          engine_waits_max = u_dut.u_chk.passed_q[s];
      end

      // AXI READ ADDRESS
      if (axi.ar_valid && axi.ar_ready) begin
        int id;
        int idx;

        id = int'(axi.ar_id);
        if (!line_in_range(
                axi.ar_addr
            ) || (axi.ar_addr[6:0] != 0) || (axi.ar_len != 8'd3) || (axi.ar_size != 3'd5) ||
                (axi.ar_burst != 2'b01))
          fail($sformatf("bad read burst %h len %0d", axi.ar_addr, axi.ar_len));
        else if (rd_active[id]) fail($sformatf("ARID %0d reused while in flight", id));
        else begin
          idx = line_idx(axi.ar_addr);
          if ((id < 32) && (line_wr_pending[idx] != 0))
            fail($sformatf("refill of line %0d read ahead of its pending write", idx));
          if ((id < 32) && (line_at_pending[idx] != 0))
            fail($sformatf("refill of line %0d read ahead of its pending atomic", idx));
          rd_active[id] = 1'b1;
          rd_epoch[id]  = epoch;
          epoch++;
          rd_line[id] = idx;
          rd_beat[id] = 0;
          rd_time[id] = stream_mode ? cycle + STREAM_LAT : cycle + $urandom_range(1, read_lat);
          if (stream_mode && (id < 32) && last_beat_new[id]) begin
            gap_count[(cycle - last_beat_cycle[id] < 7) ? cycle - last_beat_cycle[id] : 7]++;
            last_beat_new[id] = 1'b0;
          end
          if ((id < 32) && ar_due[id]) begin
            ar_due[id] = 1'b0;
            ar_checked++;
          end
          for (int k = 0; k < WORDS; k++) rd_snap[id][k] = mem_now(idx * WORDS + k);
          // Change the line behind the cache once the refill has read it, and time the store's
          // B response against the last beat the stream slave will send.
          if (race_armed && (idx == race_line) && (race_ar < 0)) begin
            race_ar = cycle;
            b_gate_at = cycle + STREAM_LAT + BEATS + b_gate_offset;
            mem_write(idx * WORDS, 32'hC0DE_0000 | 32'($urandom_range(0, 65535)));
          end
        end
      end
      axi.ar_ready <= stream_mode || ($urandom_range(0, 3) != 0);

      if (stream_mode && watch_done) begin
        stream_cycles++;
        if (axi.r_valid && axi.r_ready) stream_beats++;
      end
      if (stream_mode && u_dut.install_valid) begin
        int idx;
        int set;

        idx = int'(u_dut.install_line - line_of(0));
        set = idx % CACHE_SETS;
        stream_installs[idx]++;
        set_last[set][1] = set_last[set][0];
        set_last[set][0] = idx;
      end

      // MSHR REUSE AT THE R RATE
      // In the cycle after a last beat, with misses queued and every other MSHR busy, the queue
      // head must take that MSHR and its AR must leave in the next cycle.
      if (stream_mode) begin
        for (int i = 0; i < 32; i++) begin
          if (last_beat_new[i] && (last_beat_cycle[i] == cycle - 1) && !u_dut.u_miss.mq_empty &&
              (u_dut.u_miss.free_count_q == 1) && (u_dut.u_miss.slot_count_q != 0))
            ar_due[i] = 1'b1;
          if (ar_due[i] && (cycle - last_beat_cycle[i] > 2)) begin
            fail($sformatf("ARID %0d waited %0d cycles after its last beat with a miss queued", i,
                           cycle - last_beat_cycle[i]));
            ar_due[i] = 1'b0;
          end
        end
      end
      if (axi.r_valid && axi.r_ready && axi.r_last && (axi.r_id < 32)) begin
        if (timed_armed && (rd_line[axi.r_id] == timed_line) && (slot_last_beat < 0))
          slot_last_beat = cycle;
        if (race_armed && (rd_line[axi.r_id] == race_line) && (race_last < 0)) race_last = cycle;
        last_beat_cycle[axi.r_id] = cycle;
        last_beat_new[axi.r_id]   = stream_mode;
      end

      // AXI READ DATA, interleaved across IDs
      if (!axi.r_valid || axi.r_ready) begin
        int cand[$];

        cand.delete();
        if (axi.r_valid && axi.r_last) rd_active[int'(axi.r_id)] = 1'b0;
        foreach (rd_active[i])
        if (rd_active[i] && (rd_time[i] <= cycle) && (rd_beat[i] < 4)) cand.push_back(i);
        // The stream slave sends whole bursts back to back, oldest address first.
        if (stream_mode && (cand.size() != 0)) begin
          if (!(rd_active[stream_id] && (rd_beat[stream_id] > 0) && (rd_beat[stream_id] < 4))) begin
            stream_id = cand[0];
            foreach (cand[k]) if (rd_time[cand[k]] < rd_time[stream_id]) stream_id = cand[k];
          end
          cand.delete();
          cand.push_back(stream_id);
        end
        if ((cand.size() != 0) && (stream_mode || ($urandom_range(0, 4) != 0))) begin
          int id;

          id = cand[$urandom_range(0, cand.size()-1)];
          axi.r_valid <= 1'b1;
          axi.r_id    <= AXI_ID_W'(id);
          for (int k = 0; k < 8; k++) axi.r_data[k*32+:32] <= rd_snap[id][rd_beat[id]*8+k];
          axi.r_resp <= read_err(
              rd_line[id]
          ) [rd_beat[id]] ? (($urandom_range(
              0, 1
          ) != 0) ? AXI_RESP_SLVERR : AXI_RESP_DECERR) : AXI_RESP_OKAY;
          axi.r_last <= (rd_beat[id] == 3);
          if (timed_armed && (rd_beat[id] == 3) && (rd_line[id] == timed_line) && (timed_at < 0))
            timed_at = cycle + 1 + timed_offset;
          rd_beat[id]++;
          if (!stream_mode && ($urandom_range(0, 3) == 0)) begin
            rd_time[id] = cycle + $urandom_range(1, 8);
          end
        end else begin
          axi.r_valid <= 1'b0;
        end
      end

      // TIMED REQUEST
      // Driven after the read data, so that a request can meet the last beat being driven now.
      if (timed_armed && (timed_at >= 0) && (timed_seen < 0) && (cycle == timed_at - 1)) begin
        if (req_active) begin
          fail("the request port was busy when the timed request was due");
        end else begin
          req_cur = timed_req;
          req_active = 1'b1;
          drive_request(timed_req);
        end
      end

      // AXI WRITE ADDRESS AND DATA
      if (axi.aw_valid && axi.aw_ready) begin
        aw_t a;

        if (axi.aw_id != '0 || axi.aw_size != 3'd5 || axi.aw_burst != 2'b01)
          fail("bad write burst attributes");
        a.addr = axi.aw_addr;
        a.len  = int'(axi.aw_len);
        aw_q.push_back(a);
      end
      axi.aw_ready <= ($urandom_range(0, 2) != 0);
      if (axi.w_valid && axi.w_ready) begin
        w_data_q.push_back(axi.w_data);
        w_strb_q.push_back(axi.w_strb);
        if (axi.w_last != (aw_q.size() != 0 && w_data_q.size() == aw_q[0].len + 1))
          fail("WLAST does not match the burst length");
      end
      axi.w_ready <= ($urandom_range(0, 2) != 0);

      // Apply a whole burst once its address and data are in, then answer after a delay.
      if ((aw_q.size() != 0) && (w_data_q.size() >= aw_q[0].len + 1)) begin
        aw_t a;
        store_t s;
        int idx;
        int first;
        int lastb;

        a = aw_q.pop_front();
        if (st_axi.size() == 0) begin
          fail("write burst with no accepted store");
        end else begin
          s = st_axi.pop_front();
          idx = line_idx(a.addr);
          first = 4;
          lastb = 0;
          for (int b = 0; b < BEATS; b++) begin
            if (s.wstrb[b*32+:32] != '0) begin
              if (b < first) first = b;
              lastb = b;
            end
          end
          if ((idx != s.line) || (int'(a.addr[6:5]) != first) || (a.len != lastb - first) ||
              (a.addr[4:0] != 0))
            fail($sformatf("burst %h len %0d does not cover the store's bytes", a.addr, a.len));
          for (int b = 0; b <= a.len; b++) begin
            logic [AXI_DATA_W-1:0] data;
            logic [AXI_STRB_W-1:0] strb;
            int beat;

            data = w_data_q.pop_front();
            strb = w_strb_q.pop_front();
            beat = first + b;
            if (strb != s.wstrb[beat*32+:32]) fail("write strobes differ from the store");
            if (!write_err(idx)) begin
              for (int k = 0; k < 8; k++) begin
                int w;
                logic [31:0] value;

                if (strb[k*4+:4] == '0) continue;
                w = idx * WORDS + beat * 8 + k;
                value = mem_now(w);
                for (int j = 0; j < 4; j++) begin
                  if (strb[k*4+j]) value[j*8+:8] = data[(k*4+j)*8+:8];
                end
                mem_write(w, value);
              end
            end
          end
          for (int k = 0; k < WORDS; k++) begin
            if (s.wstrb[k*4+:4] != '0) begin
              op_ver[longint'(s.seq)*NWORDS+idx*WORDS+k] = vers[idx*WORDS+k].size() - 1;
            end
          end
          s.acked = 1'b0;
          st_done.push_back(s);
          b_time_q.push_back(cycle + $urandom_range(1, write_lat));
          b_err_q.push_back(write_err(idx));
        end
      end

      // WRITE RESPONSE, in order
      if (axi.b_valid && axi.b_ready) begin
        axi.b_valid <= 1'b0;
        if (b_gate && (race_b < 0)) race_b = cycle;
      end else if (!axi.b_valid && (b_time_q.size() != 0) &&
                   (b_gate ? ((b_gate_at >= 0) && (cycle >= b_gate_at - 1)) :
                             (b_time_q[0] <= cycle))) begin
        bit err;

        void'(b_time_q.pop_front());
        err = b_err_q.pop_front();
        axi.b_valid <= 1'b1;
        axi.b_id <= '0;
        axi.b_resp <= err ? (($urandom_range(
            0, 1
        ) != 0) ? AXI_RESP_SLVERR : AXI_RESP_DECERR) : (($urandom_range(
            0, 3
        ) == 0) ? AXI_RESP_EXOKAY : AXI_RESP_OKAY);
        foreach (st_done[i]) begin
          if (!st_done[i].acked) begin
            st_done[i].acked = 1'b1;
            line_wr_pending[st_done[i].line]--;
            break;
          end
        end
      end

      // ATOMIC PORT
      if (atom.req_valid && atom.req_ready) begin
        if (at_port.size() == 0) begin
          fail("atomic request with none accepted");
        end else begin
          atomic_t a;

          a = at_port.pop_front();
          if ((atom.req_op != a.op) || (atom.req_addr != BASE + a.word * 4) ||
              (atom.req_data != a.data) || (atom.req_id != {5'(a.warp), a.lane}))
            fail("atomic request differs from the accepted one");
          port_q.push_back(a);
          port_time_q.push_back(cycle + $urandom_range(1, atom_lat));
        end
      end
      atom.req_ready <= port_slow ? ($urandom_range(0, 99) < 4) : ($urandom_range(0, 2) != 0);
      if (atom.rsp_valid && atom.rsp_ready) begin
        atom.rsp_valid <= 1'b0;
        aq_busy_tb--;
        aq_freed_next = 1;
      end else if (!atom.rsp_valid && (port_q.size() != 0) && (port_time_q[0] <= cycle)) begin
        atomic_t    a;
        at_result_t e;
        int         id;

        a = port_q.pop_front();
        void'(port_time_q.pop_front());
        id = {5'(a.warp), a.lane};
        e.a = a;
        e.err = atom_err(a.word / WORDS);
        e.result = mem_now(a.word);
        if (!e.err) begin
          case (a.op)
            AMO_LR:  reservation[id] = a.word;
            AMO_SC: begin
              if (reservation[id] == a.word) mem_write(a.word, a.data);
              e.result = (reservation[id] == a.word) ? 32'd0 : 32'd1;
              reservation[id] = -1;
            end
            default: mem_write(a.word, amo_new(a.op, mem_now(a.word), a.data));
          endcase
          if (a.op != AMO_LR) begin
            for (int i = 0; i < 1024; i++)
            if (reservation[i] == a.word && i != id) reservation[i] = -1;
          end
        end
        op_ver[longint'(a.seq)*NWORDS+a.word] = vers[a.word].size() - 1;
        line_at_pending[a.word/WORDS]--;
        at_expect.push_back(e);
        atom.rsp_valid <= 1'b1;
        atom.rsp_data  <= e.err ? 32'hDEAD_BEEF : e.result;
        atom.rsp_err   <= e.err;
      end

      // INSTRUCTION REFILLS
      if (refill.req_valid && refill.req_ready) begin
        refill.req_valid <= 1'b0;
      end else if (!refill.req_valid && traffic_on && ($urandom_range(0, 29) == 0)) begin
        int id;

        id = $urandom_range(0, NUM_REFILL - 1);
        if (!rf_busy[id]) begin
          rf_busy[id] = 1'b1;
          rf_line[id] = $urandom_range(0, NLINES - 1);
          rf_beat[id] = 0;
          refill.req_valid <= 1'b1;
          refill.req_id <= 2'(id);
          refill.req_addr <= BASE + rf_line[id] * LINE_BYTES;
        end
      end
      if (refill.rsp_valid) begin
        int id;

        id = int'(refill.rsp_id);
        if (!rf_busy[id]) fail("refill data for an idle refill");
        else begin
          if (refill.rsp_err != read_err(rf_line[id]) [rf_beat[id]])
            fail("refill error flag wrong");
          if (!refill.rsp_err) begin
            for (int k = 0; k < 8; k++) begin
              if (!legal_value(
                      rf_line[id] * WORDS + rf_beat[id] * 8 + k, 0, refill.rsp_data[k*32+:32]
                  ))
                fail("refill data never held by memory");
            end
          end
          if (refill.rsp_last != (rf_beat[id] == 3)) fail("refill last flag wrong");
          rf_beat[id]++;
          if (rf_beat[id] == 4) begin
            rf_busy[id] = 1'b0;
            refills_done++;
          end
        end
      end
    end
  end

  // RUN
  task automatic do_reset(input int cycles);
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    model_reset();
    #1 rst_n = 1'b1;
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    op_seq = 0;
    epoch = 0;
    hot_base = 0;
    mode = 0;
    read_lat = 60;
    write_lat = 30;
    atom_lat = 20;
    traffic_on = 1'b0;
    hold_answers = 1'b0;
    stream_mode = 1'b0;
    stream_id = 0;
    watch_on = 1'b0;
    watch_done = 1'b0;
    watch_refused = 0;
    watch_taken = 1'b0;
    watch_checked = 0;
    reload_on = 1'b0;
    reload_hits = 0;
    ar_checked = 0;
    answers_steady = 1'b0;
    snipe_on = 1'b0;
    fence_stream = 1'b0;
    stream_writes = 1'b0;
    merge_at_install = 0;
    install_at_inval = 0;
    engine_waits_max = 0;
    watch_line = WATCH_LINE;
    timed_armed = 1'b0;
    order_by_wake = 1'b0;
    hold_probe = 1'b0;
    hold_store_time = -1;
    port_slow = 1'b0;
    aq_busy_max = 0;
    port_decisions = 0;
    port_held_taken = 0;
    port_reserved_refusals = 0;
    loads_past_full_queue = 0;
    hold_drop_req = 1'b0;
    hold_drop_at = -1;
    race_armed = 1'b0;
    b_gate = 1'b0;
    b_gate_at = -1;
    fences_started = 0;
    fence_start_cycle = -1;
    for (int k = 0; k < 8; k++) gap_count[k] = 0;
    for (int w = 0; w < NWORDS; w++) vers[w].push_back($urandom);
    model_reset();
    do_reset(4);
    traffic_on = 1'b1;
    repeat (RESET_CYCLE) @(posedge clk);

    // Reset in mid-traffic: the model drops everything in flight, as the memory system must.
    do_reset(3);
    repeat (RANDOM_CYCLES - RESET_CYCLE) @(posedge clk);

    traffic_on = 1'b0;
    drain("random traffic");
    $display("random traffic: %0d atomic lanes refused for the queue, %0d woken lanes taken",
             refusals[WAIT_PORT], port_held_taken);

    // ATOMICS AGAINST A SLOW PORT
    // The port takes a request in about 4% of cycles, so the queue fills. Refused lanes wait for
    // the port wake count and replay on the entry held for them, while fresh atomic lanes and
    // loads of other lines keep arriving and loads are still accepted.
    begin
      int refused_before;
      int held_before;
      int reserved_before;
      int loads_before;
      int decisions_before;

      fence_and_wait();
      refused_before = refusals[WAIT_PORT];
      held_before = port_held_taken;
      reserved_before = port_reserved_refusals;
      loads_before = loads_past_full_queue;
      decisions_before = port_decisions;
      aq_busy_max = 0;
      port_slow = 1'b1;
      for (int k = 0; k < SLOW_ATOMICS; k++) begin
        req_t r;

        r = blank_request(SLOW_ATOMIC_LINE + $urandom_range(0, 7));
        r.kind = DMEM_ATOMIC;
        r.amo = amo_op_e'($urandom_range(0, 10));
        r.word = 5'($urandom_range(0, WORDS - 1));
        r.lane = 5'(k % 32);
        r.warp = warp_id_t'($urandom_range(0, NUM_WARPS - 1));
        r.tag = dmem_tag_t'($urandom_range(0, 3));
        r.adata = (r.amo == AMO_LR) ? '0 : $urandom;
        directed_q.push_back(r);
        if ((k % 3) == 0) directed_q.push_back(load_of(SLOW_LOAD_LINE + $urandom_range(0, 19)));
      end
      drain("slow atomic port");
      port_slow = 1'b0;
      $display("slow atomic port: %0d decisions, %0d refusals (%0d with entries held), %0d woken",
               port_decisions - decisions_before, refusals[WAIT_PORT] - refused_before,
               port_reserved_refusals - reserved_before, port_held_taken - held_before);
      $display("slow atomic port: queue reached %0d of %0d, %0d loads accepted while it was full",
               aq_busy_max, ATOMQ_ENTRIES, loads_past_full_queue - loads_before);
      if (aq_busy_max != ATOMQ_ENTRIES) fail("the atomic queue never filled");
      if (refusals[WAIT_PORT] == refused_before) fail("no atomic lane was refused for the queue");
      if (port_held_taken == held_before) fail("no woken atomic lane took its held entry");
      if (port_reserved_refusals == reserved_before)
        fail("no fresh atomic lane was refused for an entry held for a woken one");
      if (loads_past_full_queue == loads_before) fail("no load was accepted past a full queue");
    end

    // STORE AGAINST A SLOT THAT OWES ANSWERS
    // Five loads merge into one refill of the watched line while the answers are held. The
    // output queue takes three, so the slot installs the line and still owes two. The store to
    // the line must be refused until the slot frees, and a load after it must read the store.
    fence_and_wait();
    stream_mode = 1'b1;
    hold_answers = 1'b1;
    for (int k = 0; k < 5; k++) directed_q.push_back(load_of(WATCH_LINE));
    begin
      int waited;

      waited = 0;
      while (!(u_dut.install_valid && (u_dut.install_line == line_of(WATCH_LINE))) &&
             (waited < 2000)) begin
        @(posedge clk);
        waited++;
      end
      if (waited >= 2000) fail("the watched line was never installed");
    end
    watch_on = 1'b1;
    watch_value = 32'h5A5A_0000 | 32'($urandom_range(0, 65535));
    directed_q.push_back(store_of(WATCH_LINE, watch_value));
    repeat (300) @(posedge clk);
    if (watch_refused == 0) fail("the store never met the slot that owed answers");
    hold_answers = 1'b0;
    stream_mode = 1'b0;
    drain("store against a slot");
    if (!watch_taken) fail("the store was never accepted");
    directed_q.push_back(load_of(WATCH_LINE));
    drain("load after the store");
    if (watch_checked != 1) fail("the load after the store was not checked");
    $display("store against a slot owing answers: refused %0d times, load after it checked",
             watch_refused);
    watch_on = 1'b0;
    watch_done = 1'b1;

    // FILLS AT THE FULL R RATE WITH ANSWERS HELD
    // Loads to distinct lines keep the miss queue full while the slave sends whole bursts back
    // to back. Answers are held off in stretches, one of them long enough to use up the spare
    // slots. The last lines are loaded again and must hit.
    fence_and_wait();
    for (int l = 0; l < NLINES; l++) stream_installs[l] = 0;
    stream_mode = 1'b1;
    for (int k = 0; k < STREAM_LINES; k++) directed_q.push_back(load_of(STREAM_FIRST + k));
    for (int phase = 0; (phase < 40) && (directed_q.size() != 0 || tags_busy()); phase++) begin
      hold_answers = 1'b1;
      repeat ((phase == 6) ? 400 : 28) @(posedge clk);
      hold_answers = 1'b0;
      repeat (36) @(posedge clk);
    end
    drain("stream");
    $display("stream: %0d R beats in %0d cycles", stream_beats, stream_cycles);
    stream_mode = 1'b0;
    for (int l = 0; l < NLINES; l++) begin
      bit streamed;

      streamed = (l >= STREAM_FIRST) && (l < STREAM_FIRST + STREAM_LINES);
      if (stream_installs[l] != (streamed ? 1 : 0))
        fail($sformatf("streamed line %0d installed %0d times", l, stream_installs[l]));
    end
    reload_on = 1'b1;
    for (int set = 0; set < CACHE_SETS; set++) begin
      for (int k = 0; k < 2; k++) directed_q.push_back(load_of(set_last[set][k]));
    end
    drain("reload");
    reload_on = 1'b0;
    $display("stream: %0d ARs checked against their last beat, %0d of %0d reloaded lines hit",
             ar_checked, reload_hits, 2 * CACHE_SETS);
    $display("stream: rlast to next AR of the ID, after 0 to 3 cycles: %0d %0d %0d %0d",
             gap_count[0], gap_count[1], gap_count[2], gap_count[3]);
    $display("stream: after 4 to 6 cycles: %0d %0d %0d, after 7 or more: %0d", gap_count[4],
             gap_count[5], gap_count[6], gap_count[7]);
    if (ar_checked < 50) fail("too few MSHR reuses checked in the stream");
    if (reload_hits != 2 * CACHE_SETS) fail("a line installed last in its set does not hit");

    // WAITING SLOTS UNDER A STREAM OF FOUR-ANSWER LINES
    // Answers are held while lines complete, so slots wait for the engine. Then every answer is
    // taken at once while each line carries four merged loads and the slave sends a line every
    // four cycles, so the engine frees just as a last beat arrives.
    fence_and_wait();
    stream_mode = 1'b1;
    hold_answers = 1'b1;
    for (int k = 0; k < 120; k++) begin
      for (int j = 0; j < 4; j++) directed_q.push_back(load_of(STREAM_FIRST + (k % 100)));
    end
    repeat (150) @(posedge clk);
    answers_steady = 1'b1;
    hold_answers = 1'b0;
    drain("four-answer stream");
    $display("four-answer stream: a waiting slot saw at most %0d takes of other slots",
             engine_waits_max);
    answers_steady = 1'b0;
    stream_mode = 1'b0;

    // MERGE IN THE INSTALL CYCLE WHILE SLOTS ARE SHORT
    // Held answers keep every slot busy after its MSHR frees, so misses wait for allocations.
    // Once answers flow, a load of the line the engine is about to install merges into the
    // slot in its install cycle, while its one answer leaves.
    fence_and_wait();
    stream_mode = 1'b1;
    hold_answers = 1'b1;
    for (int k = 0; k < 64; k++) directed_q.push_back(load_of(STREAM_FIRST + 100 + k));
    repeat (400) @(posedge clk);
    answers_steady = 1'b1;
    snipe_on = 1'b1;
    hold_answers = 1'b0;
    drain("merge at install");
    snipe_on = 1'b0;
    answers_steady = 1'b0;
    stream_mode = 1'b0;
    $display("merges into a slot in its install cycle with no slot free and a miss waiting: %0d",
             merge_at_install);
    if (merge_at_install == 0) fail("no merge met the install cycle of its slot");

    // INSTALLS IN THE INVALIDATION CYCLE
    // Fences follow each other back to back under a stream of misses while memory behind the
    // cache changes, so some installs land in the cycle a fence invalidates. Loads accepted
    // after each fence must read data no older than it.
    fence_and_wait();
    stream_mode = 1'b1;
    stream_writes = 1'b1;
    fence_stream = 1'b1;
    for (int k = 0; k < 600; k++) begin
      directed_q.push_back(load_of(STREAM_FIRST + $urandom_range(0, 15)));
    end
    while (directed_q.size() != 0) @(posedge clk);
    fence_stream = 1'b0;
    drain("installs against fences");
    stream_writes = 1'b0;
    stream_mode = 1'b0;
    $display("installs in the cycle of an invalidation: %0d", install_at_inval);
    if (install_at_inval == 0) fail("no install met an invalidation");

    // STORES AND ATOMICS AGAINST A SLOT THAT OWES ITS ANSWER
    // Warp 0 meets warp 1's miss in the cycle of the last beat, the install cycle and the one
    // after, and must wait for the order wake of the slot free.
    for (int atomic = 0; atomic < 2; atomic++) begin
      for (int offset = 0; offset < 3; offset++) begin
        string kind_name;

        kind_name = (atomic != 0) ? "atomic" : "store";
        slot_order_case($sformatf("slot order %s +%0d", kind_name, offset),
                        atomic ? DMEM_ATOMIC : DMEM_STORE, ORDER_LINE + 2 * offset + atomic, 1,
                        offset, 10);
      end
    end

    // STORE AGAINST A SLOT WHOSE MSHR HAS FREED
    slot_order_case("slot order after the MSHR free", DMEM_STORE, ORDER_LINE + 6, 2, 2, 8);

    // LINE HOLD AGAINST A LOAD AFTER A FENCE OR A STORE
    // Warp 1 misses the lock line and warp 0's release is refused for its slot. A fence ends as
    // the slot frees, or warp 2 stores to the line and evicts it, and warp 2 misses the line
    // again before the woken release replays. The miss must wait behind the release, which is
    // then accepted at its replay, and the end of the hold, by acceptance or by the drop of
    // warp 0, must wake the miss.
    order_hold_case("line hold, store", DMEM_STORE, 1'b0, 1'b0);
    order_hold_case("line hold, atomic", DMEM_ATOMIC, 1'b0, 1'b0);
    order_hold_case("line hold, dropped store", DMEM_STORE, 1'b1, 1'b0);
    order_hold_case("line hold, evicting store", DMEM_STORE, 1'b0, 1'b1);

    // FENCE COMPLETING IN THE CYCLE OF A LAST BEAT
    // The fence waits for a store whose B response is swept across the last beat of a miss
    // accepted after the fence started. The line changes behind the cache after its refill
    // read it, so a load after the fence must miss and read the new value.
    begin
      int meets;

      meets = 0;
      for (int offset = -4; offset <= 4; offset++) fence_race_case(offset, 1'b0, meets);
      $display("fence race: %0d of 9 runs invalidated in the cycle of the last beat", meets);
      if (meets == 0) fail("no fence completed in the cycle of the last beat");
    end

    // FENCE WHILE A FILLED SLOT WAITS FOR THE ENGINE
    // The same race with the fill engine held on the answers of another miss, so the slot of
    // the changed line is filled and waiting when the fence invalidates.
    begin
      int waits;

      waits = 0;
      for (int offset = 1; offset <= 4; offset++) fence_race_case(offset, 1'b1, waits);
      $display("fence race, engine busy: %0d of 4 runs invalidated while the slot waited", waits);
      if (waits == 0) fail("no fence met a filled slot waiting for the engine");
    end

    $display("loads %0d (%0d with error beats), stores %0d, atomics %0d, refills %0d, fences %0d",
             loads_done, loads_err, stores_done, atomics_done, refills_done, fences_done);
    $display("refusals: mshr %0d wtrack %0d order %0d port %0d", refusals[WAIT_MSHR],
             refusals[WAIT_WTRACK], refusals[WAIT_ORDER], refusals[WAIT_PORT]);
    $display("woken miss replays: %0d taken, %0d refused again for a queued line or full table",
             held_taken, held_refused);
    if (loads_done < 1000 || stores_done < 300 || atomics_done < 50 || fences_done < 5 ||
        held_taken == 0 || port_decisions < SLOW_ATOMICS)
      fail("too little traffic completed");
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED with %0d errors", errors);
    $finish;
  end

  task automatic drain(input string phase);
    int waited;

    waited = 0;
    while ((waited < DRAIN_LIMIT) && (req_active || (retry_q.size() != 0) || fence_busy ||
           (directed_q.size() != 0) || (mshr_wait_q.size() != 0) || (port_wait_q.size() != 0) ||
           (order_waiter_q.size() != 0) || (st_axi.size() != 0) ||
           (st_done.size() != 0) || (at_port.size() != 0) || (at_expect.size() != 0) ||
           (port_q.size() != 0) || refill.req_valid || tags_busy() || refills_busy())) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= DRAIN_LIMIT) begin
      $display("outstanding: req %0d retry %0d order %0d fence %0d st_axi %0d st_done %0d",
               req_active, retry_q.size(), order_waiter_q.size(), fence_busy, st_axi.size(),
               st_done.size());
      $display("  at_port %0d at_expect %0d port %0d refill %0d tags %0d refills %0d",
               at_port.size(), at_expect.size(), port_q.size(), refill.req_valid, tags_busy(),
               refills_busy());
      $display("  kind %0d line %0d", req_cur.kind, req_cur.line);
      fail($sformatf("requests still outstanding after the drain of %s", phase));
    end
  endtask

  // Three answers of a hit line fill the load output queue while the writeback port is held,
  // so the slot of warp 1's miss keeps its answers until the hold ends.
  task automatic slot_order_case(input string name, input dmem_kind_e kind, input int line,
                                 input int loads, input int offset, input int hold);
    int   waited;
    req_t r;

    fence_and_wait();
    directed_q.push_back(load_of(HIT_LINE));
    drain(name);
    stream_mode  = 1'b1;
    hold_answers = 1'b1;
    for (int k = 0; k < 3; k++) directed_q.push_back(load_of(HIT_LINE));
    waited = 0;
    while ((u_dut.out_count_q != 3) && (waited < 200)) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 200) fail($sformatf("%s: the output queue never filled", name));

    // Arm the timed request
    watch_on = 1'b1;
    watch_line = line;
    watch_taken = 1'b0;
    watch_checked = 0;
    watch_value = 32'hA5A5_0000 | 32'($urandom_range(0, 65535));
    r = store_of(line, watch_value);
    if (kind == DMEM_ATOMIC) begin
      r = blank_request(line);
      r.kind  = DMEM_ATOMIC;
      r.amo   = AMO_SWAP;
      r.adata = watch_value;
    end
    timed_req = r;
    timed_line = line;
    timed_offset = offset;
    timed_at = -1;
    timed_seen = -1;
    slot_last_beat = -1;
    slot_free_cycle = -1;
    slot_answers = 0;
    slot_answer_cycle = -1;
    order_refused_at = -1;
    order_wake_at = -1;
    order_replay_at = -1;
    order_replay_refused = 1'b0;
    order_by_wake = 1'b1;
    timed_armed = 1'b1;

    // Misses of warp 1
    for (int k = 0; k < loads; k++) begin
      r = load_of(line);
      r.warp = warp_id_t'(1);
      directed_q.push_back(r);
    end
    waited = 0;
    while ((slot_last_beat < 0) && (waited < 500)) begin
      @(posedge clk);
      waited++;
    end
    while (cycle < slot_last_beat + hold) @(posedge clk);
    hold_answers = 1'b0;
    drain(name);

    // Load after the write is answered
    r = load_of(line);
    directed_q.push_back(r);
    drain(name);
    timed_armed = 1'b0;
    order_by_wake = 1'b0;
    watch_on = 1'b0;
    watch_taken = 1'b0;
    stream_mode = 1'b0;

    $display("%s: last beat %0d, presented %0d, refused %0d, slot freed %0d, wake %0d, replay %0d",
             name, slot_last_beat, timed_seen, order_refused_at, slot_free_cycle, order_wake_at,
             order_replay_at);
    if (slot_last_beat < 0) fail($sformatf("%s: no last beat of the line", name));
    if (timed_seen - slot_last_beat != offset)
      fail($sformatf("%s: presented %0d cycles after the last beat, not %0d", name,
                     timed_seen - slot_last_beat, offset));
    if ((order_refused_at < 0) || (order_res != WAIT_ORDER))
      fail($sformatf("%s: the first presentation was not refused for order", name));
    if (slot_free_cycle <= slot_last_beat + hold)
      fail($sformatf("%s: the slot freed before the writeback port was released", name));
    if (slot_answers != loads)
      fail($sformatf("%s: the slot gave %0d answers, not %0d", name, slot_answers, loads));
    if (order_wake_at != slot_free_cycle + 1)
      fail($sformatf("%s: order wake in cycle %0d, slot freed in %0d", name, order_wake_at,
                     slot_free_cycle));
    if (order_wake_at <= slot_answer_cycle)
      fail($sformatf("%s: order wake before the last answer left the slot", name));
    if (order_replay_refused || (order_replay_at <= order_wake_at))
      fail($sformatf("%s: the replay was refused or came before its wake", name));
    if (watch_checked != 1) fail($sformatf("%s: the load after the write was not checked", name));
  endtask

  task automatic order_hold_case(input string name, input dmem_kind_e kind, input bit drop,
                                 input bit evict);
    int   waited;
    int   done_before;
    req_t r;

    fence_and_wait();
    hold_line = HOLD_LINE;
    hold_store_q.delete();
    hold_store_time = -1;
    hold_store_refusals = 0;
    hold_store_taken_at = -1;
    hold_free_at_take = 1'b0;
    hold_first_load_at = -1;
    hold_wake_at = -1;
    hold_probe_seen_at = -1;
    hold_probe_hit = 1'b0;
    hold_load_refused = 0;
    hold_load_taken_at = -1;
    hold_drop_req = 1'b0;
    hold_drop_at = -1;
    hold_release_wake_at = -1;
    hold_probe = 1'b1;
    order_by_wake = 1'b1;
    watch_on = !drop;
    watch_line = HOLD_LINE;
    watch_taken = 1'b0;
    watch_checked = 0;
    watch_value = 32'hC3C3_0000 | 32'($urandom_range(0, 65535));

    // Miss of warp 1, then the release of warp 0 against its MSHR
    r = load_of(HOLD_LINE);
    r.warp = warp_id_t'(1);
    directed_q.push_back(r);
    waited = 0;
    while ((hold_first_load_at < 0) && (waited < 200)) begin
      @(posedge clk);
      waited++;
    end
    r = store_of(HOLD_LINE, watch_value);
    if (kind == DMEM_ATOMIC) begin
      r = blank_request(HOLD_LINE);
      r.kind  = DMEM_ATOMIC;
      r.amo   = AMO_SWAP;
      r.adata = watch_value;
    end
    directed_q.push_back(r);
    waited = 0;
    while ((hold_store_refusals == 0) && (waited < 200)) begin
      @(posedge clk);
      waited++;
    end

    // A fence that ends as the slot frees, or a store of warp 2 after the free, then the miss of
    // warp 2. The store writes the release's value, so either order of the two reads the same.
    done_before = fences_done;
    fence_req = !evict;
    waited = 0;
    while (((hold_wake_at < 0) || (!evict && (fences_done == done_before))) && (waited < 2000))
    begin
      @(posedge clk);
      waited++;
    end
    if (evict) begin
      r = store_of(HOLD_LINE, watch_value);
      r.warp = warp_id_t'(2);
      directed_q.push_back(r);
    end
    r = load_of(HOLD_LINE);
    r.warp = warp_id_t'(2);
    directed_q.push_back(r);
    waited = 0;
    while ((hold_load_refused == 0) && (hold_load_taken_at < 0) && (waited < 200)) begin
      @(posedge clk);
      waited++;
    end
    if (drop) begin
      hold_drop_req = 1'b1;
      while (hold_drop_at < 0) @(posedge clk);
      hold_store_q.delete();
      hold_store_time = -1;
    end
    drain(name);
    if (!drop) begin
      directed_q.push_back(load_of(HOLD_LINE));
      drain(name);
    end
    hold_probe = 1'b0;
    order_by_wake = 1'b0;
    watch_on = 1'b0;
    watch_taken = 1'b0;

    $display("%s: refused %0d, wake %0d, load at %0d refused %0d, taken %0d, drop %0d, release %0d",
             name, hold_store_refusals, hold_wake_at, hold_probe_seen_at, hold_load_refused,
             hold_store_taken_at, hold_drop_at, hold_release_wake_at);
    if ((hold_store_refusals == 0) || (hold_store_res != WAIT_ORDER))
      fail($sformatf("%s: the release was not refused for order", name));
    if (hold_wake_at < 0) fail($sformatf("%s: the release was never woken", name));
    if ((hold_probe_seen_at < 0) || hold_probe_hit)
      fail($sformatf("%s: the load after the fence did not miss", name));
    if ((hold_load_refused == 0) || (hold_load_res != WAIT_ORDER))
      fail($sformatf("%s: the miss after the fence was not refused behind the held line", name));
    if (hold_load_taken_at < 0)
      fail($sformatf("%s: the miss behind the hold never replayed", name));
    if (drop) begin
      if (hold_store_refusals != 1)
        fail($sformatf("%s: the release was presented again before its drop", name));
      if (hold_release_wake_at != hold_drop_at + 1)
        fail($sformatf("%s: wake in cycle %0d after the drop in %0d", name,
                       hold_release_wake_at, hold_drop_at));
    end else begin
      if (hold_store_refusals != 1)
        fail($sformatf("%s: the woken release was refused %0d times", name,
                       hold_store_refusals));
      if ((hold_store_taken_at < 0) || (hold_store_taken_at <= hold_probe_seen_at))
        fail($sformatf("%s: the release was not accepted after the miss", name));
      if (hold_free_at_take)
        fail($sformatf("%s: a slot freed as the release was accepted", name));
      if (hold_release_wake_at != hold_store_taken_at + 1)
        fail($sformatf("%s: wake in cycle %0d after the acceptance in %0d", name,
                       hold_release_wake_at, hold_store_taken_at));
      if (hold_load_taken_at <= hold_store_taken_at)
        fail($sformatf("%s: the miss was accepted before the release", name));
      if (watch_checked != 2)
        fail($sformatf("%s: %0d loads after the release were checked, not 2", name,
                       watch_checked));
    end
  endtask

  task automatic fence_race_case(input int offset, input bit engine_busy, inout int hits);
    int    started;
    int    first_load;
    int    waited;
    string name;
    string note;
    req_t  r;

    if (engine_busy) name = $sformatf("fence race, engine busy, %0d", offset);
    else name = $sformatf("fence race %0d", offset);
    fence_and_wait();
    if (engine_busy) begin
      directed_q.push_back(load_of(HIT_LINE));
      drain(name);
      hold_answers = 1'b1;
      for (int k = 0; k < 3; k++) directed_q.push_back(load_of(HIT_LINE));
      waited = 0;
      while ((u_dut.out_count_q != 3) && (waited < 200)) begin
        @(posedge clk);
        waited++;
      end
      if (waited >= 200) fail($sformatf("%s: the output queue never filled", name));
    end
    stream_mode = 1'b1;
    b_gate = 1'b1;
    b_gate_at = -1;
    b_gate_offset = offset;
    race_line = RACE_LOAD_LINE;
    race_ar = -1;
    race_last = -1;
    race_inval = -1;
    race_b = -1;
    race_load_at = -1;
    race_slot_waiting = 1'b0;
    race_armed = 1'b1;

    // Store, then the fence
    directed_q.push_back(store_of(RACE_STORE_LINE, 32'($urandom)));
    while ((directed_q.size() != 0) || req_active) @(posedge clk);
    started = fences_started;
    fence_req = 1'b1;
    while (fences_started == started) @(posedge clk);

    // Misses after the fence started
    if (engine_busy) begin
      for (int k = 0; k < 2; k++) directed_q.push_back(load_of(RACE_BUSY_LINE));
      waited = 0;
      while (!(axi.r_valid && axi.r_ready && axi.r_last) && (waited < 200)) begin
        @(posedge clk);
        waited++;
      end
    end
    r = load_of(RACE_LOAD_LINE);
    r.warp = warp_id_t'(1);
    directed_q.push_back(r);
    if (engine_busy) begin
      while (fence_busy) @(posedge clk);
      hold_answers = 1'b0;
    end
    drain(name);
    first_load = race_load_at;
    b_gate = 1'b0;

    // Load after the fence
    watch_line = RACE_LOAD_LINE;
    watch_taken = 1'b1;
    watch_checked = 0;
    watch_value = mem_now(RACE_LOAD_LINE * WORDS);
    directed_q.push_back(load_of(RACE_LOAD_LINE));
    drain("load after the fence");
    watch_taken = 1'b0;
    race_armed = 1'b0;
    stream_mode = 1'b0;

    note = "";
    if (race_slot_waiting) note = ", slot waiting";
    $display("%s: load %0d, AR %0d, B %0d, last beat %0d, invalidation %0d%s", name, first_load,
             race_ar, race_b, race_last, race_inval, note);
    if (first_load <= fence_start_cycle)
      fail($sformatf("%s: the miss was accepted before the fence started", name));
    if ((race_last < 0) || (race_b - race_last != offset))
      fail($sformatf("%s: B response %0d cycles from the last beat", name, race_b - race_last));
    if (engine_busy ? race_slot_waiting : (race_inval == race_last)) hits++;
    if (race_load_hit) fail($sformatf("%s: the load after the fence hit", name));
    if (watch_checked != 1) fail($sformatf("%s: the load after the fence was not checked", name));
  endtask

  task automatic fence_and_wait();
    int done_before;

    done_before = fences_done;
    fence_req = 1'b1;
    while (fences_done == done_before) @(posedge clk);
  endtask

  function automatic line_addr_t line_of(input int idx);
    return line_addr_t'((BASE + idx * LINE_BYTES) >> LINE_OFF_W);
  endfunction

  function automatic req_t blank_request(input int idx);
    req_t r;

    r.kind = DMEM_LOAD;
    r.line = idx;
    r.tag = '0;
    r.wdata = '0;
    r.wstrb = '0;
    r.lanes = 32'h1;
    r.warp = '0;
    r.last = 1'b1;
    r.gen = '0;
    r.pc = 32'h100;
    r.amo = AMO_ADD;
    r.word = '0;
    r.lane = '0;
    r.adata = '0;
    r.held = 1'b0;
    r.port_held = 1'b0;
    return r;
  endfunction

  function automatic req_t load_of(input int idx);
    return blank_request(idx);
  endfunction

  function automatic req_t store_of(input int idx, input word_t value);
    req_t r;

    r = blank_request(idx);
    r.kind = DMEM_STORE;
    r.wdata[31:0] = value;
    r.wstrb[3:0] = 4'hF;
    return r;
  endfunction

  function automatic bit tags_busy();
    foreach (tag_busy[t]) if (tag_busy[t]) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit refills_busy();
    foreach (rf_busy[i]) if (rf_busy[i]) return 1'b1;
    return 1'b0;
  endfunction

endmodule
