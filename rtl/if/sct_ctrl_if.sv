// Control register fields from the APB block to the units.
interface sct_ctrl_if;

  logic        enable;
  logic        sched_mode;  // 0 greedy-then-oldest, 1 loose round-robin
  logic [15:0] yield_limit;
  logic        icache_inval;  // one-cycle request
  logic        icache_busy;

  modport regs(output enable, sched_mode, yield_limit, icache_inval, input icache_busy);
  modport unit(input enable, sched_mode, yield_limit, icache_inval);
  modport dispatch(input enable, icache_busy);
  modport fetch(input enable, sched_mode, yield_limit, icache_inval, output icache_busy);

endinterface
