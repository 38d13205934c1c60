// Formal harness of the SECDED code: any word, and no, one or two distinct flipped bits.
module fv_ecc
  import sct_ecc_pkg::*;
(
    input logic            clk_i,
    input ecc_data_t       data_i,
    input ecc_bit_t        first_i,
    input ecc_bit_t        second_i,
    input logic      [1:0] flips_i
);

  ecc_code_t  code;
  ecc_code_t  flip;
  ecc_data_t  dec_data;
  logic       corrected;
  logic       uncorrectable;
  ecc_check_t syndrome;

  // ERROR POSITIONS
  always_comb begin
    flip = '0;
    if (flips_i >= 2'd1) flip[first_i] = 1'b1;
    if (flips_i == 2'd2) flip[second_i] = 1'b1;
  end

  a_first_bit :
  assume property (@(posedge clk_i) first_i < ecc_bit_t'(ECC_CODE_W));

  a_second_bit :
  assume property (@(posedge clk_i) second_i < ecc_bit_t'(ECC_CODE_W));

  a_flip_count :
  assume property (@(posedge clk_i) flips_i <= 2'd2);

  a_distinct_bits :
  assume property (@(posedge clk_i) flips_i != 2'd2 || first_i != second_i);

  // CODE PATH
  sct_ecc_enc u_enc (
      .data_i(data_i),
      .code_o(code)
  );

  sct_ecc_dec u_dec (
      .code_i         (code ^ flip),
      .data_o         (dec_data),
      .corrected_o    (corrected),
      .uncorrectable_o(uncorrectable),
      .syndrome_o     (syndrome)
  );

endmodule

bind fv_ecc sct_ecc_chk u_chk (
    .clk_i          (clk_i),
    .data_i         (data_i),
    .flip_i         (flip),
    .dec_data_i     (dec_data),
    .corrected_i    (corrected),
    .uncorrectable_i(uncorrectable),
    .syndrome_i     (syndrome)
);
