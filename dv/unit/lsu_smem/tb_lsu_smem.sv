// Unit testbench of shared memory against a memory model and a model of its round timing.
module tb_lsu_smem;

  import sct_cfg_pkg::*;
  import sct_pkg::*;
  import sct_mem_pkg::*;

  localparam int unsigned WORDS_TOTAL = SMEM_BYTES / 4;
  localparam int unsigned STREAM = 64;
  localparam int unsigned HOLD_CYCLES = 300;
  localparam int unsigned RANDOM_OPS = 3000;
  localparam int unsigned DRAIN_LIMIT = 5000;
  localparam int unsigned HOLD_STREAM = 96;
  localparam int unsigned HOLD_PERIOD = 7;  // one held cycle in seven, so each is isolated

  // CLOCK AND RESET
  logic clk;
  logic rst_n;
  int   cycle;
  int   errors;

  initial clk = 1'b0;
  always #5 clk = !clk;

  // DUT
  logic                    free;
  logic                    start;
  lsu_inst_t               inst;
  lane_mask_t              lanes;
  warp_data_t              addr;
  warp_data_t              data;
  lsu_trap_t               trap;
  logic                    wb_valid;
  logic       [PART_W-1:0] wb_part;
  lsu_wb_t                 wb;
  lsu_trap_t               wb_trap;
  logic                    wb_gnt;
  logic                    round_strobe;
  logic                    busy_strobe;

  sct_lsu_smem u_dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .free_o    (free),
      .start_i   (start),
      .inst_i    (inst),
      .lanes_i   (lanes),
      .addr_i    (addr),
      .data_i    (data),
      .trap_i    (trap),
      .wb_valid_o(wb_valid),
      .wb_part_o (wb_part),
      .wb_o      (wb),
      .wb_trap_o (wb_trap),
      .wb_gnt_i  (wb_gnt),
      .round_o   (round_strobe),
      .busy_o    (busy_strobe)
  );

  function automatic void fail(input string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
    if (errors > 20) $fatal(1, "too many errors");
  endfunction

  // REQUESTS
  typedef struct {
    lsu_inst_t  inst;
    lane_mask_t lanes;
    warp_data_t addr;
    warp_data_t data;
    lsu_trap_t  trap;
  } req_t;

  typedef struct {
    req_t       req;
    warp_data_t value;
  } result_t;

  function automatic req_t make_req(input mem_kind_e kind, input mem_size_e size, input bit sign,
                                    input amo_op_e amo, input lane_mask_t mask);
    req_t r;

    r.inst              = '0;
    r.inst.warp         = warp_id_t'($urandom_range(NUM_WARPS - 1));
    r.inst.part         = part_of(r.inst.warp);
    r.inst.lwarp        = local_of(r.inst.warp);
    r.inst.mem.shared   = 1'b1;
    r.inst.mem.kind     = kind;
    r.inst.mem.size     = size;
    r.inst.mem.sign_ext = sign;
    r.inst.mem.amo      = amo;
    r.inst.rd           = reg_t'($urandom_range(1, 31));
    r.inst.rd_we        = 1'b1;
    r.inst.pc           = $urandom & 32'hFFFF_FFFC;
    r.inst.mask         = mask;
    r.lanes             = mask;
    for (int l = 0; l < WARP_SIZE; l++) begin
      r.addr[l] = '0;
      r.data[l] = $urandom;
    end
    r.trap       = '0;
    r.trap.warp  = r.inst.warp;
    r.trap.pc    = r.inst.pc;
    r.trap.mask  = $urandom & ~mask;
    r.trap.cause = (r.trap.mask == '0) ? CAUSE_NONE : CAUSE_SHARED_RANGE;
    return r;
  endfunction

  function automatic bit is_rmw(input req_t r);
    return (r.inst.mem.kind == MEM_AMO) ||
        ((r.inst.mem.kind == MEM_STORE) && (r.inst.mem.size != SIZE_WORD));
  endfunction

  // MEMORY MODEL
  // Instructions are performed whole and in hand-over order.
  logic [31:0] mem[WORDS_TOTAL];

  function automatic logic [31:0] amo_ref(input amo_op_e op, input logic [31:0] old,
                                          input logic [31:0] src);
    case (op)
      AMO_SWAP: return src;
      AMO_ADD:  return old + src;
      AMO_XOR:  return old ^ src;
      AMO_AND:  return old & src;
      AMO_OR:   return old | src;
      AMO_MIN:  return ($signed(old) < $signed(src)) ? old : src;
      AMO_MAX:  return ($signed(old) > $signed(src)) ? old : src;
      AMO_MINU: return (old < src) ? old : src;
      AMO_MAXU: return (old > src) ? old : src;
      default:  return 32'hDEAD_BEEF;
    endcase
  endfunction

  function automatic warp_data_t perform(input req_t r);
    warp_data_t value;

    for (int l = 0; l < WARP_SIZE; l++) begin
      int          w;
      int          off;
      logic [31:0] word;

      value[l] = '0;
      if (!r.lanes[l]) continue;
      w    = int'(r.addr[l] >> 2);
      off  = int'(r.addr[l][1:0]);
      word = mem[w];
      case (r.inst.mem.kind)
        MEM_LOAD: begin
          case (r.inst.mem.size)
            SIZE_BYTE: begin
              value[l] = 32'(word[off*8+:8]);
              if (r.inst.mem.sign_ext && word[off*8+7]) value[l][31:8] = '1;
            end
            SIZE_HALF: begin
              value[l] = 32'(word[off*8+:16]);
              if (r.inst.mem.sign_ext && word[off*8+15]) value[l][31:16] = '1;
            end
            default: value[l] = word;
          endcase
        end
        MEM_STORE: begin
          case (r.inst.mem.size)
            SIZE_BYTE: word[off*8+:8] = r.data[l][7:0];
            SIZE_HALF: word[off*8+:16] = r.data[l][15:0];
            default:   word = r.data[l];
          endcase
          mem[w] = word;
        end
        default: begin
          value[l] = word;
          mem[w]   = amo_ref(r.inst.mem.amo, word, r.data[l]);
        end
      endcase
    end
    return value;
  endfunction

  // TIMING MODEL
  // Rounds of an instruction from its first possible cycle, with the bank writes that a
  // read-modify-write round leaves for the next cycle.
  int model_last_round;  // cycle of the previous instruction's last round
  bit model_rmw_written;  // that round was a read-modify-write
  bit model_bank_written[32];
  int model_word_written[32];
  int model_rounds;

  function automatic int model_rounds_of(input req_t r, input int first);
    lane_mask_t pend;
    int         t;
    bit         atomic;
    bit         word_store;

    pend       = r.lanes;
    atomic     = (r.inst.mem.kind == MEM_AMO);
    word_store = (r.inst.mem.kind == MEM_STORE) && (r.inst.mem.size == SIZE_WORD);
    t          = first;
    if (first != model_last_round + 1) model_rmw_written = 0;
    while (pend != '0) begin
      lane_mask_t served;
      bit         written[32];
      int         word_of[32];

      served = '0;
      for (int b = 0; b < 32; b++) begin
        int lead;

        lead = -1;
        for (int l = 0; l < WARP_SIZE; l++) begin
          if (pend[l] && (r.addr[l][6:2] == 5'(b))) begin
            lead = l;
            break;
          end
        end
        if (lead < 0) continue;
        if (model_rmw_written && model_bank_written[b] &&
            (word_store || (int'(r.addr[lead] >> 2) != model_word_written[b]))) begin
          continue;
        end
        for (int l = 0; l < WARP_SIZE; l++) begin
          if (!pend[l] || (r.addr[l][6:2] != 5'(b))) continue;
          if (atomic ? (l == lead) : ((r.addr[l] >> 2) == (r.addr[lead] >> 2))) served[l] = 1'b1;
        end
      end
      for (int b = 0; b < 32; b++) written[b] = 0;
      for (int l = 0; l < WARP_SIZE; l++) begin
        if (served[l]) begin
          written[r.addr[l][6:2]] = 1;
          word_of[r.addr[l][6:2]] = int'(r.addr[l] >> 2);
        end
      end
      model_rmw_written = (served != '0) && is_rmw(r);
      for (int b = 0; b < 32; b++) begin
        model_bank_written[b] = written[b];
        model_word_written[b] = word_of[b];
      end
      if (served != '0) model_rounds++;
      pend = pend & ~served;
      model_last_round = t;
      t++;
    end
    return model_last_round;
  endfunction

  // DRIVER AND MONITOR
  req_t                   offer_q                                                [$];
  result_t                expect_q                                               [$];
  int                     handover_at                                            [$];
  int                     granted_at                                             [$];
  int                     gap_pct;  // chance of an idle cycle between hand-overs
  int                     grant_pct;
  bit                     grant_hold;
  bit                     hold_at                                                [int];
  bit                     held_now;
  int                     rounds_seen;
  int                     busy_seen;
  bit                     held_q;
  lsu_wb_t                held_wb;
  lsu_trap_t              held_trap;
  logic      [PART_W-1:0] held_part;

  always @(negedge clk) begin
    start <= 1'b0;
    if (rst_n && (offer_q.size() != 0) && free && ($urandom_range(99) >= gap_pct)) begin
      start <= 1'b1;
      inst  <= offer_q[0].inst;
      lanes <= offer_q[0].lanes;
      addr  <= offer_q[0].addr;
      data  <= offer_q[0].data;
      trap  <= offer_q[0].trap;
    end
    held_now = hold_at.exists(cycle);
    wb_gnt <= rst_n && wb_valid && !grant_hold && !held_now && ($urandom_range(99) < grant_pct);
  end

  function automatic void check_wb(input result_t e);
    lsu_inst_t i;

    i = e.req.inst;
    if (wb.warp != i.lwarp || wb_part != i.part || wb.rd != i.rd)
      fail("writeback of another instruction");
    if (wb.rd_we != (i.rd_we && (i.mem.kind != MEM_STORE))) fail("rd_we");
    if (wb.mask != ((i.mem.kind == MEM_STORE) ? '0 : e.req.lanes)) fail("writeback lanes");
    if (!wb.last || !wb.whole) fail("last or whole clear");
    if (wb.rclass != mem_class(i.mem.kind)) fail("retire class");
    if (wb_trap != e.req.trap) fail("failed lanes not carried to the writeback");
    for (int l = 0; l < WARP_SIZE; l++) begin
      if (wb.mask[l] && (wb.data[l] !== e.value[l])) begin
        fail($sformatf(
             "lane %0d: %h, expected %h (kind %0d size %0d addr %h)",
             l,
             wb.data[l],
             e.value[l],
             i.mem.kind,
             i.mem.size,
             e.req.addr[l]
             ));
      end
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      held_q <= 1'b0;
    end else begin
      if (start) begin
        if (!free) fail("hand-over while not free");
        expect_q.push_back('{req: offer_q[0], value: perform(offer_q[0])});
        handover_at.push_back(cycle);
        void'(offer_q.pop_front());
      end
      if (held_q) begin
        if (!wb_valid) fail("writeback withdrawn initial_value its grant");
        else if (wb != held_wb || wb_trap != held_trap || wb_part != held_part)
          fail("held writeback changed");
      end
      held_q    <= wb_valid && !wb_gnt;
      held_wb   <= wb;
      held_trap <= wb_trap;
      held_part <= wb_part;
      if (wb_valid && wb_gnt) begin
        if (expect_q.size() == 0) begin
          fail("writeback with no instruction held");
        end else begin
          check_wb(expect_q[0]);
          void'(expect_q.pop_front());
          granted_at.push_back(cycle);
        end
      end
      if (round_strobe) rounds_seen++;
      if (busy_strobe) busy_seen++;
    end
    cycle <= cycle + 1;
  end

  // HELPERS
  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic drain();
    int limit;

    limit = DRAIN_LIMIT;
    while ((offer_q.size() != 0 || expect_q.size() != 0 || wb_valid) && limit > 0) begin
      @(posedge clk);
      limit--;
    end
    if (limit == 0)
      fail($sformatf("no drain: %0d to offer, %0d held", offer_q.size(), expect_q.size()));
    wait_cycles(4);
  endtask

  task automatic clear_counts();
    handover_at.delete();
    granted_at.delete();
    rounds_seen  = 0;
    busy_seen    = 0;
    model_rounds = 0;
  endtask

  // Hand-over, round and grant cycles of the queued batch as the rules give them, with every
  // instruction offered back to back and every writeback granted when presented.
  task automatic check_timing(input string name, input req_t batch[$]);
    int h[$];
    int last[$];
    int busy;
    int expected_span;

    model_last_round  = -10;
    model_rmw_written = 0;
    for (int i = 0; i < batch.size(); i++) begin
      int first;

      if (i == 0) h.push_back(handover_at[0]);
      else if (i == 1) h.push_back(h[0] + 1);
      else h.push_back((h[i-1] + 1 > last[i-2] + 1) ? h[i-1] + 1 : last[i-2] + 1);
      first = (i == 0) ? h[i] + 1 : ((h[i] + 1 > last[i-1] + 1) ? h[i] + 1 : last[i-1] + 1);
      last.push_back(model_rounds_of(batch[i], first));
    end
    busy = last[batch.size()-1] + 1 - h[0];
    for (int i = 0; i < batch.size(); i++) begin
      if (handover_at[i] != h[i]) begin
        fail($sformatf(
             "%s: instruction %0d handed over in %0d, expected %0d", name, i, handover_at[i], h[i]
             ));
      end
      if (granted_at[i] != last[i] + 1) begin
        fail($sformatf(
             "%s: instruction %0d written back in %0d, expected %0d",
             name,
             i,
             granted_at[i],
             last[i] + 1
             ));
      end
    end
    expected_span = granted_at[batch.size()-1] - handover_at[0];
    $display("%s: %0d instructions, %0d rounds, writeback span %0d cycles", name, batch.size(),
             rounds_seen, expected_span);
    if (rounds_seen != model_rounds)
      fail($sformatf("%s: %0d rounds counted, expected %0d", name, rounds_seen, model_rounds));
    if (busy_seen != busy)
      fail($sformatf("%s: %0d busy cycles counted, expected %0d", name, busy_seen, busy));
  endtask

  task automatic run_batch(input string name, input req_t batch[$], input int extra_rounds);
    clear_counts();
    gap_pct   = 0;
    grant_pct = 100;
    foreach (batch[i]) offer_q.push_back(batch[i]);
    drain();
    check_timing(name, batch);
    // Directly from the stated costs: one cycle per round plus two of latency.
    if (granted_at[batch.size()-1] - handover_at[0] != batch.size() + extra_rounds + 1) begin
      fail($sformatf(
           "%s: span %0d, expected %0d",
           name,
           granted_at[batch.size()-1] - handover_at[0],
           batch.size() + extra_rounds + 1
           ));
    end
  endtask

  // GRANT HELD BY THE WRITEBACK PORT
  // On the Small build one LSU writeback register serves the partition, and the collector leaves
  // it full for a cycle when a writeback of another pipe takes the bank. The grant is then held
  // for single cycles. The model steps the waiting, round, data, gather and result registers by
  // the stated rules, with the same held cycles, for loads and word stores, whose rounds are the
  // most distinct words of one bank.
  function automatic int rounds_needed(input req_t r);
    int worst;

    worst = 0;
    for (int b = 0; b < 32; b++) begin
      int words[$];

      for (int l = 0; l < WARP_SIZE; l++) begin
        bit seen;

        if (!r.lanes[l] || (r.addr[l][6:2] != 5'(b))) continue;
        seen = 0;
        foreach (words[j]) if (words[j] == int'(r.addr[l] >> 2)) seen = 1;
        if (!seen) words.push_back(int'(r.addr[l] >> 2));
      end
      if (words.size() > worst) worst = words.size();
    end
    return worst;
  endfunction

  int model_handover[$];
  int model_grant   [$];
  int model_busy;
  int model_held_mid;  // held presentations with two or more instructions behind them
  int model_held_tail;

  task automatic model_held_stream(input int need[$], input int first);
    int n;
    int next_in;
    int wait_id;
    int round_id;
    int round_left;
    int data_id;
    bit data_last;
    int gather_id;
    int result_id;

    n = need.size();
    model_handover.delete();
    model_grant.delete();
    for (int i = 0; i < n; i++) model_grant.push_back(-1);
    model_rounds    = 0;
    model_busy      = 0;
    model_held_mid  = 0;
    model_held_tail = 0;
    next_in         = 0;
    wait_id         = -1;
    round_id        = -1;
    round_left      = 0;
    data_id         = -1;
    data_last       = 0;
    gather_id       = -1;
    result_id       = -1;
    for (int t = first; model_grant[n-1] < 0; t++) begin
      bit start;
      bit stall;
      bit round;
      bit last;
      bit round_free;
      bit take_wait;
      bit take_input;
      bit grant;
      int shown;
      int next_result;
      int next_gather;

      if (t > first + DRAIN_LIMIT) begin
        fail("held-grant model does not finish");
        return;
      end
      if ((wait_id >= 0) || (round_id >= 0) || (data_id >= 0) || (gather_id >= 0) ||
          (result_id >= 0))
        model_busy++;

      start = (next_in < n) && (wait_id < 0);
      stall = (gather_id >= 0) || ((result_id >= 0) && (data_id >= 0) && data_last);
      round = (round_id >= 0) && !stall;
      last  = round && (round_left == 1);
      if (result_id >= 0) shown = result_id;
      else if (gather_id >= 0) shown = gather_id;
      else if (data_last) shown = data_id;
      else shown = -1;
      grant = (shown >= 0) && !hold_at.exists(t);
      if (grant) model_grant[shown] = t;
      if ((shown >= 0) && !grant) begin
        if (shown < n - 2) model_held_mid++;
        else model_held_tail++;
      end
      if (round) model_rounds++;
      if (start) model_handover.push_back(t);

      next_result = result_id;
      next_gather = gather_id;
      if (result_id >= 0) begin
        if (data_last) next_gather = data_id;
        if (grant) next_result = -1;
      end else if (gather_id >= 0) begin
        if (grant) next_gather = -1;
      end else if (data_last && !grant) begin
        next_result = data_id;
      end
      result_id  = next_result;
      gather_id  = next_gather;
      data_id    = round ? round_id : -1;
      data_last  = last;
      round_free = (round_id < 0) || last;
      take_wait  = (wait_id >= 0) && round_free;
      take_input = start && round_free && (wait_id < 0);
      if (round) round_left--;
      if (take_wait) begin
        round_id   = wait_id;
        round_left = need[wait_id];
      end else if (take_input) begin
        round_id   = next_in;
        round_left = need[next_in];
      end else if (last) begin
        round_id = -1;
      end
      if (start && !take_input) wait_id = next_in;
      else if (take_wait) wait_id = -1;
      if (start) next_in++;
    end
  endtask

  task automatic run_held(input string name, input req_t batch[$], input bit isolated);
    int n;
    int span;
    int need [$];

    n = batch.size();
    foreach (batch[i]) need.push_back(rounds_needed(batch[i]));
    clear_counts();
    gap_pct   = 0;
    grant_pct = 100;
    foreach (batch[i]) offer_q.push_back(batch[i]);
    drain();
    model_held_stream(need, handover_at[0]);
    for (int i = 0; i < n; i++) begin
      if (handover_at[i] != model_handover[i])
        fail($sformatf(
             "%s: instruction %0d handed over in %0d, expected %0d",
             name,
             i,
             handover_at[i],
             model_handover[i]
             ));
      if (granted_at[i] != model_grant[i])
        fail($sformatf(
             "%s: instruction %0d written back in %0d, expected %0d",
             name,
             i,
             granted_at[i],
             model_grant[i]
             ));
    end
    if (rounds_seen != model_rounds)
      fail($sformatf("%s: %0d rounds counted, expected %0d", name, rounds_seen, model_rounds));
    if (busy_seen != model_busy)
      fail($sformatf("%s: %0d busy cycles counted, expected %0d", name, busy_seen, model_busy));
    span = granted_at[n-1] - handover_at[0];
    $display("%s: %0d instructions, %0d held presentations, writeback span %0d cycles", name, n,
             model_held_mid + model_held_tail, span);
    // Directly from the stated cost: two cycles for each isolated hold with rounds still to go,
    // and one for a hold of either of the last two writebacks, which leaves no round behind.
    if (isolated && (span != n + 1 + 2 * model_held_mid + model_held_tail))
      fail($sformatf(
           "%s: span %0d, expected %0d", name, span, n + 1 + 2 * model_held_mid + model_held_tail));
    hold_at.delete();
  endtask

  // Lanes in distinct banks, random rows
  function automatic warp_data_t spread_addr(input int size_bytes);
    warp_data_t a;
    int         perm[$];

    for (int b = 0; b < 32; b++) perm.push_back(b);
    perm.shuffle();
    for (int l = 0; l < WARP_SIZE; l++) begin
      a[l] = 32'($urandom_range(WORDS_TOTAL / 32 - 1) * 128 + perm[l] * 4);
      if (size_bytes == 1) a[l] += 32'($urandom_range(3));
      if (size_bytes == 2) a[l] += 32'($urandom_range(1) * 2);
    end
    return a;
  endfunction

  function automatic req_t random_req(input int window_words);
    req_t       r;
    int         pick;
    mem_size_e  size;
    lane_mask_t mask;

    mask = $urandom;
    if ($urandom_range(3) == 0) mask = '1;
    if (mask == '0) mask = 32'h1;
    pick = $urandom_range(99);
    size = mem_size_e'($urandom_range(2));
    if (pick < 40) r = make_req(MEM_LOAD, size, 1'($urandom), AMO_ADD, mask);
    else if (pick < 75) r = make_req(MEM_STORE, size, 1'b0, AMO_ADD, mask);
    else r = make_req(MEM_AMO, SIZE_WORD, 1'b0, amo_op_e'($urandom_range(2, 10)), mask);
    if (r.inst.mem.kind == MEM_AMO) size = SIZE_WORD;
    for (int l = 0; l < WARP_SIZE; l++) begin
      int w;

      w = $urandom_range(window_words - 1);
      if ($urandom_range(3) == 0) w = 5;
      r.addr[l] = 32'(w * 4);
      if (size == SIZE_BYTE) r.addr[l] += 32'($urandom_range(3));
      if (size == SIZE_HALF) r.addr[l] += 32'($urandom_range(1) * 2);
    end
    return r;
  endfunction

  // Word stores over the whole of shared memory, so that every word is defined.
  function automatic void fill_batch(ref req_t batch[$]);
    batch.delete();
    for (int i = 0; i < WORDS_TOTAL / WARP_SIZE; i++) begin
      req_t r;

      r = make_req(MEM_STORE, SIZE_WORD, 1'b0, AMO_ADD, '1);
      for (int l = 0; l < WARP_SIZE; l++) r.addr[l] = 32'((i * WARP_SIZE + l) * 4);
      batch.push_back(r);
    end
  endfunction

  // SEQUENCE
  initial begin
    req_t batch       [$];
    int   extra;
    int   first_cycle;

    rst_n      = 1'b0;
    cycle      = 0;
    errors     = 0;
    start      = 1'b0;
    wb_gnt     = 1'b0;
    gap_pct    = 0;
    grant_pct  = 100;
    grant_hold = 1'b0;
    wait_cycles(4);
    rst_n = 1'b1;

    // Conflict-free word stores over the whole memory
    fill_batch(batch);
    run_batch("fill", batch, 0);

    // Conflict-free loads, broadcast loads and word stores back to back
    batch.delete();
    for (int i = 0; i < STREAM; i++) begin
      req_t r;

      case (i % 3)
        0: r = make_req(MEM_LOAD, SIZE_WORD, 1'b0, AMO_ADD, '1);
        1: r = make_req(MEM_STORE, SIZE_WORD, 1'b0, AMO_ADD, '1);
        default: r = make_req(MEM_LOAD, SIZE_BYTE, 1'b1, AMO_ADD, $urandom | 32'h1);
      endcase
      r.addr = spread_addr(r.inst.mem.size == SIZE_BYTE ? 1 : 4);
      if (i % 7 == 3) begin
        for (int l = 0; l < WARP_SIZE; l++) r.addr[l] = r.addr[0];
      end
      batch.push_back(r);
    end
    run_batch("conflict-free stream", batch, 0);

    // k-way conflicts in one bank
    batch.delete();
    extra = 0;
    for (int k = 1; k <= 32; k = k * 2) begin
      for (int rep = 0; rep < 3; rep++) begin
        req_t r;
        int   bank;

        r    = make_req(rep == 1 ? MEM_STORE : MEM_LOAD, SIZE_WORD, 1'b0, AMO_ADD, '1);
        r.addr = spread_addr(4);
        bank = $urandom_range(31);
        for (int l = 0; l < WARP_SIZE; l++) begin
          if (l < k) r.addr[l] = 32'(((l * 3 + rep) % (WORDS_TOTAL / 32)) * 128 + bank * 4);
          else if (r.addr[l][6:2] == 5'(bank))
            r.addr[l] = r.addr[l] ^ 32'(((bank ^ (l % 32)) | 1) << 2);
        end
        batch.push_back(r);
      end
    end
    // Recount the degree from the addresses: the spread lanes moved out of the bank may meet.
    foreach (batch[i]) begin
      int worst;

      worst = 1;
      for (int b = 0; b < 32; b++) begin
        int words[$];

        words.delete();
        for (int l = 0; l < WARP_SIZE; l++) begin
          if (batch[i].addr[l][6:2] == 5'(b)) begin
            bit seen;

            seen = 0;
            foreach (words[j]) if (words[j] == int'(batch[i].addr[l] >> 2)) seen = 1;
            if (!seen) words.push_back(int'(batch[i].addr[l] >> 2));
          end
        end
        if (words.size() > worst) worst = words.size();
      end
      extra += worst - 1;
    end
    run_batch("k-way conflicts", batch, extra);

    // 32 lanes adding to one word
    begin
      req_t        r;
      logic [31:0] initial_value;
      logic [31:0] sum;

      batch.delete();
      r = make_req(MEM_AMO, SIZE_WORD, 1'b0, AMO_ADD, '1);
      for (int l = 0; l < WARP_SIZE; l++) begin
        r.addr[l] = 32'h0000_0240;
        r.data[l] = 32'(l + 1);
      end
      initial_value = mem[32'h240>>2];
      batch.push_back(r);
      batch.push_back(make_req(MEM_LOAD, SIZE_WORD, 1'b0, AMO_ADD, '1));
      for (int l = 0; l < WARP_SIZE; l++) batch[1].addr[l] = 32'h0000_0240;
      run_batch("32-lane add", batch, 31);
      sum = initial_value + 32'(WARP_SIZE * (WARP_SIZE + 1) / 2);
      if (mem[32'h240>>2] != sum) fail("model sum");
    end

    // A load lane deferred by the write of an atomic in the data stage, with a third instruction
    // waiting behind it
    begin
      req_t r;

      batch.delete();
      r = make_req(MEM_AMO, SIZE_WORD, 1'b0, AMO_ADD, 32'h1);
      r.addr[0] = 32'h0000_0400;
      batch.push_back(r);
      r = make_req(MEM_LOAD, SIZE_WORD, 1'b0, AMO_ADD, 32'h3);
      r.addr[0] = 32'h0000_0800;
      r.addr[1] = 32'h0000_0804;
      batch.push_back(r);
      r = make_req(MEM_LOAD, SIZE_WORD, 1'b0, AMO_ADD, 32'h1);
      r.addr[0] = 32'h0000_0400;
      batch.push_back(r);
      run_batch("deferred lane", batch, 1);
    end

    // Sub-word stores and atomics followed by reads of the same and other words of their banks
    batch.delete();
    for (int i = 0; i < 40; i++) begin
      req_t r;

      r = random_req(96);
      batch.push_back(r);
    end
    clear_counts();
    foreach (batch[i]) offer_q.push_back(batch[i]);
    drain();
    check_timing("read-modify-write mix", batch);

    // Conflict-free stream with the grant held for single cycles, as the Small LSU holds it
    batch.delete();
    for (int i = 0; i < HOLD_STREAM; i++) begin
      req_t r;

      r      = make_req((i % 4 == 1) ? MEM_STORE : MEM_LOAD, SIZE_WORD, 1'b0, AMO_ADD, '1);
      r.addr = spread_addr(4);
      batch.push_back(r);
    end
    @(negedge clk);
    for (int t = cycle; t < cycle + 4 * HOLD_STREAM; t++) begin
      if ((t - cycle) % HOLD_PERIOD == 3) hold_at[t] = 1'b1;
    end
    run_held("isolated grant holds", batch, 1'b1);

    @(negedge clk);
    for (int t = cycle; t < cycle + 4 * HOLD_STREAM; t++) begin
      if ($urandom_range(99) < 25) hold_at[t] = 1'b1;
    end
    run_held("random grant holds", batch, 1'b0);

    // The same with two- and three-way conflicts, so that the result register is full beside
    // rounds that are not the last
    batch.delete();
    for (int i = 0; i < HOLD_STREAM; i++) begin
      req_t r;

      r      = make_req((i % 4 == 1) ? MEM_STORE : MEM_LOAD, SIZE_WORD, 1'b0, AMO_ADD, '1);
      r.addr = spread_addr(4);
      for (int k = 1; k <= i % 3; k++) r.addr[k] = r.addr[0] ^ 32'(k << 7);
      batch.push_back(r);
    end
    @(negedge clk);
    for (int t = cycle; t < cycle + 6 * HOLD_STREAM; t++) begin
      if ($urandom_range(99) < 25) hold_at[t] = 1'b1;
    end
    run_held("conflicts with grant holds", batch, 1'b0);

    // Writeback grant held off with instructions waiting
    $display("grant held for %0d cycles", HOLD_CYCLES);
    clear_counts();
    grant_hold = 1'b1;
    for (int i = 0; i < 12; i++) offer_q.push_back(random_req(64));
    wait_cycles(HOLD_CYCLES);
    if (offer_q.size() == 0) fail("shared memory took every instruction with its writeback held");
    grant_hold = 1'b0;
    drain();

    // Random mixes with idle cycles and late grants
    $display("random mix");
    gap_pct   = 30;
    grant_pct = 60;
    for (int i = 0; i < RANDOM_OPS; i++) begin
      offer_q.push_back(random_req(i % 2 ? 64 : WORDS_TOTAL));
      if (offer_q.size() > 8) wait_cycles(8);
    end
    drain();

    // Resets in mid traffic, each followed by a hand-over in its first cycle
    for (int n = 0; n < 3; n++) begin
      $display("reset in mid traffic %0d", n);
      gap_pct   = 10;
      grant_pct = 50 + 20 * n;
      for (int i = 0; i < 40; i++) offer_q.push_back(random_req(64));
      wait_cycles(20 + 7 * n);
      @(negedge clk);
      rst_n = 1'b0;
      offer_q.delete();
      wait_cycles(3);
      expect_q.delete();
      @(negedge clk);
      if (wb_valid) fail("writeback presented in reset");
      fill_batch(batch);
      clear_counts();
      gap_pct   = 0;
      grant_pct = 100;
      foreach (batch[i]) offer_q.push_back(batch[i]);
      @(posedge clk);
      #1;
      rst_n = 1'b1;
      first_cycle = cycle;
      drain();
      if (handover_at.size() == 0 || handover_at[0] != first_cycle) begin
        fail("no hand-over in the first cycle after reset");
      end
      for (int i = 0; i < 200; i++) offer_q.push_back(random_req(WORDS_TOTAL));
      gap_pct   = 20;
      grant_pct = 70;
      drain();
    end

    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    #50000000;
    $fatal(1, "TEST FAILED: time-out");
  end

endmodule
