[tasks]
conserve
progress
latency

[options]
conserve: mode prove
conserve: depth 4
progress: mode prove
progress: depth 8
latency: mode bmc
latency: depth 24

[engines]
conserve: smtbmc yices
progress: smtbmc yices
latency: smtbmc yices

[script]
conserve: read_slang --top fv_converge sct_cfg_small.sv sct_pkg.sv sct_ram_sp.sv sct_converge_level.sv sct_converge_select.sv sct_converge_core.sv fv_converge_props.sv fv_converge.sv
progress: read_slang -D ENV -D PROGRESS -G BARRIERS=2 --top fv_converge sct_cfg_small.sv sct_pkg.sv sct_ram_sp.sv sct_converge_level.sv sct_converge_select.sv sct_converge_core.sv fv_converge_props.sv fv_converge.sv
latency: read_slang -D ENV -D LATENCY -G BARRIERS=2 --top fv_converge sct_cfg_small.sv sct_pkg.sv sct_ram_sp.sv sct_converge_level.sv sct_converge_select.sv sct_converge_core.sv fv_converge_props.sv fv_converge.sv
prep -top fv_converge

[files]
../../rtl/pkg/sct_cfg_small.sv
../../rtl/pkg/sct_pkg.sv
../../rtl/common/sct_ram_sp.sv
../../rtl/converge/sct_converge_level.sv
../../rtl/converge/sct_converge_select.sv
../../rtl/converge/sct_converge_core.sv
fv_converge_props.sv
fv_converge.sv
