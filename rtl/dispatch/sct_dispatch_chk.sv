// Assertions on the launch and completion handshakes and the resource bitmaps of sct_dispatch.
module sct_dispatch_chk
  import sct_cfg_pkg::*;
  import sct_pkg::*;
(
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
    input logic     [              5:0] resident_warps
);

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

endmodule

bind sct_dispatch sct_dispatch_chk u_chk (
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
    .resident_warps(resident_warps_q)
);
