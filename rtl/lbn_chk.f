chk/lbn_ram_1r1w_chk.sv
chk/lbn_fifo_chk.sv
chk/lbn_txn_queue_chk.sv
