// Assertions on the launch and completion handshakes and the resource bitmaps of sct_dispatch.
module sct_dispatch_chk
  import sct_cfg_pkg::*;
  import sct_pkg::*;
#(
    parameter int unsigned TRAP_SRC_N = 2 * NUM_PARTITIONS + 1
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         launch_valid_i,
    input logic                         launch_ready_o,
    input launch_t                      launch_i,
    input logic                         done_valid_o,
    input logic                         done_ready_i,
    input done_t                        done_o,
    input logic                         commit,
    input logic                         free_valid,
    input logic     [   CTA_SLOT_W-1:0] free_cta,
    input logic     [   CTA_SLOT_W-1:0] new_cta_q,
    input logic     [NUM_CTA_SLOTS-1:0] cta_free_q,
    input logic     [NUM_CTA_SLOTS-1:0] cta_live_q,
    input logic     [    NUM_WARPS-1:0] warp_free_q,
    input logic     [    NUM_WARPS-1:0] take_warp_q,
    input logic     [    NUM_WARPS-1:0] warp_live_q,
    input logic     [SMEM_GRANULES-1:0] smem_free_q,
    input logic     [SMEM_GRANULES-1:0] smem_take_q,
    input logic     [ REG_GRANULES-1:0] gran_free_q   [NUM_PARTITIONS],
    input logic     [ REG_GRANULES-1:0] take_gran_q   [NUM_PARTITIONS],
    input logic                         init_valid,
    input warp_id_t                     init_slot,
    input logic     [    NUM_WARPS-1:0] init_onehot,
    input logic     [              4:0] init_order,
    input logic                         init_last,
    input logic     [    WARP_SIZE-1:0] init_mask,
    input logic     [    GRANULE_W-1:0] init_base,
    input warp_id_t                     list_slot     [     NUM_WARPS],
    input logic     [    GRANULE_W-1:0] list_base     [     NUM_WARPS],
    input logic     [              5:0] desc_warps,
    input logic     [             10:0] desc_threads,
    input logic     [              5:0] resident_warps,
    input logic                         launch_fits,
    input logic                         smem_short,
    input logic                         slot_short,
    input logic                         gran_short,
    input logic     [NUM_CTA_SLOTS-1:0] trapped_q,
    input logic     [NUM_CTA_SLOTS-1:0] cta_all_idle,
    input logic     [              1:0] abort_age_q   [ NUM_CTA_SLOTS],
    input logic     [   TRAP_SRC_N-1:0] trap_live,
    input logic     [   TRAP_SRC_N-1:0] trap_wins,
    input logic     [   CTA_SLOT_W-1:0] trap_cta      [   TRAP_SRC_N],
    input logic     [              4:0] trap_order    [   TRAP_SRC_N],    // warp index in the CTA
    input warp_id_t                     trap_warp     [   TRAP_SRC_N]
);

  // TRAP SELECTION
  // Traps of one CTA seen together are ranked by the warp index in the CTA, never by slot.
  for (genvar s = 0; s < TRAP_SRC_N; s++) begin : g_trap_rank
    for (genvar o = 0; o < TRAP_SRC_N; o++) begin : g_other
      if (o != s) begin : g_pair
        logic same_cta;
        assign same_cta = trap_live[s] && trap_live[o] && trap_cta[s] == trap_cta[o];

        a_trap_lowest_warp :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            trap_wins[s] && same_cta |-> trap_order[s] <= trap_order[o]);

        c_trap_tie_reversed :
        cover property (@(posedge clk_i) disable iff (!rst_ni)
            same_cta && trap_order[s] < trap_order[o] && trap_warp[s] > trap_warp[o]);
      end
    end
  end

  // HANDSHAKES
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      launch_valid_i && !launch_ready_o |=> launch_valid_i && $stable(
      launch_i
  ))
  else $error("dispatch: launch descriptor withdrawn or changed before it was taken");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_valid_o && !done_ready_i |=> done_valid_o && $stable(
      done_o
  ))
  else $error("dispatch: completion report withdrawn or changed before it was taken");

  assert property (@(posedge clk_i) disable iff (!rst_ni) launch_ready_o |-> launch_valid_i)
  else $error("dispatch: ready without a descriptor");

  // ALLOCATION
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit |-> cta_free_q[new_cta_q])
  else $error("dispatch: CTA slot allocated twice");

  assert property (@(posedge clk_i) disable iff (!rst_ni) commit |-> (take_warp_q & ~warp_free_q) == '0)
  else $error("dispatch: warp slot allocated twice");

  assert property (@(posedge clk_i) disable iff (!rst_ni) commit |-> (smem_take_q & ~smem_free_q) == '0)
  else $error("dispatch: shared-memory granule allocated twice");

  for (genvar p = 0; p < NUM_PARTITIONS; p++) begin : g_part
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        commit |-> (take_gran_q[p] & ~gran_free_q[p]) == '0)
    else $error("dispatch: register granule of partition %0d allocated twice", p);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) init_valid |-> !warp_live_q[init_slot] && !warp_free_q[init_slot])
  else $error("dispatch: init of warp slot %0d, which is live or not allocated", init_slot);

  // WARP INIT
  // The registered init fields must match the step they are shown with.
  lane_mask_t init_lanes;

  always_comb begin
    for (int i = 0; i < WARP_SIZE; i++) begin
      init_lanes[i] = (int'(WARP_SIZE) * int'(init_order) + i) < int'(desc_threads);
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) commit |=> init_valid && init_order == '0)
  else $error("dispatch: commit not followed by the init of warp 0");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      init_valid && !init_last |=> init_valid && init_order == $past(
      init_order
  ) + 1'b1)
  else $error("dispatch: init steps not consecutive");

  assert property (@(posedge clk_i) disable iff (!rst_ni) init_valid && init_last |=> !init_valid)
  else $error("dispatch: init continues past the last warp");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      init_valid |-> init_last == (6'(init_order) + 1'b1 == desc_warps))
  else $error("dispatch: last-warp flag wrong at init step %0d", init_order);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      init_valid |-> init_slot == list_slot[init_order[WARP_W-1:0]] &&
      init_base == list_base[init_order[WARP_W-1:0]] && init_mask == init_lanes)
  else $error("dispatch: init fields of step %0d are not that step's", init_order);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      init_onehot == (init_valid ? (NUM_WARPS'(1) << init_slot) : '0))
  else $error("dispatch: decoded init strobe disagrees with slot %0d", init_slot);

  // FREEING
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_valid |-> !cta_free_q[free_cta] && cta_live_q[free_cta])
  else $error("dispatch: free of CTA slot %0d, which is not resident", free_cta);

  assert property (@(posedge clk_i) disable iff (!rst_ni) (warp_live_q & warp_free_q) == '0)
  else $error("dispatch: a live warp slot is marked free");

  assert property (@(posedge clk_i) disable iff (!rst_ni) (cta_live_q & cta_free_q) == '0)
  else $error("dispatch: a live CTA slot is marked free");

  assert property (@(posedge clk_i) disable iff (!rst_ni) resident_warps == 6'($countones(
      ~warp_free_q
  )))
  else $error("dispatch: resident warp count disagrees with the slot bitmap");

  // COVER POINTS
  // A warp of an aborted CTA that stays busy this long past the abort settle time is waiting on
  // memory, because every other pipe (the divider too) drains sooner.
  localparam int unsigned DRAIN_CYCLES = 64;
  localparam int unsigned ABORT_SETTLE = 3;

  logic [NUM_CTA_SLOTS-1:0] draining;
  logic [6:0] drain_count_q;

  for (genvar c = 0; c < NUM_CTA_SLOTS; c++) begin : g_drain
    assign draining[c] = cta_live_q[c] && trapped_q[c] && (abort_age_q[c] == 2'(ABORT_SETTLE)) &&
        !cta_all_idle[c];
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || draining == '0) drain_count_q <= '0;
    else if (drain_count_q != 7'(DRAIN_CYCLES)) drain_count_q <= drain_count_q + 1'b1;
  end

  c_refuse_cta_slot :
  cover property (@(posedge clk_i) disable iff (!rst_ni) launch_fits && (cta_free_q == '0));

  c_refuse_smem :
  cover property (@(posedge clk_i) disable iff (!rst_ni) smem_short);

  c_refuse_warp_slot :
  cover property (@(posedge clk_i) disable iff (!rst_ni) slot_short);

  c_refuse_reg_granules :
  cover property (@(posedge clk_i) disable iff (!rst_ni) gran_short);

  c_abort_drains_misses :
  cover property (@(posedge clk_i) disable iff (!rst_ni) drain_count_q == 7'(DRAIN_CYCLES));

  c_all_cta_barriers_used :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cta_free_q == '0);

endmodule

bind sct_dispatch sct_dispatch_chk #(
    .TRAP_SRC_N(NUM_TRAP_SRC)
) u_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .launch_valid_i(launch_valid_i),
    .launch_ready_o(launch_ready_o),
    .launch_i      (launch_i),
    .done_valid_o  (done_valid_o),
    .done_ready_i  (done_ready_i),
    .done_o        (done_o),
    .commit        (commit),
    .free_valid    (free_valid),
    .free_cta      (free_cta),
    .new_cta_q     (new_cta),
    .cta_free_q    (cta_free_q),
    .cta_live_q    (cta_live_q),
    .warp_free_q   (warp_free_q),
    .take_warp_q   (take_warp),
    .warp_live_q   (warp_live_q),
    .smem_free_q   (smem_free_q),
    .smem_take_q   (smem_take),
    .gran_free_q   (gran_free_q),
    .take_gran_q   (take_gran),
    .init_valid    (init_valid),
    .init_slot     (init_slot),
    .init_onehot   (init_onehot),
    .init_order    (init_order),
    .init_last     (init_last),
    .init_mask     (init_mask),
    .init_base     (init_base),
    .list_slot     (u_alloc.list_slot_q),
    .list_base     (u_alloc.list_base_q),
    .desc_warps    (6'(desc_warps)),
    .desc_threads  (desc.threads),
    .resident_warps(resident_warps_q),
    .launch_fits   (u_alloc.launch_fits),
    .smem_short    (u_alloc.smem_short),
    .slot_short    (u_alloc.slot_short),
    .gran_short    (u_alloc.gran_short),
    .trapped_q     (trapped_q),
    .cta_all_idle  (cta_all_idle),
    .abort_age_q   (abort_age_q),
    .trap_live     (trap_live),
    .trap_wins     (trap_wins),
    .trap_cta      (trap_cta),
    .trap_order    (trap_order),
    .trap_warp     (trap_warp_q)
);
