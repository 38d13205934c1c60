// SECDED encoder and decoder against vectors of an independent model of the code.
module tb_ecc;

  localparam int unsigned DATA_BITS = 32;
  localparam int unsigned CODE_BITS = 39;
  localparam int unsigned SYNDROME_BITS = 7;
  localparam int unsigned KINDS = 6;
  localparam int unsigned MIN_WORDS = 8;  // words per single or double error pattern
  localparam int unsigned SHOWN_ERRORS = 20;

  // Vector kinds
  localparam int unsigned CLEAN = 0;
  localparam int unsigned SINGLE = 1;
  localparam int unsigned DOUBLE = 2;
  localparam int unsigned POISON = 3;
  localparam int unsigned SYNDROME = 4;
  localparam int unsigned MULTI = 5;

  function automatic string kind_name(input int unsigned kind);
    case (kind)
      CLEAN: return "clean";
      SINGLE: return "single";
      DOUBLE: return "double";
      POISON: return "poison";
      SYNDROME: return "syndrome sweep";
      default: return "multiple";
    endcase
  endfunction

  logic [DATA_BITS-1:0] enc_data;
  logic [CODE_BITS-1:0] enc_codeword;
  logic [CODE_BITS-1:0] dec_codeword;
  logic [DATA_BITS-1:0] dec_data;
  logic dec_corrected;
  logic dec_uncorrectable;
  logic [SYNDROME_BITS-1:0] dec_syndrome;

  // DEVICES UNDER TEST
  sct_ecc_enc u_encoder (
      .data_i(enc_data),
      .code_o(enc_codeword)
  );

  sct_ecc_dec u_decoder (
      .code_i         (dec_codeword),
      .data_o         (dec_data),
      .corrected_o    (dec_corrected),
      .uncorrectable_o(dec_uncorrectable),
      .syndrome_o     (dec_syndrome)
  );

  // ENCODE
  task automatic run_encode(input string dir, inout int unsigned errors, output int unsigned count);
    int fd;
    int unsigned total;
    logic [DATA_BITS-1:0] data;
    logic [CODE_BITS-1:0] expected;
    fd = $fopen({dir, "/ecc_encode.hex"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/ecc_encode.hex", dir);
    if ($fscanf(fd, "%h", total) != 1 || total == 0) $fatal(1, "bad encode vector count");
    count = 0;
    while ($fscanf(
        fd, "%h %h", data, expected
    ) == 2) begin
      enc_data = data;
      #1;
      count++;
      if (enc_codeword !== expected) begin
        errors++;
        if (errors <= SHOWN_ERRORS) begin
          $display("MISMATCH encode %08h: got %010h, expected %010h (differing bits %010h)", data,
                   enc_codeword, expected, enc_codeword ^ expected);
        end
      end
    end
    $fclose(fd);
    if (count != total) $fatal(1, "read %0d of %0d encode vectors", count, total);
    if (errors != 0) $display("%0d of %0d encodes failed", errors, count);
  endtask

  // PATTERN TALLY
  // Words seen per single-bit error (pattern_words[k][k]) and per double-bit error (first bit
  // below the second).
  int unsigned pattern_words[CODE_BITS][CODE_BITS];

  task automatic tally(input logic [CODE_BITS-1:0] error);
    int first;
    int second;
    first  = -1;
    second = -1;
    for (int k = 0; k < CODE_BITS; k++) begin
      if (error[k] && first < 0) first = k;
      else if (error[k]) second = k;
    end
    if (second < 0) second = first;
    if (first >= 0) pattern_words[first][second]++;
  endtask

  task automatic check_tally();
    for (int first = 0; first < CODE_BITS; first++) begin
      for (int second = first; second < CODE_BITS; second++) begin
        if (pattern_words[first][second] < MIN_WORDS) begin
          $fatal(1, "error pattern of bits %0d and %0d met %0d words", first, second,
                 pattern_words[first][second]);
        end
      end
    end
  endtask

  // DECODE
  task automatic run_decode(input string dir, inout int unsigned errors,
                            output int unsigned counts[KINDS]);
    int fd;
    int unsigned total;
    int unsigned read;
    int unsigned flips;
    int unsigned failed[KINDS];
    int unsigned kind;
    logic [DATA_BITS-1:0] data;
    logic [CODE_BITS-1:0] error;
    logic [CODE_BITS-1:0] codeword;
    logic [DATA_BITS-1:0] expect_data;
    logic expect_corrected;
    logic expect_uncorrectable;
    logic [SYNDROME_BITS-1:0] expect_syndrome;
    fd = $fopen({dir, "/ecc_decode.hex"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/ecc_decode.hex", dir);
    if ($fscanf(fd, "%h", total) != 1 || total == 0) $fatal(1, "bad decode vector count");
    read = 0;
    for (int k = 0; k < KINDS; k++) begin
      counts[k] = 0;
      failed[k] = 0;
    end
    while ($fscanf(
        fd,
        "%h %h %h %h %h %h %h %h",
        kind,
        data,
        error,
        codeword,
        expect_data,
        expect_corrected,
        expect_uncorrectable,
        expect_syndrome
    ) == 8) begin
      if (kind >= KINDS) $fatal(1, "bad vector kind %0d", kind);
      dec_codeword = codeword;
      #1;
      read++;
      counts[kind]++;
      flips = $countones(error);
      if ((kind == SINGLE && flips != 1) || (kind == DOUBLE && flips != 2)) begin
        $fatal(1, "%s vector with error %010h", kind_name(kind), error);
      end
      if (kind == SINGLE || kind == DOUBLE) tally(error);
      if (kind == POISON && sct_ecc_pkg::ECC_POISON !== codeword) begin
        errors++;
        failed[kind]++;
        $display("MISMATCH poison constant of the package %010h, expected %010h",
                 sct_ecc_pkg::ECC_POISON, codeword);
      end
      if (dec_data !== expect_data || dec_corrected !== expect_corrected ||
          dec_uncorrectable !== expect_uncorrectable || dec_syndrome !== expect_syndrome) begin
        errors++;
        if (errors <= SHOWN_ERRORS) begin
          $display("MISMATCH %s: data %08h error %010h codeword %010h", kind_name(kind), data,
                   error, codeword);
          $display("  got data %08h corrected %b uncorrectable %b syndrome %02h", dec_data,
                   dec_corrected, dec_uncorrectable, dec_syndrome);
          $display("  expected %08h corrected %b uncorrectable %b syndrome %02h", expect_data,
                   expect_corrected, expect_uncorrectable, expect_syndrome);
        end
        failed[kind]++;
      end
    end
    $fclose(fd);
    if (read != total) $fatal(1, "read %0d of %0d decode vectors", read, total);
    for (int k = 0; k < KINDS; k++) begin
      if (failed[k] != 0)
        $display("%0d of %0d %s decodes failed", failed[k], counts[k], kind_name(k));
    end
  endtask

  initial begin
    string dir;
    int unsigned errors;
    int unsigned encodes;
    int unsigned decodes;
    int unsigned counts[KINDS];
    if (!$value$plusargs("vectors=%s", dir)) $fatal(1, "missing +vectors=DIR");
    errors = 0;
    for (int first = 0; first < CODE_BITS; first++) begin
      for (int second = 0; second < CODE_BITS; second++) pattern_words[first][second] = 0;
    end
    run_encode(dir, errors, encodes);
    run_decode(dir, errors, counts);

    // Every pattern class must have been read, so that a short file cannot pass.
    if (encodes < 1000) $fatal(1, "only %0d encode vectors", encodes);
    for (int k = 0; k < KINDS; k++) begin
      if (counts[k] == 0) $fatal(1, "no %s decode vectors", kind_name(k));
    end
    check_tally();
    if (errors != 0) $fatal(1, "%0d vectors failed", errors);
    decodes = 0;
    for (int k = 0; k < KINDS; k++) decodes += counts[k];
    $display("TEST PASSED: %0d encodes, %0d decodes", encodes, decodes);
    $display(
        "  decodes: %0d clean, %0d single, %0d double, %0d poison, %0d syndrome sweep, %0d multiple",
        counts[CLEAN], counts[SINGLE], counts[DOUBLE], counts[POISON], counts[SYNDROME],
        counts[MULTI]);
    $finish;
  end

endmodule
