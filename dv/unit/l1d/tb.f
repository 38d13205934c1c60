rtl/pkg/sct_cfg_small.sv
rtl/pkg/sct_pkg.sv
rtl/pkg/sct_mem_pkg.sv
rtl/if/sct_axi_if.sv
rtl/if/sct_atom_if.sv
rtl/if/sct_refill_if.sv
rtl/if/sct_perf_mem_if.sv
rtl/if/sct_dmem_if.sv
rtl/common/macros/fakeram7_64x256.sv
rtl/common/macros/fakeram7_256x256.sv
rtl/common/macros/fakeram7_256x32.sv
rtl/common/sct_ram_sp.sv
rtl/l1d/sct_l1d_write.sv
rtl/l1d/sct_l1d_atom.sv
rtl/l1d/sct_l1d_fill.sv
rtl/l1d/sct_l1d_miss.sv
rtl/l1d/sct_l1d.sv
rtl/l1d/sct_l1d_chk.sv
rtl/l1d/sct_l1d_order_chk.sv
dv/unit/l1d/tb_l1d.sv
