// Layout size of the LSU: shared memory cut to 2 KB.
config sct_lsu_layout;
  design sct_lsu;
  // The 32 banks keep their ports, rounds and crossbar, with 16 rows each in place of 128,
  // because at 16 KB the banks alone are over 800,000 cells of flops.
  instance sct_lsu.u_smem use #(.BYTES(2048));
endconfig
