// Memory order of the LSU, and the wake-ups and held units of its waiters.
module sct_lsu_order
  import sct_cfg_pkg::*;
  import sct_pkg::*;
  import sct_mem_pkg::*;
  import sct_lsu_pkg::*;
#(
    parameter int unsigned UNIT_W = 3
) (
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
    input  logic       req_go_i,        // offered to the L1D
    input  logic       refuse_i,
    input  wait_res_e  refuse_res_i,
    input  logic       local_refuse_i,  // refused before anything of it is recorded
    input  wait_res_e  local_res_i,
    input  logic       accept_i,        // the instruction's last lanes are accepted
    output logic       order_ok_o,

    // UNITS OF THE LSU
    input  logic     [UNIT_W-1:0] unit_free_i[LSU_UNITS],
    input  warp_id_t              unit_warp_i[LSU_UNITS],  // instruction that can take a unit
    input  mem_seq_t              unit_seq_i [LSU_UNITS],
    input  logic                  unit_step_i[LSU_UNITS],  // it takes its local step
    output logic                  unit_held_o[LSU_UNITS],  // a unit is held for it
    output logic                  unit_room_o[LSU_UNITS],  // any other one may take a unit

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
  // Only the oldest instruction of a warp waits on a resource, so there is one waiter per warp.
  // Each cycle the oldest waiters on a resource of the L1D are woken, as many as the L1D freed
  // entries of it and the woken replays gave back, and those on a unit of the LSU as many as
  // its free units beyond the held ones. A refusal of this cycle takes part as the youngest
  // waiter. A waiter dropped in this cycle takes no wake.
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
  logic       [   UNIT_W-1:0]            unit_spare   [LSU_UNITS];  // free units beyond the held
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [NUM_WARPS-1:0]            wait_grant;  // the order alone is used
  /* verilator lint_on UNUSEDSIGNAL */

  assign res_ref = refuse_i && (refuse_res_i != WAIT_BEHIND);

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

  function automatic logic [NUM_WARPS-1:0] waits_on(input wait_res_e res_of[NUM_WARPS],
                                                    input wait_res_e res);
    logic [NUM_WARPS-1:0] warps;
    for (int w = 0; w < NUM_WARPS; w++) warps[w] = (res_of[w] == res);
    return warps;
  endfunction

  function automatic wait_res_e unit_res(input int unsigned unit);
    return (unit == UNIT_BANK) ? WAIT_BANK : WAIT_SLOT;
  endfunction

  function automatic logic is_unit(input wait_res_e res);
    return (res == WAIT_BANK) || (res == WAIT_SLOT);
  endfunction

  assign waiting = wait_q & ~drop_warp_i;

  always_comb begin
    for (int r = 0; r < NUM_WAIT_RES; r++) freed[r] = dmem.wake_count[r] + returned_q[r];
    for (int u = 0; u < LSU_UNITS; u++) freed[unit_res(u)] = WAKE_W'(unit_spare[u]);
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
      if (refuse_res_i == wait_res_e'(r)) arrive_woken = arrive_woken_of[r];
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
    if (res_ref) wait_res_q[req_warp_i] <= refuse_res_i;
  end

  // WAKES GIVEN BACK
  // A woken replay that is dropped, or whose request is decided without taking an entry of the
  // L1D resource it was woken for, gives its wake back to the next waiter. Without this an
  // abort, or a refusal for another reason, would leave the other waiters with no free to wake
  // them. The units of the LSU are counted from their state, so they need no wake given back.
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
      WAIT_PORT:   req_took = !dmem.req_refuse && (req_kind_i == DMEM_ATOMIC);
      default:     req_took = 1'b1;
    endcase
  end

  always_comb begin
    for (int w = 0; w < NUM_WARPS; w++) begin
      logic decided;
      decided = req_go_i && dmem.req_ready && (req_warp_i == warp_id_t'(w)) &&
          (req_seq_i == woke_seq_q[w]);
      woke_set[w] = woken[w] && !drop_warp_i[w] && !is_unit(wait_res_q[w]);
      woke_end[w] = woke_q[w] && (decided || drop_entry_i[w][mem_slot_of(woke_seq_q[w])]);
      give_back[w] = woke_end[w] && !(decided && req_took);
    end
    if (res_ref && arrive_woken && !is_unit(refuse_res_i)) woke_set[req_warp_i] = 1'b1;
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
        woke_res_q[w] <= (res_ref && (req_warp_i == warp_id_t'(w))) ? refuse_res_i : wait_res_q[w];
        woke_seq_q[w] <= next_q[w];
      end
    end
  end

  // HELD UNITS OF THE L1D
  // A woken waiter holds a unit until the first request of its replay is decided, so a fresh
  // request cannot take the unit that woke it. The L1D counts the units freed in the previous
  // cycle as held too, because they are handed out only now, and a wake given back stays
  // counted until the next waiter holds it.
  logic                    req_decided;
  logic [   NUM_WARPS-1:0] hold_wake         [NUM_WAIT_RES];
  logic [NUM_WAIT_RES-1:0] hold_arrive_of;
  logic [      HELD_W-1:0] held_count_q;
  logic [      HELD_W-1:0] wt_held_count_q;
  logic [      HELD_W-1:0] port_held_count_q;
  logic                    mshr_held;
  logic                    wt_held;
  logic                    port_held;
  // The hold flags are read by the checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [   NUM_WARPS-1:0] hold_q;
  logic [   NUM_WARPS-1:0] hold_set;
  logic [   NUM_WARPS-1:0] wt_hold_q;
  logic [   NUM_WARPS-1:0] wt_hold_set;
  logic [   NUM_WARPS-1:0] port_hold_q;
  logic [   NUM_WARPS-1:0] port_hold_set;
  /* verilator lint_on UNUSEDSIGNAL */

  assign req_decided = req_go_i && dmem.req_ready;

  always_comb begin
    for (int r = 0; r < NUM_WAIT_RES; r++) begin
      for (int w = 0; w < NUM_WARPS; w++) begin
        hold_wake[r][w] = woken[w] && (wait_res_q[w] == wait_res_e'(r));
      end
      hold_arrive_of[r] = res_ref && arrive_woken && (refuse_res_i == wait_res_e'(r));
    end
  end

  sct_lsu_hold u_mshr_hold (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .init_valid_i (init_valid_i),
      .init_warp_i  (init_warp_i),
      .drop_warp_i  (drop_warp_i),
      .oldest_i     (next_q),
      .wake_i       (hold_wake[WAIT_MSHR]),
      .arrive_i     (hold_arrive_of[WAIT_MSHR]),
      .arrive_warp_i(req_warp_i),
      .req_warp_i   (req_warp_i),
      .req_seq_i    (req_seq_i),
      .decide_i     (req_decided),
      .held_o       (mshr_held),
      .hold_o       (hold_q),
      .set_o        (hold_set),
      .count_o      (held_count_q)
  );

  sct_lsu_hold u_wt_hold (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .init_valid_i (init_valid_i),
      .init_warp_i  (init_warp_i),
      .drop_warp_i  (drop_warp_i),
      .oldest_i     (next_q),
      .wake_i       (hold_wake[WAIT_WTRACK]),
      .arrive_i     (hold_arrive_of[WAIT_WTRACK]),
      .arrive_warp_i(req_warp_i),
      .req_warp_i   (req_warp_i),
      .req_seq_i    (req_seq_i),
      .decide_i     (req_decided),
      .held_o       (wt_held),
      .hold_o       (wt_hold_q),
      .set_o        (wt_hold_set),
      .count_o      (wt_held_count_q)
  );

  sct_lsu_hold u_port_hold (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .init_valid_i (init_valid_i),
      .init_warp_i  (init_warp_i),
      .drop_warp_i  (drop_warp_i),
      .oldest_i     (next_q),
      .wake_i       (hold_wake[WAIT_PORT]),
      .arrive_i     (hold_arrive_of[WAIT_PORT]),
      .arrive_warp_i(req_warp_i),
      .req_warp_i   (req_warp_i),
      .req_seq_i    (req_seq_i),
      .decide_i     (req_decided),
      .held_o       (port_held),
      .hold_o       (port_hold_q),
      .set_o        (port_hold_set),
      .count_o      (port_held_count_q)
  );

  assign dmem.req_held        = mshr_held;
  assign dmem.held_count      = held_count_q + HELD_W'(returned_q[WAIT_MSHR]);
  assign dmem.req_wt_held     = wt_held;
  assign dmem.wt_held_count   = wt_held_count_q + HELD_W'(returned_q[WAIT_WTRACK]);
  assign dmem.req_port_held   = port_held;
  assign dmem.port_held_count = port_held_count_q + HELD_W'(returned_q[WAIT_PORT]);

  // HELD UNITS OF THE LSU
  // The spare register of shared memory and the atomic slots are handed out here. The oldest
  // waiters are woken while free units exceed the held ones, so a hold that ends without
  // taking its unit gives nothing back.
  logic [   HELD_W-1:0] unit_count_q  [LSU_UNITS];
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_WARPS-1:0] unit_hold_q   [LSU_UNITS];
  logic [NUM_WARPS-1:0] unit_hold_set [LSU_UNITS];
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar u = 0; u < LSU_UNITS; u++) begin : g_unit
    localparam wait_res_e RES = unit_res(u);

    sct_lsu_hold u_hold (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .init_valid_i (init_valid_i),
        .init_warp_i  (init_warp_i),
        .drop_warp_i  (drop_warp_i),
        .oldest_i     (next_q),
        .wake_i       (hold_wake[RES]),
        .arrive_i     (hold_arrive_of[RES]),
        .arrive_warp_i(req_warp_i),
        .req_warp_i   (unit_warp_i[u]),
        .req_seq_i    (unit_seq_i[u]),
        .decide_i     (unit_step_i[u]),
        .held_o       (unit_held_o[u]),
        .hold_o       (unit_hold_q[u]),
        .set_o        (unit_hold_set[u]),
        .count_o      (unit_count_q[u])
    );

    assign unit_spare[u] = (UNIT_W'(unit_count_q[u]) < unit_free_i[u]) ?
        unit_free_i[u] - UNIT_W'(unit_count_q[u]) : '0;
  end

  // An instruction other than the held replay takes a unit only when no waiter on it is left
  // unwoken and the free units exceed the held ones and the refusal of this cycle. Both come from registers, so no
  // count of waiters reaches the stage that takes the unit. The decision is strict in a cycle
  // that wakes older waiters with units to spare, which only costs that instruction a replay.
  logic [LSU_UNITS-1:0] unit_open_q;  // no waiter was left unwoken in the previous cycle
  logic [LSU_UNITS-1:0] unit_open_d;
  logic [LSU_UNITS-1:0] unit_arrive;  // refused for the unit in this cycle

  for (genvar u = 0; u < LSU_UNITS; u++) begin : g_room
    localparam wait_res_e RES = unit_res(u);

    assign unit_arrive[u] = local_refuse_i && (local_res_i == RES);
    assign unit_room_o[u] = unit_open_q[u] && (unit_spare[u] > UNIT_W'(unit_arrive[u]));
    assign unit_open_d[u] = ((waiting & ~woken & waits_on(wait_res_q, RES)) == '0) &&
        !(res_ref && !arrive_woken && (refuse_res_i == RES));
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) unit_open_q <= '1;
    else unit_open_q <= unit_open_d;
  end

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
