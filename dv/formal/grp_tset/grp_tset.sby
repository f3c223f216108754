[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 72
timeout 900

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D FORMAL --top lbn_grp_tset_formal -F grp_tset.f
prep -top lbn_grp_tset_formal

[files]
grp_tset.f
../../../rtl/lbn_pkg.sv
../../../rtl/lbn_sync.sv
../../../rtl/lbn_grp_tset.sv
lbn_grp_tset_formal.sv
