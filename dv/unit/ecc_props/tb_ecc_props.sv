// SECDED checker properties in simulation: every single and double flip of random words.
module tb_ecc_props;

  import sct_ecc_pkg::*;

  localparam int unsigned RANDOM_WORDS = 60;
  localparam int unsigned SEED = 32'h5EC_DED;
  localparam int unsigned PAIRS = ECC_CODE_W * (ECC_CODE_W - 1) / 2;

  logic       clk;
  ecc_data_t  data;
  ecc_code_t  flip;
  ecc_code_t  code;
  ecc_data_t  dec_data;
  logic       corrected;
  logic       uncorrectable;
  ecc_check_t syndrome;

  // CODE PATH
  sct_ecc_enc u_enc (
      .data_i(data),
      .code_o(code)
  );

  sct_ecc_dec u_dec (
      .code_i         (code ^ flip),
      .data_o         (dec_data),
      .corrected_o    (corrected),
      .uncorrectable_o(uncorrectable),
      .syndrome_o     (syndrome)
  );

  // STIMULUS
  // The properties of the bound checker are the only judge; the counts below show that every
  // case reached it.
  int unsigned cycles[3];

  task automatic step(input ecc_data_t word, input ecc_code_t mask);
    data = word;
    flip = mask;
    #1 clk = 1'b1;
    #1 clk = 1'b0;
    cycles[$countones(mask)]++;
  endtask

  task automatic all_flips(input ecc_data_t word);
    step(word, '0);
    for (int first = 0; first < ECC_CODE_W; first++) begin
      step(word, ecc_code_t'(1) << first);
      for (int second = first + 1; second < ECC_CODE_W; second++) begin
        step(word, (ecc_code_t'(1) << first) | (ecc_code_t'(1) << second));
      end
    end
  endtask

  initial begin
    ecc_data_t word;
    clk = 1'b0;
    cycles = '{default: 0};
    void'($urandom(SEED));

    all_flips('0);
    all_flips('1);
    for (int i = 0; i < ECC_DATA_W; i++) all_flips(ecc_data_t'(1) << i);
    for (int i = 0; i < RANDOM_WORDS; i++) begin
      word = $urandom;
      all_flips(word);
    end

    if (cycles[0] != RANDOM_WORDS + 34 || cycles[1] != ECC_CODE_W * cycles[0] ||
        cycles[2] != PAIRS * cycles[0]) begin
      $fatal(1, "case counts %0d %0d %0d", cycles[0], cycles[1], cycles[2]);
    end
    $display("TEST PASSED: %0d words, %0d single and %0d double flips", cycles[0], cycles[1],
             cycles[2]);
    $finish;
  end

endmodule

bind tb_ecc_props sct_ecc_chk u_chk (
    .clk_i          (clk),
    .data_i         (data),
    .flip_i         (flip),
    .dec_data_i     (dec_data),
    .corrected_i    (corrected),
    .uncorrectable_i(uncorrectable),
    .syndrome_i     (syndrome)
);
