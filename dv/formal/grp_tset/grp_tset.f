lbn_pkg.sv
lbn_sync.sv
lbn_grp_tset.sv
lbn_grp_tset_formal.sv
