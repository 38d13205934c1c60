// SECDED encoder of one 32-bit word.
module sct_ecc_enc
  import sct_ecc_pkg::*;
(
    input  ecc_data_t data_i,
    output ecc_code_t code_o
);

  assign code_o = ecc_encode(data_i);

endmodule
