// Decoder testbench: assembled instructions against expected micro-ops.
module tb_decode;

  import sct_cfg_pkg::*;
  import sct_pkg::*;

  word_t inst;
  logic [5:0] reg_limit;
  uop_t uop;

  sct_fetch_decode u_dut (
      .inst_i     (inst),
      .reg_limit_i(reg_limit),
      .uop_o      (uop)
  );

  // FIELD REPORT
  function automatic void show(input string label, input uop_t u);
    $display("  %s pipe %0d func %0d rd %0d/%0d we %0d rs1 %0d/%0d re %0d rs2 %0d/%0d re %0d",
             label, u.pipe, u.func, u.rd.fp, u.rd.num, u.rd_we, u.rs1.fp, u.rs1.num, u.rs1_re,
             u.rs2.fp, u.rs2.num, u.rs2_re);
    $display("  %s rs3 %0d/%0d re %0d imm %08h use_imm %0d rm %0d ctrl %0d serial %0d", label,
             u.rs3.fp, u.rs3.num, u.rs3_re, u.imm, u.use_imm, u.rm, u.ctrl, u.serial);
    $display("  %s mem shared %0d kind %0d size %0d sext %0d amo %0d aq %0d rl %0d trap %0d",
             label, u.mem.shared, u.mem.kind, u.mem.size, u.mem.sign_ext, u.mem.amo, u.mem.aq,
             u.mem.rl, u.trap);
  endfunction

  initial begin
    string dir;
    string asm_line;
    int vectors;
    int asm_file;
    int errors;
    int count;
    uop_t expected;

    if (!$value$plusargs("vectors=%s", dir)) $fatal(1, "no +vectors=DIR");
    vectors  = $fopen({dir, "/decode.txt"}, "r");
    asm_file = $fopen({dir, "/decode_asm.txt"}, "r");
    if (vectors == 0 || asm_file == 0) $fatal(1, "cannot open the vectors in %s", dir);

    errors = 0;
    count  = 0;
    while ($fscanf(
        vectors, "%h %h %h\n", inst, reg_limit, expected
    ) == 3) begin
      void'($fgets(asm_line, asm_file));
      #1;
      count++;
      if (uop !== expected) begin
        errors++;
        $error("decode mismatch for %08h: %s", inst, asm_line);
        show("got     ", uop);
        show("expected", expected);
      end
    end
    $fclose(vectors);
    $fclose(asm_file);

    if (count < 100) $fatal(1, "only %0d vectors read", count);
    if (errors != 0) $fatal(1, "%0d of %0d vectors failed", errors, count);
    $display("TEST PASSED: %0d instructions decoded", count);
    $finish;
  end

endmodule
