// Thread exits, warp completion and CTA barrier traffic between convergence and dispatch.
interface sct_cta_if;

  import sct_cfg_pkg::*;
  import sct_pkg::*;

  logic exit_valid;
  lwarp_id_t exit_warp;
  logic [5:0] exit_count;
  logic finish_valid;  // every launched thread of the warp has exited
  lwarp_id_t finish_warp;
  logic bar_valid;
  lwarp_id_t bar_warp;
  logic [5:0] bar_count;
  logic [WARPS_PER_PARTITION-1:0] bar_release;

  modport converge(
      output exit_valid, exit_warp, exit_count, finish_valid, finish_warp, bar_valid,
                   bar_warp, bar_count,
      input bar_release
  );
  modport dispatch(
      input exit_valid, exit_warp, exit_count, finish_valid, finish_warp, bar_valid,
                   bar_warp, bar_count,
      output bar_release
  );

endinterface
