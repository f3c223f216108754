regs_table.c
tb.sv
