lbn_pkg.sv
lbn_ecc_pkg.sv
lbn_clock_gate.sv
lbn_slot_timer.sv
lbn_timing.sv
lbn_sched_class.sv
lbn_cmd_sched.sv
lbn_bank_engine.sv
lbn_sync.sv
lbn_reset_sync.sv
lbn_ram_1r1w.sv
lbn_fifo.sv
lbn_ram_fifo.sv
lbn_ecc_enc.sv
lbn_ecc_dec.sv
lbn_wbuf.sv
lbn_dfi_data.sv
lbn_read_capture.sv
lbn_read_output.sv
lbn_read_return.sv
lbn_scrub.sv
lbn_datapath.sv
lbn_txq_scan.sv
lbn_txq_entries.sv
lbn_txq_core.sv
lbn_txn_queue.sv
lbn_hazard.sv
lbn_ingress.sv
lbn_refresh.sv
lbn_power.sv
lbn_init_seq.sv
lbn_maint.sv
lbn_chan_regs.sv
lbn_channel.sv
lbn_apb_bridge.sv
lbn_grp_regs.sv
lbn_grp_tset.sv
lbn_group.sv
