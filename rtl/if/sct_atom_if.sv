// The atomic request and response port to the L2, carried flat to the core's ports.
interface sct_atom_if;

  import sct_cfg_pkg::*;
  import sct_pkg::*;

  logic                    req_valid;
  logic                    req_ready;
  amo_op_e                 req_op;
  word_t                   req_addr;
  word_t                   req_data;
  logic    [ATOM_ID_W-1:0] req_id;  // {warp slot, lane}, names the LR/SC reservation
  logic                    rsp_valid;
  logic                    rsp_ready;
  word_t                   rsp_data;
  logic                    rsp_err;

  modport master(
      output req_valid, req_op, req_addr, req_data, req_id, rsp_ready,
      input req_ready, rsp_valid, rsp_data, rsp_err
  );
  modport slave(
      input req_valid, req_op, req_addr, req_data, req_id, rsp_ready,
      output req_ready, rsp_valid, rsp_data, rsp_err
  );

endinterface
