lbn_pkg.sv
lbn_clock_gate.sv
lbn_sync.sv
lbn_reset_sync.sv
lbn_ram_1r1w.sv
lbn_fifo.sv
