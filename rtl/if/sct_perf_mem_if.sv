// Counter strobes of the shared front end and memory path.
interface sct_perf_mem_if;

  import sct_cfg_pkg::*;
  import sct_pkg::*;

  logic [NUM_WAIT_RES-1:0] replay;  // lsu, one per refusal, by resource
  logic                    icache_hit;  // fetch, per packet read
  logic                    icache_miss;
  logic                    dcache_hit;  // l1d, per load line request
  logic                    dcache_miss;
  logic                    atomic;  // l1d, per request on the atomic port
  logic                    smem_round;  // lsu, per shared-memory round
  logic                    smem_busy;  // lsu, per cycle with a shared instruction held
  logic                    mshr_full;  // l1d, every MSHR busy
  logic                    miss_queued;  // l1d, a miss waits in the miss queue

  modport lsu(output replay, smem_round, smem_busy);
  modport fetch(output icache_hit, icache_miss);
  modport l1d(output dcache_hit, dcache_miss, atomic, mshr_full, miss_queued);
  modport regs(
      input replay, icache_hit, icache_miss, dcache_hit, dcache_miss, atomic, smem_round, smem_busy,
            mshr_full, miss_queued
  );

endinterface
