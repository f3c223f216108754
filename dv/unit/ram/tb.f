ram_check.sv
tb.sv
