fifo_check.sv
tb.sv
