[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 1
reach: mode cover
reach: depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL sbm_pkg.sv sbm_ecc_encode.sv sbm_ecc_decode.sv sbm_ecc_formal.sv --top sbm_ecc_formal
prep -top sbm_ecc_formal

[files]
rtl/sbm_pkg.sv
rtl/sbm_ecc_encode.sv
rtl/sbm_ecc_decode.sv
formal/ecc/sbm_ecc_formal.sv
