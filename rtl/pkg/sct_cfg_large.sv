// Build configuration of the Large build.
package sct_cfg_pkg;

  localparam int unsigned WARP_LANES = 32;
  localparam int unsigned NUM_PARTITIONS = 2;
  localparam int unsigned WARPS_PER_PARTITION = 16;
  localparam int unsigned NUM_WARPS = NUM_PARTITIONS * WARPS_PER_PARTITION;
  localparam int unsigned RF_BANK_ROWS = 128;  // rows of 1024 bits per bank
  localparam int unsigned REG_GRANULES = RF_BANK_ROWS / 2;  // per partition
  localparam int unsigned SMEM_BYTES = 65536;
  localparam bit SMEM_MACROS = 1'b1;  // banks on 256 x 32 macros
  localparam int unsigned L1D_BYTES = 32768;
  localparam int unsigned ICACHE_BYTES = 16384;
  localparam int unsigned BUILD_ID = 1;

endpackage
