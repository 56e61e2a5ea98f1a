# The unbounded proof does not converge (abc pdr passed frame 72 without a result, and the k-induction
# step fails without invariants that hold through a flush), so this task is a bounded check. At 52 steps
# it ends in about two minutes on one core, and the solve time grows by half a minute per step there.
# Beside the tests of a two-core CI run it took 586 s, so its time limit is 1200 s.
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 52
bmc: timeout 1200
cover: mode cover
cover: depth 48
multiclock on

[engines]
bmc: abc bmc3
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
