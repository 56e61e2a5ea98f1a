[tasks]
prove
cover

[options]
prove: mode prove
prove: timeout 900
cover: mode cover
cover: depth 48
multiclock on

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D FORMAL --top cpd_fv_async_fifo cpd_rst_sync.sv cpd_sync_bits.sv cpd_rst_level.sv cpd_gray_sync.sv cpd_async_fifo.sv cpd_fv_async_fifo.sv
prep -top cpd_fv_async_fifo

[files]
../../rtl/common/cpd_rst_sync.sv
../../rtl/common/cpd_sync_bits.sv
../../rtl/common/cpd_rst_level.sv
../../rtl/common/cpd_gray_sync.sv
../../rtl/common/cpd_async_fifo.sv
cpd_fv_async_fifo.sv
