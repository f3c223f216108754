lbn_pkg.sv
lbn_clock_gate.sv
lbn_ram_1r1w.sv
lbn_txq_scan.sv
lbn_txq_entries.sv
lbn_txq_core.sv
lbn_txq_formal.sv
