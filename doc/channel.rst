Channel microarchitecture
=========================

This document describes the units of ``lbn_channel`` and the signals between them. What is seen at the ports of the block is specified in the interface specification (``interface.rst``). Internal signal names follow the pattern ``source_destination_meaning`` with a stage suffix where a signal belongs to a pipeline stage. Unit prefixes are ``ing`` (ingress and hazard), ``txq`` (transaction queues), ``bke`` (bank engine, scheduler and timing engine), ``dp`` (datapath: write buffer, ECC, read return, scrubber, DFI data), ``mnt`` (maintenance: refresh, power, initialization, quiesce) and ``crg`` (channel registers).

Units
-----

.. list-table::
   :header-rows: 1

   * - instance
     - module
     - contains
   * - ``u_ingress``
     - ``lbn_ingress``
     - request register, decode, ``lbn_hazard``, write-buffer free list, write-beat capture, write responses, credits, read-tag busy vector
   * - ``u_txn_queue``
     - ``lbn_txn_queue``
     - read and write entries, line compare, row-hit bits, scans, guard, drain mode, dependencies, fill-pending
   * - ``u_bank_engine``
     - ``lbn_bank_engine``
     - bank queues, bank state machines, page policy, ``lbn_cmd_sched``, ``lbn_timing``, DFI command registers
   * - ``u_datapath``
     - ``lbn_datapath``
     - ``lbn_wbuf`` (write-data and write-mask RAMs), ``lbn_ecc_enc``, ``lbn_ecc_dec``, ``lbn_read_return``, ``lbn_scrub``, DFI data registers
   * - ``u_maint``
     - ``lbn_maint``
     - ``lbn_refresh``, ``lbn_power``, ``lbn_init_seq``, the quiesce sequence
   * - ``u_chan_regs``
     - ``lbn_chan_regs``
     - status, error log, counters, interrupt status

Request pipeline
----------------

A request is taken into the ingress register in stage 0. In stage 1 its line address is driven on ``ing_txq_lookup_s1`` and the transaction queues answer in the same cycle from their entry flops. ``txq_ing_rd_match_s1`` has one bit per valid read entry with the same line address. ``txq_ing_wr_match_s1`` has one bit per valid write entry with the same line address and its newest-for-line bit set, so at most one bit is set. ``txq_ing_wr_dep_valid_s1``, ``txq_ing_wr_dep_idx_s1`` and ``txq_ing_wr_full_s1`` are the dependency and full-mask bit of that entry, and zero without a match. All compares use the full line address (row, bank and the two column bits), which is kept in flops.

The hazard logic in the ingress decides the action (``hz_action_e``) and, unless it holds the request, inserts it with ``ing_txq_ins_valid_s1`` and ``ing_txq_ins_s1``. A read is inserted into a read entry that the queue allocates, and ``txq_ing_rd_space`` tells whether one is free. A write is inserted into the write entry whose index is its write-buffer line (``wr_line``). A new write entry starts fill-pending. A coalescing write makes its target fill-pending with ``ing_txq_fill_set_valid`` in the cycle of the decision. When both beats of a write and their masks are in the write buffer, ``ing_txq_fill_done_valid`` clears fill-pending and ``ing_txq_fill_done_full`` is ORed into the entry's full-mask bit. A write that is not full is granted as an RMW in ECC builds.

An entry's dependency on write entry W clears when W is granted. The queue guarantees this for an entry inserted in any cycle, including the cycle in which W is granted and the cycle after it, so the ingress never looks at grants. A read that links to W is inserted with W's own dependency.

Write beats go to the write buffer on ``ing_dp_wr_*`` (valid-ready, one beat per transfer). ``ing_dp_wr_mask`` is the byte mask. With ``ing_dp_wr_merge`` low the mask word of the beat is replaced by the mask, and with it high the mask is ORed into the stored mask word. Data bytes are written only where the mask is set. A forwarded read is passed to the completion FIFO on ``ing_dp_fwd_*``.

A scrub correction arrives on ``dp_ing_scrub_*``. The ingress accepts it when write-buffer line 31 is free, writes both mask words of line 31 with zeros (two beats with an empty mask), and inserts it as a write to that line with the ``scrub`` bit. Later writes may coalesce into it under the ordinary rules.

Credits
-------

``up_rd_credit`` counts read-queue entries freed this cycle: one when a read entry is granted (``txq_ing_rd_free``) and one when a read is forwarded, because a forwarded read takes no entry. ``up_wr_credit`` counts write-buffer lines freed this cycle (line 31 excluded) and one for a coalesced write. A line is freed when its write has drained (``dp_ing_drained_*``) and no read is pinned to it (``dp_ing_unpin_*`` releases one pin).

Transaction queues to bank engine
---------------------------------

A grant is registered in stage 2. In stage 3 the granted entry is pushed into its bank queue with ``txq_bke_push_valid`` and ``txq_bke_push``, which the bank engine always accepts. The queues grant bank b only when ``bke_txq_bank_full[b]`` and ``bke_txq_bank_block[b]`` are low and b was not granted in the previous cycle. ``bke_txq_bank_empty`` and ``bke_txq_bank_full`` are registered and include every push up to the previous cycle.

The queues keep each bank's tail row. A grant sets it to the granted row. ``bke_txq_tail_clear[b]`` is a pulse when bank b is closed (PRE, PREA, auto-precharge, refresh or RFM) while its bank queue is empty. A grant to bank b in the same cycle or a push to bank b in the same cycle wins over the clear. ``txq_bke_pend_hit[b]`` and ``txq_bke_pend_miss[b]`` are set when a valid entry of either queue for bank b has its row-hit bit set or clear.

The last column command of a bank queue's head line carries auto-precharge when the bank queue holds no further line to the same row, ``txq_bke_pend_miss[b]`` is set and ``txq_bke_pend_hit[b]`` is clear.

Bank engine to datapath
-----------------------

``bke_dp_wr_start_valid`` is asserted in the cycle that carries the first WR of a line, with the write-buffer line. The datapath reads both beats from the write-data RAM at a fixed offset and drives them on the DFI write lanes ``dfi_t_wrdata`` and ``dfi_t_wrdata`` + 1 cycles after that cycle. With ``bke_dp_wr_start_zero`` the line is written with zeros and valid check bits (initialization fill) and no RAM is read. After the second beat of a non-zero line is read, ``dp_ing_drained_*`` reports the line.

``bke_dp_rd_start_valid`` is asserted in the cycle that carries the first RD of a line, with ``rd_issue_t``, and pushes the issued-read FIFO. ``dfi_rddata_en`` is asserted for two cycles starting ``dfi_t_rddata_en`` cycles after that cycle. For an RMW line the datapath merges the decoded old data into the write buffer under the inverse of the line's mask and then reports ``dp_bke_rmw_done_*`` with the bank, after which the bank engine runs the line's write phase. ``dp_bke_rd_block`` stops new RD commands during a read fault recovery.

Maintenance
-----------

``mnt_bke_adm_*`` admits a transaction directly into a bank queue at the lowest priority: a patrol-scrub read (``TXN_SCRUB``) or an initialization fill write (``TXN_FILL``). ``mnt_bke_cmd_*`` issues MRW, PDE, PDX, SRE and SRX; the scheduler issues a command when every bank is closed and its timing allows, and ``bke_mnt_cmd_ready`` is high in the cycle the command goes out.

``mnt_bke_ref_req[b]`` asks for a per-bank refresh of bank b as soon as its bank queue is empty. ``mnt_bke_ref_urgent[b]`` and ``mnt_bke_rfm_req[b]`` block admissions to bank b and stop its ACTs. Its queued row hits finish, and when the queue is empty or its head needs an ACT the bank is precharged and refreshed (REFpb) or given an RFMpb. ``mnt_bke_refab_req`` blocks every bank, finishes row hits, and issues PREA and REFab. Each refresh, RFM and ACT is reported on ``bke_mnt_*``. ``mnt_bke_close_all`` precharges every bank once its bank queue is empty, and ``bke_mnt_idle`` is high when every bank queue is empty, no burst is in flight and every bank is closed. ``mnt_bke_hold`` stops every command except those of the maintenance command port.

``mnt_txq_stop`` stops new grants. ``mnt_ing_busy`` holds every upstream ready low and is high from reset until initialization ends. ``dp_mnt_busy`` is high while reads are outstanding or completions wait.

Cell budget
-----------

The channel must fit in 20,000 standard cells after synthesis with every feature built in, RAM macros excluded. The count below is made bottom-up before the RTL, at about one cell per flop and one per two-input gate, and is replaced unit by unit by synthesized figures (``make synth TOP=<unit>``).

.. list-table::
   :header-rows: 1

   * - unit
     - contents counted
     - estimate
     - synthesized
   * - ingress and hazard
     - request register, 32-line free list, 64-bit tag vector, pin counts, write-response FIFO, credits, decision
     - 900
     - not yet run
   * - transaction queues
     - 64 entries of row, bank, column, hit, newest, fill-pending, full and dependency flops (about 1,900), 64 line compares of 21 bits (about 1,800), tail-row compares (about 1,000 when shared with the line compare), two 32-entry scans (about 400), eligibility and dependency clear (about 900), payload array of 64 x 12 bits (about 1,100)
     - 7,100
     - not yet run
   * - bank engine, scheduler and timing
     - 16 bank-queue entries of about 45 bits, eight bank state machines and open rows, per-bank and channel counters, slot packing, DFI command registers
     - 2,600
     - not yet run
   * - refresh, RFM, power, init
     - eight debt and activation counters, interval timers, sequencer
     - 1,200
     - not yet run
   * - ECC codecs and scrubber
     - eight encoders and eight decoders of (72,64), scrub address counter
     - 5,000
     - not yet run
   * - 512-bit datapath
     - DFI write and read registers, merge mux, output hold register (design review R2), write-port mux
     - 2,900
     - not yet run
   * - read return control
     - issued-read FIFO, completion FIFO, fault recovery
     - 900
     - not yet run
   * - channel registers and counters
     - error log, interrupt status, counters
     - 1,100
     - not yet run
   * - channel total
     -
     - 21,700
     - not yet run

The first count is over the target. Savings are applied in this order until the count fits with margin: sharing one row comparator per entry between the line compare and the tail-row broadcast on alternate cycles, binary bank codes in every entry, one set of check-bit trees shared by the encoder and the syndrome generator (about 1,100), and 32-bit counters in place of 48-bit ones.
