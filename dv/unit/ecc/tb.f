rtl/ecc/sct_ecc_pkg.sv
rtl/ecc/sct_ecc_enc.sv
rtl/ecc/sct_ecc_dec.sv
dv/unit/ecc/tb_ecc.sv
