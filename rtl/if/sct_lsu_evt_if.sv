// Acceptance, refusal and wake-up of memory instructions, from the LSU to one scheduler.
interface sct_lsu_evt_if;

  import sct_cfg_pkg::*;
  import sct_pkg::*;

  logic accept_valid;  // every lane of the warp's memory instruction is accepted
  lwarp_id_t accept_warp;
  logic refuse_valid;
  lwarp_id_t refuse_warp;
  lane_mask_t refuse_mask;  // lanes still to do
  wait_res_e refuse_res;
  logic [7:0] refuse_seq;  // wake count of refuse_res seen when the refusal was decided
  logic [5:0] wake_count[NUM_WAIT_RES];  // entries freed this cycle, per resource
  logic [WARPS_PER_PARTITION-1:0] drop;  // replay entry dropped by an abort, from the scheduler

  modport lsu(
      output accept_valid, accept_warp, refuse_valid, refuse_warp, refuse_mask, refuse_res,
              refuse_seq, wake_count,
      input drop
  );
  modport sched(
      input accept_valid, accept_warp, refuse_valid, refuse_warp, refuse_mask, refuse_res,
                refuse_seq, wake_count,
      output drop
  );

endinterface
