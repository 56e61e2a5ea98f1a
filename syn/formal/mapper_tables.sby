[tasks]
prove
cover

[options]
prove: mode prove
prove: timeout 900
cover: mode cover
cover: depth 8

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS -D CPD_N=1 --top cpd_fv_mapper_tables cpd_pkg.sv cpd_ram_1r1w.sv cpd_fv_ram_1rw.sv cpd_mapper_tables.sv cpd_fv_mapper_tables.sv
prep -top cpd_fv_mapper_tables

[files]
../../rtl/cpd_pkg.sv
../../rtl/common/cpd_ram_1r1w.sv
cpd_fv_ram_1rw.sv
../../rtl/mapper/cpd_mapper_tables.sv
cpd_fv_mapper_tables.sv
