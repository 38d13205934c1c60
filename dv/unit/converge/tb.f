rtl/pkg/sct_cfg_small.sv
rtl/pkg/sct_pkg.sv
rtl/if/sct_warp_ctl_if.sv
rtl/if/sct_redirect_if.sv
rtl/if/sct_branch_if.sv
rtl/if/sct_cta_if.sv
rtl/if/sct_ctrl_if.sv
rtl/common/sct_ram_sp.sv
rtl/common/macros/fakeram7_64x256.sv
rtl/common/macros/fakeram7_256x256.sv
rtl/common/macros/fakeram7_256x32.sv
rtl/converge/sct_converge_level.sv
rtl/converge/sct_converge_select.sv
rtl/converge/sct_converge_core.sv
rtl/converge/sct_converge.sv
rtl/converge/sct_converge_chk.sv
dv/unit/converge/tb_converge.sv
