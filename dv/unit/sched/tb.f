dfi_timing_check.sv
tb.sv
