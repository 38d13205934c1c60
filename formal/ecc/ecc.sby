[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top fv_ecc sct_ecc_pkg.sv sct_ecc_enc.sv sct_ecc_dec.sv sct_ecc_chk.sv fv_ecc.sv
prep -top fv_ecc

[files]
../../rtl/ecc/sct_ecc_pkg.sv
../../rtl/ecc/sct_ecc_enc.sv
../../rtl/ecc/sct_ecc_dec.sv
../../rtl/ecc/sct_ecc_chk.sv
fv_ecc.sv
