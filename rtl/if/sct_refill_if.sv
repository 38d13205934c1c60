// Instruction cache refills through the L1D's AXI read channel.
interface sct_refill_if;

  import sct_cfg_pkg::*;
  import sct_pkg::*;

  logic                   req_valid;
  logic                   req_ready;
  logic  [           1:0] req_id;
  word_t                  req_addr;  // line aligned
  logic                   rsp_valid;
  logic  [           1:0] rsp_id;
  logic  [AXI_DATA_W-1:0] rsp_data;
  logic                   rsp_last;
  logic                   rsp_err;  // SLVERR or DECERR on this beat

  modport fetch(
      output req_valid, req_id, req_addr,
      input req_ready, rsp_valid, rsp_id, rsp_data, rsp_last, rsp_err
  );
  modport l1d(
      input req_valid, req_id, req_addr,
      output req_ready, rsp_valid, rsp_id, rsp_data, rsp_last, rsp_err
  );

endinterface
