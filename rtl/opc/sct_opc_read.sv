// Operand read arbitration of the four register banks.
module sct_opc_read
  import sct_cfg_pkg::*;
  import sct_pkg::*;
  import sct_opc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [NUM_BANKS-1:0] open_i,  // no writeback holds or asks for the bank
    input logic [NUM_OPS-1:0] need_i[NUM_CU],
    input bank_t bank_i[NUM_CU][NUM_OPS],
    input row_t row_i[NUM_CU][NUM_OPS],
    output logic [NUM_CU*NUM_OPS-1:0] grant_o[NUM_BANKS],  // picked slot of each bank
    output logic [NUM_OPS-1:0] cu_grant_o[NUM_CU],  // every slot the read serves
    output logic [NUM_BANKS-1:0] read_o,
    output logic conflict_o
);

  localparam int unsigned NUM_REQ = NUM_CU * NUM_OPS;

  // REQUESTS
  logic [NUM_REQ-1:0] read_req  [NUM_BANKS];
  logic [NUM_REQ-1:0] read_won;
  logic [NUM_REQ-1:0] read_need;

  always_comb begin
    for (int k = 0; k < NUM_BANKS; k++) begin
      for (int c = 0; c < NUM_CU; c++) begin
        for (int o = 0; o < NUM_OPS; o++) begin
          read_req[k][c*NUM_OPS+o] = open_i[k] && need_i[c][o] && bank_i[c][o] == bank_t'(k);
        end
      end
    end
  end

  for (genvar k = 0; k < NUM_BANKS; k++) begin : g_read_arb
    sct_opc_arb #(
        .N(NUM_REQ)
    ) u_arb (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .req_i    (read_req[k]),
        .advance_i(1'b1),
        .grant_o  (grant_o[k])
    );
  end

  // READ SHARING
  // Every request for the row that a bank reads takes the same data, so operands that name one
  // register (rs1 and rs2 of x*x, or one register in several units of a warp) cost one access.
  logic [NUM_REQ-1:0] same_row  [  NUM_REQ];
  logic [NUM_REQ-1:0] read_share[NUM_BANKS];

  always_comb begin
    for (int c = 0; c < NUM_CU; c++) begin
      for (int o = 0; o < NUM_OPS; o++) begin
        for (int d = 0; d < NUM_CU; d++) begin
          for (int p = 0; p < NUM_OPS; p++) begin
            same_row[c*NUM_OPS+o][d*NUM_OPS+p] = row_i[c][o] == row_i[d][p];
          end
        end
      end
    end
  end

  always_comb begin
    for (int k = 0; k < NUM_BANKS; k++) begin
      for (int i = 0; i < NUM_REQ; i++) begin
        read_share[k][i] = read_req[k][i] && ((grant_o[k] & same_row[i]) != '0);
      end
    end
  end

  always_comb begin
    read_won = '0;
    for (int k = 0; k < NUM_BANKS; k++) begin
      read_won |= read_share[k];
      read_o[k] = grant_o[k] != '0;
    end
    for (int c = 0; c < NUM_CU; c++) begin
      cu_grant_o[c] = read_won[c*NUM_OPS+:NUM_OPS];
      read_need[c*NUM_OPS+:NUM_OPS] = need_i[c];
    end
  end

  assign conflict_o = (read_need & ~read_won) != '0;

endmodule
