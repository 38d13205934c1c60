`verilator_config

// Each build's configuration file holds the one package sct_cfg_pkg, so the file is named for the build.
lint_off -rule DECLFILENAME -file "*/pkg/sct_cfg_*.sv"

// The warp abort vector keeps the name used throughout the documents; it is never a C++ identifier.
lint_off -rule SYMRSVDWORD -file "*/if/sct_warp_ctl_if.sv" -match "*abort*"

// The context interface instance and its table share a name; every use is qualified.
lint_off -rule VARHIDDEN -file "*/if/sct_ctx_if.sv"

// Writes use one ID and are answered in order, so the write response ID is not needed. Bit 1
// of a response separates SLVERR and DECERR from OKAY and EXOKAY, so bit 0 is not needed.
lint_off -rule UNUSEDSIGNAL -file "*/if/sct_axi_if.sv" -match "*'b_id'*"
lint_off -rule UNUSEDSIGNAL -file "*/if/sct_axi_if.sv" -match "*'b_resp'*"
lint_off -rule UNUSEDSIGNAL -file "*/if/sct_axi_if.sv" -match "*'r_resp'*"

// Refill addresses are line aligned, so their offset bits are never read.
lint_off -rule UNUSEDSIGNAL -file "*/if/sct_refill_if.sv" -match "*'req_addr'*"

// Slot placement reads bit 0 of a warp slot in the Large build and no bit in the Small build.
lint_off -rule UNUSEDSIGNAL -file "*/pkg/sct_pkg.sv" -match "*'warp'*"

// The AXI response codes are shared with the testbenches' slave models; the RTL tests bit 1 only.
lint_off -rule UNUSEDPARAM -file "*/pkg/sct_pkg.sv" -match "*AXI_RESP_*"

// The argument of the half-lane unpack function is reported against sct_fma's own bf16 once the
// half-lane module is inlined into sct_fma; the two are separate scopes.
lint_off -rule VARHIDDEN -file "*/fma/sct_fma_half.sv" -match "*'bf16'*"

// The poison codeword is written by the register file and shared memory, which do not store
// check bits yet; the SECDED checker reads it.
lint_off -rule UNUSEDPARAM -file "*/ecc/sct_ecc_pkg.sv" -match "*ECC_POISON*"
