chk/lbn_ram_1r1w_chk.sv
chk/lbn_fifo_chk.sv
chk/lbn_txn_queue_chk.sv
chk/lbn_txq_core_formal_chk.sv
chk/lbn_hazard_chk.sv
chk/lbn_ingress_chk.sv
chk/lbn_bank_engine_chk.sv
chk/lbn_cmd_sched_chk.sv
chk/lbn_ram_fifo_chk.sv
chk/lbn_read_capture_chk.sv
chk/lbn_read_output_chk.sv
chk/lbn_dfi_data_chk.sv
chk/lbn_wbuf_chk.sv
chk/lbn_scrub_chk.sv
chk/lbn_apb_bridge_chk.sv
chk/lbn_init_seq_chk.sv
chk/lbn_power_chk.sv
chk/lbn_maint_chk.sv
chk/lbn_refresh_chk.sv
