regs_table.c
tb.sv
error_limit.sv
