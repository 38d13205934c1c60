// Acceptance, refusal and wake-up of memory instructions, from the LSU to one scheduler.
interface sct_lsu_evt_if;

  import sct_cfg_pkg::*;
  import sct_pkg::*;

  logic accept_valid;  // the warp's oldest unaccepted memory instruction is accepted
  lwarp_id_t accept_warp;
  logic refuse_valid;
  lwarp_id_t refuse_warp;
  lane_mask_t refuse_mask;  // lanes still to do
  wait_res_e refuse_res;
  mem_seq_t refuse_seq;  // sequence number of the refused instruction
  logic [WARPS_PER_PARTITION-1:0] wake;  // the warp's entry waiting on an L1D resource is woken
  logic [WARPS_PER_PARTITION-1:0][MEM_SLOTS-1:0] drop;  // entries dropped, by number modulo 4

  modport lsu(
      output accept_valid, accept_warp, refuse_valid, refuse_warp, refuse_mask, refuse_res,
              refuse_seq, wake,
      input drop
  );
  modport sched(
      input accept_valid, accept_warp, refuse_valid, refuse_warp, refuse_mask, refuse_res,
                refuse_seq, wake,
      output drop
  );

endinterface
