// The 256-bit AXI4 master, carried flat to the core's ports.
interface sct_axi_if;

  import sct_cfg_pkg::*;
  import sct_pkg::*;

  logic                  aw_valid;
  logic                  aw_ready;
  logic [  AXI_ID_W-1:0] aw_id;
  logic [AXI_ADDR_W-1:0] aw_addr;
  logic [           7:0] aw_len;
  logic [           2:0] aw_size;
  logic [           1:0] aw_burst;
  logic                  w_valid;
  logic                  w_ready;
  logic [AXI_DATA_W-1:0] w_data;
  logic [AXI_STRB_W-1:0] w_strb;
  logic                  w_last;
  logic                  b_valid;
  logic                  b_ready;
  logic [  AXI_ID_W-1:0] b_id;
  logic [           1:0] b_resp;
  logic                  ar_valid;
  logic                  ar_ready;
  logic [  AXI_ID_W-1:0] ar_id;
  logic [AXI_ADDR_W-1:0] ar_addr;
  logic [           7:0] ar_len;
  logic [           2:0] ar_size;
  logic [           1:0] ar_burst;
  logic                  r_valid;
  logic                  r_ready;
  logic [  AXI_ID_W-1:0] r_id;
  logic [AXI_DATA_W-1:0] r_data;
  logic [           1:0] r_resp;
  logic                  r_last;

  modport master(
      output aw_valid, aw_id, aw_addr, aw_len, aw_size, aw_burst, w_valid, w_data,
                 w_strb, w_last, b_ready, ar_valid, ar_id, ar_addr, ar_len, ar_size, ar_burst,
                 r_ready,
      input aw_ready, w_ready, b_valid, b_id, b_resp, ar_ready, r_valid, r_id,
                 r_data, r_resp, r_last
  );
  modport slave(
      input aw_valid, aw_id, aw_addr, aw_len, aw_size, aw_burst, w_valid, w_data, w_strb,
                w_last, b_ready, ar_valid, ar_id, ar_addr, ar_len, ar_size, ar_burst, r_ready,
      output aw_ready, w_ready, b_valid, b_id, b_resp, ar_ready, r_valid, r_id, r_data,
                r_resp, r_last
  );

endinterface
