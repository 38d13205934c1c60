rtl/ecc/sct_ecc_pkg.sv
rtl/ecc/sct_ecc_enc.sv
rtl/ecc/sct_ecc_dec.sv
rtl/ecc/sct_ecc_chk.sv
dv/unit/ecc_props/tb_ecc_props.sv
