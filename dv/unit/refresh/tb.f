refresh_model_pkg.sv
tb.sv
