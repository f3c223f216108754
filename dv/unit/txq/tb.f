+incdir+.
txq_model_pkg.sv
tb.sv
