// Result of a pipe into the register file, and the retirement it carries.
interface sct_wb_if;

  import sct_cfg_pkg::*;
  import sct_pkg::*;

  logic                valid;
  logic                ready;
  lwarp_id_t           warp;
  reg_t                rd;
  logic                rd_we;
  lane_mask_t          mask;
  logic                whole;  // mask may widen to exited and unlaunched lanes
  warp_data_t          data;
  logic                last;  // final writeback, retires the instruction
  retire_class_e       rclass;
  logic          [4:0] fflags;
  logic                fcsr_we;
  logic          [7:0] fcsr;

  modport pipe(
      output valid, warp, rd, rd_we, mask, whole, data, last, rclass, fflags, fcsr_we, fcsr,
      input ready
  );
  modport opc(
      input valid, warp, rd, rd_we, mask, whole, data, last, rclass, fflags, fcsr_we, fcsr,
      output ready
  );

endinterface
