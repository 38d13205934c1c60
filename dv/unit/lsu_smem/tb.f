rtl/pkg/sct_cfg_small.sv
rtl/pkg/sct_pkg.sv
rtl/pkg/sct_mem_pkg.sv
rtl/common/macros/fakeram7_64x256.sv
rtl/common/macros/fakeram7_256x256.sv
rtl/common/macros/fakeram7_256x32.sv
rtl/common/sct_ram_sp.sv
rtl/lsu/sct_lsu_smem.sv
dv/unit/lsu_smem/tb_lsu_smem.sv
