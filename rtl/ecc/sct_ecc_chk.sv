// Properties of one encode, bit flip and decode path of the SECDED code.
module sct_ecc_chk
  import sct_ecc_pkg::*;
(
    input logic       clk_i,
    input ecc_data_t  data_i,           // word encoded
    input ecc_code_t  flip_i,           // codeword bits inverted before the decode
    input ecc_data_t  dec_data_i,
    input logic       corrected_i,
    input logic       uncorrectable_i,
    input ecc_check_t syndrome_i
);

  // EXPECTED SYNDROME
  // The syndrome of a flipped codeword is the XOR of the columns of the flipped bits.
  ecc_check_t  flip_syndrome;
  int unsigned flips;
  ecc_code_t   named_bit;  // the bit that the syndrome names
  ecc_check_t  poison_syndrome;
  ecc_bit_t    poison_position;

  always_comb begin
    flip_syndrome = '0;
    for (int k = 0; k < ECC_CODE_W; k++) begin
      if (flip_i[k]) flip_syndrome ^= ecc_column(ecc_bit_t'(k));
    end
    flips = $countones(flip_i);
    named_bit = ecc_code_t'(1) << ecc_position(syndrome_i);
    poison_syndrome = ecc_syndrome(ECC_POISON);
    poison_position = ecc_position(poison_syndrome);
  end

  // MATRIX
  // Both tables hold one matrix, and every data column has weight 3 and appears once.
  for (genvar i = 0; i < ECC_DATA_W; i++) begin : g_column
    for (genvar j = 0; j < ECC_CHECK_W; j++) begin : g_row
      a_transpose :
      assert property (@(posedge clk_i) ECC_DATA_COLUMN[i][j] == ECC_ROW_MASK[j][i]);
    end

    a_weight :
    assert property (@(posedge clk_i) $countones(ECC_DATA_COLUMN[i]) == 3);

    for (genvar other = i + 1; other < ECC_DATA_W; other++) begin : g_other
      a_distinct :
      assert property (@(posedge clk_i) ECC_DATA_COLUMN[i] != ECC_DATA_COLUMN[other]);
    end
  end

  // DECODE OUTCOMES
  a_syndrome :
  assert property (@(posedge clk_i) syndrome_i == flip_syndrome);

  a_flags_apart :
  assert property (@(posedge clk_i) !(corrected_i && uncorrectable_i));

  a_clean :
  assert property (@(posedge clk_i)
    flips != 0 || (dec_data_i == data_i && !corrected_i && !uncorrectable_i && syndrome_i == '0));

  a_single :
  assert property (@(posedge clk_i)
    flips != 1 || (dec_data_i == data_i && corrected_i && !uncorrectable_i && named_bit == flip_i));

  a_double :
  assert property (@(posedge clk_i) flips != 2 || (uncorrectable_i && !corrected_i));

  // An uncorrectable word is delivered as read.
  a_double_raw :
  assert property (@(posedge clk_i)
    !uncorrectable_i || dec_data_i == (data_i ^ flip_i[ECC_DATA_W-1:0]));

  // The poison codeword holds data 0 and decodes as uncorrectable.
  a_poison :
  assert property (@(posedge clk_i)
    ECC_POISON[ECC_DATA_W-1:0] == '0 && poison_syndrome != '0 && poison_position == ECC_NO_BIT);

  // COVER
  c_single_data :
  cover property (@(posedge clk_i) flips == 1 && flip_i[ECC_DATA_W-1:0] != '0);

  c_single_check :
  cover property (@(posedge clk_i) flips == 1 && flip_i[ECC_DATA_W-1:0] == '0);

  c_double :
  cover property (@(posedge clk_i) flips == 2);

endmodule
