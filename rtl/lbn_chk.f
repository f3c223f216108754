chk/lbn_ram_1r1w_chk.sv
chk/lbn_fifo_chk.sv
chk/lbn_txn_queue_chk.sv
chk/lbn_hazard_chk.sv
chk/lbn_ingress_chk.sv
chk/lbn_bank_engine_chk.sv
chk/lbn_cmd_sched_chk.sv
