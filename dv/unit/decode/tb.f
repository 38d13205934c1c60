rtl/pkg/sct_cfg_small.sv
rtl/pkg/sct_pkg.sv
rtl/fetch/sct_fetch_decode.sv
dv/unit/decode/tb_decode.sv
