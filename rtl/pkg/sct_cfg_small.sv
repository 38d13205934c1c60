// Build configuration of the Small build.
package sct_cfg_pkg;

  localparam int unsigned WARP_LANES = 32;
  localparam int unsigned NUM_PARTITIONS = 1;
  localparam int unsigned WARPS_PER_PARTITION = 8;
  localparam int unsigned NUM_WARPS = NUM_PARTITIONS * WARPS_PER_PARTITION;
  localparam int unsigned RF_BANK_ROWS = 64;
  localparam int unsigned REG_GRANULES = RF_BANK_ROWS / 2;
  localparam int unsigned SMEM_BYTES = 16384;
  localparam bit SMEM_MACROS = 1'b1;  // banks on 256 x 32 macros
  localparam int unsigned L1D_BYTES = 8192;
  localparam int unsigned ICACHE_BYTES = 8192;
  localparam int unsigned BUILD_ID = 0;

endpackage
