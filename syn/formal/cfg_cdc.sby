[tasks]
prove
cover

[options]
prove: mode prove
prove: timeout 600
cover: mode cover
cover: depth 52
multiclock on

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D FORMAL --top cpd_fv_cfg_cdc cpd_pkg.sv cpd_rst_sync.sv cpd_sync_bits.sv cpd_rst_level.sv cpd_cfg_cdc.sv cpd_fv_cfg_cdc.sv
prep -top cpd_fv_cfg_cdc

[files]
../../rtl/cpd_pkg.sv
../../rtl/common/cpd_rst_sync.sv
../../rtl/common/cpd_sync_bits.sv
../../rtl/common/cpd_rst_level.sv
../../rtl/host/cpd_cfg_cdc.sv
cpd_fv_cfg_cdc.sv
