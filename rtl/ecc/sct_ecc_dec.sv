// SECDED decoder of one 39-bit codeword.
module sct_ecc_dec
  import sct_ecc_pkg::*;
(
    input  ecc_code_t  code_i,
    output ecc_data_t  data_o,
    output logic       corrected_o,
    output logic       uncorrectable_o,
    output ecc_check_t syndrome_o
);

  ecc_check_t syndrome;
  ecc_data_t  data_hit;
  ecc_check_t check_hit;

  assign syndrome = ecc_syndrome(code_i);

  // COLUMN MATCH
  for (genvar i = 0; i < ECC_DATA_W; i++) begin : g_data
    assign data_hit[i] = syndrome == ECC_DATA_COLUMN[i];
  end

  for (genvar j = 0; j < ECC_CHECK_W; j++) begin : g_check
    assign check_hit[j] = syndrome == ecc_check_t'(1 << j);
  end

  // CORRECTION
  assign data_o          = code_i[ECC_DATA_W-1:0] ^ data_hit;
  assign corrected_o     = |{data_hit, check_hit};
  assign uncorrectable_o = |syndrome && !corrected_o;
  assign syndrome_o      = syndrome;

endmodule
