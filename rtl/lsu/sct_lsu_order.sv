// Memory order of the LSU, and the wake-ups and held allocations of its waiters on the L1D.
module sct_lsu_order
  import sct_cfg_pkg::*;
  import sct_pkg::*;
  import sct_mem_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    input logic     init_valid_i,
    input warp_id_t init_warp_i,

    // DROPPED ENTRIES
    input logic [NUM_WARPS-1:0][MEM_SLOTS-1:0] drop_entry_i,
    input logic [NUM_WARPS-1:0]                drop_warp_i,

    // CHECK STAGE
    input  warp_id_t local_warp_i,
    input  mem_seq_t local_seq_i,
    output logic     local_ok_o,    // may take a local step

    // LINE REQUEST STAGE
    input  warp_id_t   req_warp_i,
    input  mem_seq_t   req_seq_i,
    input  dmem_kind_e req_kind_i,
    input  logic       req_go_i,    // offered to the L1D
    input  logic       refuse_i,
    input  logic       behind_i,    // refused behind an older instruction
    input  logic       accept_i,    // the instruction's last lanes are accepted
    output logic       order_ok_o,

    output logic [NUM_WARPS-1:0] wake_o,

    sct_dmem_if.lsu dmem
);

  mem_seq_t next_q[NUM_WARPS];  // oldest unaccepted number per warp
  mem_seq_t local_next;

  // ORDER AT THE LOCAL STEPS
  // A local step is an acceptance, so it is taken only by the warp's oldest instruction. The
  // acceptance of this cycle counts, so an instruction right behind another loses no cycle.
  assign local_next = next_q[local_warp_i] + mem_seq_t'(accept_i && (req_warp_i == local_warp_i));
  assign local_ok_o = (local_seq_i == local_next);

  // ORDER AT THE L1D
  // Only the warp's oldest unaccepted instruction reaches the L1D. A later one is refused at the
  // staging register, because an older refusal is known only once the L1D has decided it.
  assign order_ok_o = (req_seq_i == next_q[req_warp_i]);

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

  assign res_ref = refuse_i && !behind_i;

  sct_sched_age #(
      .SLOTS(NUM_WARPS)
  ) u_wait_age (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .young_valid_i(res_ref),
      .young_slot_i (req_warp_i),
      .request_i    ('0),
      .grant_o      (wait_grant),
      .older_o      (wait_older)
  );

  function automatic logic [WAKE_W-1:0] freed_of(input wait_res_e res,
                                                 input logic [WAKE_W-1:0] count[NUM_WAIT_RES]);
    return (32'(res) < NUM_WAIT_RES) ? count[res] : '0;
  endfunction

  // Warps of a mask that wait on, or were woken for, one resource
  function automatic logic [RANK_W-1:0] count_on(input logic [NUM_WARPS-1:0] warps,
                                                 input wait_res_e res_of[NUM_WARPS],
                                                 input wait_res_e res);
    logic [RANK_W-1:0] count;
    count = '0;
    for (int w = 0; w < NUM_WARPS; w++) count = count + RANK_W'(warps[w] && (res_of[w] == res));
    return count;
  endfunction

  assign waiting = wait_q & ~drop_warp_i;

  always_comb begin
    for (int r = 0; r < NUM_WAIT_RES; r++) freed[r] = dmem.wake_count[r] + returned_q[r];
  end

  // A waiter's rank is the count of older waiters on its resource.
  for (genvar w = 0; w < NUM_WARPS; w++) begin : g_wait
    logic [RANK_W-1:0] rank;

    assign rank = count_on(waiting & wait_older[w], wait_res_q, wait_res_q[w]);
    assign woken[w] = waiting[w] && (WAKE_W'(rank) < freed_of(wait_res_q[w], freed));
  end

  // The waiters are counted for every resource ahead of the L1D's decision, which then only
  // selects the resource of its refusal.
  always_comb begin
    for (int r = 0; r < NUM_WAIT_RES; r++) begin
      arrive_woken_of[r] = WAKE_W'(count_on(waiting, wait_res_q, wait_res_e'(r))) < freed[r];
    end
    arrive_woken = 1'b0;
    for (int r = 0; r < NUM_WAIT_RES; r++) begin
      if (dmem.req_res == wait_res_e'(r)) arrive_woken = arrive_woken_of[r];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wait_q <= '0;
      wake_q <= '0;
    end else begin
      wait_q <= wait_q & ~woken & ~drop_warp_i;
      wake_q <= woken;
      if (res_ref) begin
        wait_q[req_warp_i] <= !arrive_woken;
        wake_q[req_warp_i] <= arrive_woken;
      end
      if (init_valid_i) begin
        wait_q[init_warp_i] <= 1'b0;
        wake_q[init_warp_i] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (res_ref) wait_res_q[req_warp_i] <= dmem.req_res;
  end

  // WAKES GIVEN BACK
  // A woken replay that is dropped, or whose request is decided without taking an entry of the
  // resource it was woken for, gives its wake back to the next waiter. Without this an abort,
  // or a refusal for another reason, would leave the other waiters with no free to wake them.
  logic      [NUM_WARPS-1:0] woke_q;
  wait_res_e                 woke_res_q[NUM_WARPS];
  mem_seq_t                  woke_seq_q[NUM_WARPS];
  logic      [NUM_WARPS-1:0] woke_set;
  logic      [NUM_WARPS-1:0] woke_end;
  logic      [NUM_WARPS-1:0] give_back;
  logic                      req_took;

  always_comb begin
    case (woke_res_q[req_warp_i])
      WAIT_MSHR:   req_took = !dmem.req_refuse && dmem.req_alloc;
      WAIT_WTRACK: req_took = !dmem.req_refuse && (req_kind_i == DMEM_STORE);
      default:     req_took = 1'b1;
    endcase
  end

  always_comb begin
    for (int w = 0; w < NUM_WARPS; w++) begin
      logic decided;
      decided = req_go_i && dmem.req_ready && (req_warp_i == warp_id_t'(w)) &&
          (req_seq_i == woke_seq_q[w]);
      woke_set[w] = woken[w] && !drop_warp_i[w];
      woke_end[w] = woke_q[w] && (decided || drop_entry_i[w][mem_slot_of(woke_seq_q[w])]);
      give_back[w] = woke_end[w] && !(decided && req_took);
    end
    if (res_ref && arrive_woken) woke_set[req_warp_i] = 1'b1;
    if (init_valid_i) begin
      woke_set[init_warp_i]  = 1'b0;
      woke_end[init_warp_i]  = woke_q[init_warp_i];
      give_back[init_warp_i] = 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      woke_q <= '0;
      for (int r = 0; r < NUM_WAIT_RES; r++) returned_q[r] <= '0;
    end else begin
      woke_q <= (woke_q & ~woke_end) | woke_set;
      for (int r = 0; r < NUM_WAIT_RES; r++) begin
        returned_q[r] <= WAKE_W'(count_on(give_back, woke_res_q, wait_res_e'(r)));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int w = 0; w < NUM_WARPS; w++) begin
      if (woke_set[w]) begin
        woke_res_q[w] <= (res_ref && (req_warp_i == warp_id_t'(w))) ? dmem.req_res : wait_res_q[w];
        woke_seq_q[w] <= next_q[w];
      end
    end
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
      hold_wake[w] = woken[w] && (wait_res_q[w] == WAIT_MSHR) && !drop_warp_i[w];
      hold_drop[w] = hold_q[w] && drop_warp_i[w];
    end
    if (init_valid_i) begin
      hold_wake[init_warp_i] = 1'b0;
      hold_drop[init_warp_i] = hold_q[init_warp_i];
    end
  end

  assign hold_decided = req_go_i && dmem.req_ready && hold_q[req_warp_i] &&
      (req_seq_i == hold_seq_q[req_warp_i]) && !hold_drop[req_warp_i];
  assign hold_arrive = res_ref && arrive_woken && (dmem.req_res == WAIT_MSHR) &&
      !hold_wake[req_warp_i] &&
      !(init_valid_i && (init_warp_i == req_warp_i));

  always_comb begin
    hold_set = hold_wake;
    hold_end = hold_drop;
    if (hold_arrive) hold_set[req_warp_i] = 1'b1;
    if (hold_decided) hold_end[req_warp_i] = 1'b1;
  end

  // Only the request in the staging register can start or end a hold on the L1D's decision of
  // this cycle. The count is summed without it, and the decision selects one step up or down.
  assign held_base = held_count_q - HELD_W'($countones(hold_drop)) + HELD_W'($countones(hold_wake));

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

  assign dmem.req_held   = hold_q[req_warp_i] && (req_seq_i == hold_seq_q[req_warp_i]);
  // An allocation given back stays reserved until the next waiter holds it.
  assign dmem.held_count = held_count_q + HELD_W'(returned_q[WAIT_MSHR]);

  // HELD TRACKER ENTRIES
  // A woken store holds a tracker entry until the first request of its replay is decided, so
  // the hold covers the first line only and a second line of the store is a fresh request.
  logic     [NUM_WARPS-1:0] wt_hold_q;
  mem_seq_t                 wt_hold_seq_q   [NUM_WARPS];
  logic     [NUM_WARPS-1:0] wt_hold_wake;
  logic     [NUM_WARPS-1:0] wt_hold_drop;
  logic                     wt_hold_arrive;
  logic                     wt_hold_decided;
  logic     [NUM_WARPS-1:0] wt_hold_set;
  logic     [NUM_WARPS-1:0] wt_hold_end;
  logic     [ HELD_W-1:0]   wt_held_count_q;
  logic     [ HELD_W-1:0]   wt_held_base;

  always_comb begin
    for (int w = 0; w < NUM_WARPS; w++) begin
      wt_hold_wake[w] = woken[w] && (wait_res_q[w] == WAIT_WTRACK) && !drop_warp_i[w];
      wt_hold_drop[w] = wt_hold_q[w] && drop_warp_i[w];
    end
    if (init_valid_i) begin
      wt_hold_wake[init_warp_i] = 1'b0;
      wt_hold_drop[init_warp_i] = wt_hold_q[init_warp_i];
    end
  end

  assign wt_hold_decided = req_go_i && dmem.req_ready && wt_hold_q[req_warp_i] &&
      (req_seq_i == wt_hold_seq_q[req_warp_i]) && !wt_hold_drop[req_warp_i];
  assign wt_hold_arrive = res_ref && arrive_woken && (dmem.req_res == WAIT_WTRACK) &&
      !wt_hold_wake[req_warp_i] &&
      !(init_valid_i && (init_warp_i == req_warp_i));

  always_comb begin
    wt_hold_set = wt_hold_wake;
    wt_hold_end = wt_hold_drop;
    if (wt_hold_arrive) wt_hold_set[req_warp_i] = 1'b1;
    if (wt_hold_decided) wt_hold_end[req_warp_i] = 1'b1;
  end

  assign wt_held_base = wt_held_count_q - HELD_W'($countones(wt_hold_drop)) +
      HELD_W'($countones(wt_hold_wake));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wt_hold_q       <= '0;
      wt_held_count_q <= '0;
    end else begin
      wt_hold_q <= (wt_hold_q & ~wt_hold_end) | wt_hold_set;
      if (wt_hold_arrive && !wt_hold_decided) wt_held_count_q <= wt_held_base + HELD_W'(1);
      else if (wt_hold_decided && !wt_hold_arrive) wt_held_count_q <= wt_held_base - HELD_W'(1);
      else wt_held_count_q <= wt_held_base;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int w = 0; w < NUM_WARPS; w++) begin
      if (wt_hold_set[w]) wt_hold_seq_q[w] <= next_q[w];
    end
  end

  assign dmem.req_wt_held   = wt_hold_q[req_warp_i] && (req_seq_i == wt_hold_seq_q[req_warp_i]);
  assign dmem.wt_held_count = wt_held_count_q + HELD_W'(returned_q[WAIT_WTRACK]);

  // OLDEST UNACCEPTED NUMBER
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int w = 0; w < NUM_WARPS; w++) next_q[w] <= '0;
    end else begin
      if (accept_i) next_q[req_warp_i] <= next_q[req_warp_i] + 1'b1;
      if (init_valid_i) next_q[init_warp_i] <= '0;
    end
  end

  assign wake_o = wake_q;

endmodule
