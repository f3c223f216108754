../ecc/ecc_model_pkg.sv
tb.sv
