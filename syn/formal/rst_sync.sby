[tasks]
prove
cover

[options]
prove: mode prove
prove: timeout 900
cover: mode cover
cover: depth 12
multiclock on

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D FORMAL --top cpd_fv_rst_sync cpd_rst_sync.sv cpd_fv_rst_sync.sv
prep -top cpd_fv_rst_sync

[files]
../../rtl/common/cpd_rst_sync.sv
cpd_fv_rst_sync.sv
