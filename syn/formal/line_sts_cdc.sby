[tasks]
prove
cover

[options]
prove: mode prove
prove: timeout 600
cover: mode cover
cover: depth 40
multiclock on

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_verilog -formal cpd_fv_free.v
read_slang -D FORMAL --top cpd_fv_line_sts_cdc cpd_pkg.sv cpd_rst_sync.sv cpd_fv_sync_bits.sv cpd_rst_level.sv cpd_line_sts_cdc.sv cpd_fv_line_sts_cdc.sv
prep -top cpd_fv_line_sts_cdc

[files]
../../rtl/cpd_pkg.sv
../../rtl/common/cpd_rst_sync.sv
cpd_fv_free.v
cpd_fv_sync_bits.sv
../../rtl/common/cpd_rst_level.sv
../../rtl/rxline/cpd_line_sts_cdc.sv
cpd_fv_line_sts_cdc.sv
