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
     - bank queues, bank state machines, page policy, ``lbn_cmd_sched`` with ``lbn_sched_class`` and ``lbn_timing``, DFI command registers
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

A request is taken into the ingress register in stage 0. In stage 1 its line address is driven on ``ing_txq_lookup_s1`` and the transaction queues answer in the same cycle from their entry flops. The address comes from a copy of the request register, so the compares in the 64 entries do not share a buffer tree with the insert fields. ``txq_ing_rd_match_s1`` has one bit per valid read entry with the same bank, line column and row signature. The read queue also uses it to scan the reads that hold a write as critical. ``txq_ing_wr_match_s1`` has one bit per valid write entry with the same line address and its newest-for-line bit set, so at most one bit is set. ``txq_ing_wr_dep_valid_s1``, ``txq_ing_wr_dep_idx_s1`` and ``txq_ing_wr_full_s1`` are the dependency and full-mask bit of that entry, and zero without a match. ``txq_ing_wr_granted_s1`` is set when that entry is in its push cycle. The compares read only entry flops, so an entry being pushed still matches, and the hazard logic holds a request that finds a granted write for that cycle. The push decision, which waits for the slot-memory row and the guard compare, therefore never reaches the lookup or the ingress decision. Each write entry keeps its full line address (row, bank and the two column bits) in flops, and each read entry only its bank, column and signature. A read of another row that matches holds a new write as a read of the line would.

The hazard logic in the ingress decides the action (``hz_action_e``) and, unless it holds the request, inserts it with ``ing_txq_ins_valid_s1`` and ``ing_txq_ins_s1``. A read is inserted into a read entry that the queue allocates, and ``txq_ing_rd_space`` tells whether one is free. A write is inserted into the write entry whose index is its write-buffer line (``wr_line``). A new write entry starts fill-pending. A coalescing write makes its target fill-pending with ``ing_txq_fill_set_valid`` in the cycle of the decision. When both beats of a write and their masks are in the write buffer, ``ing_txq_fill_done_valid`` clears fill-pending and ``ing_txq_fill_done_full`` is ORed into the entry's full-mask bit. A write that is not full is granted as an RMW in ECC builds.

An entry's dependency on write entry W clears when W is pushed into its bank queue, and a cancelled push clears nothing. The queue guarantees this for an entry inserted in any cycle, including the cycle in which W is granted and the cycle after it, so the ingress needs no grant state beyond ``txq_ing_wr_granted_s1``. A read that links to W is inserted with W's own dependency.

Write beats go to the write buffer on ``ing_dp_wr_*`` (valid-ready, one beat per transfer). ``ing_dp_wr_mask`` is the byte mask. With ``ing_dp_wr_merge`` low the mask word of the beat is replaced by the mask, and with it high the mask is ORed into the stored mask word. Data bytes are written only where the mask is set. A forwarded read is passed to the completion FIFO on ``ing_dp_fwd_*``.

A scrub correction arrives on ``dp_ing_scrub_*``. The ingress accepts it when write-buffer line 31 is free, writes both mask words of line 31 with zeros (two beats with an empty mask), and inserts it as a write to that line with the ``scrub`` bit. Later writes may coalesce into it under the ordinary rules.

Credits
-------

``up_rd_credit`` counts read-queue entries freed this cycle: one when a read entry is granted (``txq_ing_rd_free``) and one when a read is forwarded, because a forwarded read takes no entry. ``up_wr_credit`` counts write-buffer lines freed this cycle (line 31 excluded) and one for a coalesced write. A line is freed when its write has drained (``dp_ing_drained_*``) and no read is pinned to it (``dp_ing_unpin_*`` releases one pin). The release test counts the pins held at the start of the cycle less the one released in it. A read cannot pin a line whose write has drained, because the write has left the queues and matches no lookup, so the test needs no pin taken in the same cycle and the lookup stays off the credit count. ``lbn_ingress_chk`` asserts that no pin is taken on a drained line.

Transaction queues to bank engine
---------------------------------

A grant is registered in stage 2. In stage 3 the granted entry is pushed into its bank queue with ``txq_bke_push_valid`` and ``txq_bke_push``, which the bank engine always accepts, unless the queues cancel the push. ``bke_txq_bank_empty`` and ``bke_txq_bank_full`` are registered and include every push and every maintenance admission up to the previous cycle. The queues register all three bank flags again before the scan reads them. They grant bank b only when ``bke_txq_bank_full[b]`` and ``bke_txq_bank_block[b]`` were low in the previous cycle, b was not granted in the previous cycle, and no push to b in the previous cycle found its bank queue holding a line. No grant therefore meets a full bank queue, and a block stops grants one cycle after the flag rises.

The queues keep each bank's tail row. A push sets it to the pushed row. ``bke_txq_tail_clear[b]`` is a pulse when bank b is closed (PRE, PREA, auto-precharge, refresh or RFM) while its bank queue is empty, and it drops the tail row. A push to bank b in the same cycle wins over the clear. The tail row is also dropped in the cycle after ``bke_txq_bank_empty[b]`` falls without a push, which is how the queues see a maintenance admission. In the push cycle the granted row, read from the slot memory, is compared with the bank's tail row. In guard builds a row miss cancels the push when its bank queue is not empty or when the entry was granted with its predicted-hit bit set, so a maintenance line that entered the bank queue first also stops a miss. ``txq_bke_pend_hit[b]`` and ``txq_bke_pend_miss[b]`` are set when a ready entry of either queue for bank b, the one in the grant register included, has its predicted row-hit bit set or clear.

The last column command of a bank queue's head line carries auto-precharge when the bank queue holds no further line to the same row, ``txq_bke_pend_miss[b]`` is set and ``txq_bke_pend_hit[b]`` is clear.

Bank engine to datapath
-----------------------

``bke_dp_wr_start_valid`` is asserted in the cycle that carries the first WR of a line, with the write-buffer line. The datapath reads both beats from the write-data RAM at a fixed offset and drives them on the DFI write lanes ``dfi_t_wrdata`` and ``dfi_t_wrdata`` + 1 cycles after that cycle. With ``bke_dp_wr_start_zero`` the line is written with zeros and valid check bits (initialization fill), read from line 31, which the write buffer clears after reset. After the second beat of a non-zero line is read, ``dp_ing_drained_*`` reports the line.

``bke_dp_rd_start_valid`` is asserted in the cycle that carries the first RD of a line, with ``rd_issue_t``, and pushes the issued-read FIFO. ``rd_issue_t.start_p1`` is 1 when that RD went in slot p1, so that the datapath knows the cycle in which the PHY returns the line. ``dfi_rddata_en`` is asserted for two cycles starting ``dfi_t_rddata_en`` cycles after that cycle. For an RMW line the datapath merges the decoded old data into the write buffer under the inverse of the line's mask and then reports ``dp_bke_rmw_done_*`` with the bank, after which the bank engine runs the line's write phase. ``dp_bke_rd_block`` stops new read lines during a read fault recovery, and while the first read line after a restart (core reset, recovery, training window or timing-set update) is out, so that this line returns alone and its return offset is measured without a line behind it.

Maintenance
-----------

``mnt_bke_adm_*`` admits a transaction directly into a bank queue at the lowest priority: a patrol-scrub read (``TXN_SCRUB``) or an initialization fill write (``TXN_FILL``). ``mnt_bke_cmd_*`` issues MRW, PDE, PDX, SRE and SRX; the scheduler issues a command when every bank is closed and its timing allows, and ``bke_mnt_cmd_ready`` is high in the cycle the command goes out.

``mnt_bke_ref_req[b]`` asks for a per-bank refresh of bank b as soon as its bank queue is empty. ``mnt_bke_ref_urgent[b]`` and ``mnt_bke_rfm_req[b]`` block admissions to bank b and stop its ACTs. Its queued row hits finish, and when the queue is empty or its head needs an ACT the bank is precharged and refreshed (REFpb) or given an RFMpb. ``mnt_bke_refab_req`` blocks every bank, finishes row hits, and issues PREA and REFab. Each refresh, RFM and ACT is reported on ``bke_mnt_*``. ``mnt_bke_close_all`` precharges every bank once its bank queue is empty, and ``bke_mnt_idle`` is high when every bank queue is empty, no burst is in flight and every bank is closed. ``mnt_bke_hold`` stops every command except those of the maintenance command port, in the cycle it rises and until one cycle after it falls.

``mnt_txq_stop`` stops new grants and patrol-scrub admissions. ``mnt_dp_scrub_hold`` stops the scrubber's interval in the same states except power-down, where the interval keeps counting so that a due scrub read can wake the channel. ``mnt_ing_busy`` holds every upstream ready low and is high from reset until initialization ends. ``dp_mnt_busy`` is high while reads are outstanding or completions wait.

``lbn_power`` counts idle cycles for power-down and self-refresh in one 16-bit saturating counter. The channel is empty when no request is offered, the ingress and the transaction queues are empty, ``dp_mnt_busy`` is low and ``bke_mnt_idle`` is high. An offered request and every state other than normal operation and power-down clear the count, and while it is zero every cycle in which the channel is not empty clears it again. A count above zero therefore means that the channel has been empty since, and a patrol-scrub read that enters it then, or the correction that may follow the read through the ingress, leaves the count running. The entry itself still waits for an empty channel with no scrub read waiting, so a power-down or self-refresh that falls due during a patrol read comes once its line has returned and its bank is closed. The zero test of the count needs no flop of its own and adds 5 cells to the unit (287 to 292, ``make synth TOP=lbn_power``).

The four refresh and RFM requests leave ``lbn_refresh`` from flops, so that no setting, debt or activation count reaches the bank block and the queue scan in the cycle it changes. Each request follows its cause by one cycle. It also stays high for one cycle after the REFpb, REFab or RFMpb that pays it, which the bank engine cannot act on because the bank is then within tRFCpb, tRFCab or tRFM.

The extra cycle is taken from the margin of the deadline rule, and the rule itself is unchanged. A bank at ``ref_postpone_max`` is urgent one cycle later than its debt shows it, and from then it still has the rest of a full round (8 x tREFIpb_eff, 436 cycles at ``TEMP_RATE_4X`` with the default timing set) less that cycle before its next tick would pass the limit. The training-window limit of the specification keeps every bank below the postpone limit when a window ends, so it does not change either.

The refresh interval counter has no adder in its loop. In each cycle it loads one of four values, each formed from flops alone: the interval before refresh counting starts, the reload at a tick, the count less two in a counted cycle, and the count itself while counting stops. ``ini_ref_run``, ``ref_en``, ``pwr_ref_freeze`` and the tick only select among them. A rate change is registered as one select for each step up or down, and the count after it comes from the counter through fixed shifts. On a rise the count is held at 3 or more, so that the three DRAM clocks of the rise come off in the same constant decrement as the two of the cycle. A tick finds the count at 0, 1 or 2, so the reload is the interval less 2, less 1 or unchanged, and all three are formed from the registered interval. Each activation counter likewise forms its count less ``rfm_ref_decrement`` and less ``rfm_threshold`` before the refresh and RFM reports arrive, and takes its two threshold compares from the borrows.

Frequency switch
~~~~~~~~~~~~~~~~

A switch reuses the self-refresh path of ``lbn_power``. ``for_sr_q``, which marks a quiesce taken for
an idle or requested self-refresh, is clear for a switch, so the unit needs no new state. A quiet
channel with ``grp_chn_tset_req`` and ``grp_chn_tset_switch`` goes to SR entry instead of waiting
for the load. In the self-refresh that follows, only the fall of ``grp_chn_tset_req`` ends the
residency wait, and neither ``grp_chn_pwr_req`` nor a training request is looked at. The exit runs
the usual SRX and REFab, and then, when a load has marked registers to write, the writes of an
update before the acknowledge falls.

The load in self-refresh marks the kept mode registers that differ and restarts the residency
counter with the new tXS. ``lbn_init_seq`` presents the marked writes only while ``lbn_power`` is
in its write state, so no MRW meets a device in self-refresh. The refresh unit restarts its
interval count at the SRX of a switch, with a tick in the next cycle, so nothing counted in the old
clocks survives. ``grp_chn_clk_ready`` only gates the end of initialization step 1.

The group's part is ``lbn_grp_tset`` beside the group registers. It runs the apply of an update and
of a switch, keeps the active set's copy and code, drives the group's term of ``dfi_init_start``
and ``dfi_frequency``, times the accept and lock phases with one counter, and runs the clock
handshake, whose acknowledge passes through ``lbn_sync``. The eight acknowledges, accepts and locks
are registered before they reach its state machine, so the group's added paths start at flops.

Channel counters
~~~~~~~~~~~~~~~~

Each of the nine counters of ``lbn_chan_regs`` keeps its lower bits (4 bits, 10 for the occupancy) in flops with their own adder and its upper 28 bits behind a clock gate. A carry out of the lower bits is held as pending until a service pointer, which visits one counter a cycle, adds it to the upper bits through one shared incrementer. A read takes the incrementer for its cycle to add the pending carry of the counter it reads, so reads are exact. A read access takes at most one cycle in five, so every pending carry is served within 11 cycles, before its lower bits can wrap again (16 cycles at one event or 64 occupancy a cycle).

Settings timing
~~~~~~~~~~~~~~~

The group broadcasts ``grp_chn_cfg`` and ``grp_chn_timing`` from its own flops, and no channel registers them again. With the requests registered, every path from a maintenance field of either input ends in a maintenance flop within one cycle, and none of them is among the worst paths of ``make synth TOP=lbn_channel``. These fields therefore need neither a boundary register nor a timing exception.

.. list-table::
   :header-rows: 1

   * - fields
     - read by
     - handling
   * - ``ref_*``, ``rfm_*``
     - refresh debt and activation counters, request flops
     - single-cycle path into ``lbn_refresh`` flops
   * - ``pd_en``, ``pd_idle``, ``sr_en``, ``sr_idle``
     - power state machine
     - single-cycle path into ``lbn_power`` flops
   * - ``t_refi_pb``, ``t_refi``
     - refresh interval
     - registered at the input of ``lbn_refresh``
   * - ``t_xs``, ``t_rl``, ``t_wl``, ``t_wr``
     - self-refresh residency, mode-register values and their compare at a load
     - single-cycle path into ``lbn_power`` and ``lbn_init_seq`` flops
   * - ``dfi_t_wrdata``, ``dfi_t_rddata_en``, ``dfi_t_rdlat_max``
     - write drain and read enable schedules, fault wait
     - single-cycle path into ``lbn_datapath`` flops, changed only while no line is in flight

Cell budget
-----------

The channel must fit in 20,000 standard cells after synthesis with every feature built in, RAM macros excluded. Each unit has a budget line, and each was recounted bottom-up at two cells per flop before its RTL was changed. The synthesized figures come from ``make synth TOP=<unit>`` and, for the total, ``make synth TOP=lbn_channel``, which optimizes across the unit borders. The channel misses the target (see ``known_issues.rst``).

.. list-table::
   :header-rows: 1

   * - unit
     - contents counted
     - budget
     - count
     - synthesized
   * - ingress and hazard
     - request register, 32-line free list, 64-bit tag vector, two-bit pin counts (a fourth linked read waits at the ingress), write-response FIFO, credits, decision
     - 2,900
     - 900 (first count, one cell a flop)
     - 2,357
   * - transaction queues
     - recounted at two cells a flop: entry flops of bank, hit, age, dependency and status bits, read columns and signatures and write line addresses (about 3,300), tail rows, counters, grant registers and registered bank flags and summaries (about 560), 64 lookup compares (about 1,250), per-entry eligibility, broadcast and per-bank summaries (about 2,200), dependency clear (about 550), two 32-entry scans (about 500), ten row comparators (about 330), state updates and control (about 1,000), row, column and payload in the slot macro
     - 5,000
     - 9,680
     - 11,051
   * - bank engine, scheduler and timing
     - recounted at two cells per flop: 16 bank-queue entries of 32 bits (1,024), 24 bank timers of 8 or 10 bits and 8 channel timers, each with a slot bit, and the bank tRCD flags (700), bank state, request and block flops, age order, datapath starts and DFI command registers (560), about three gates per timer bit (900), queue reads and the push and admission row compares (520), picks, slot packing and control (1,340)
     - 4,000
     - 5,080
     - 5,467
   * - refresh, RFM, power, init
     - 278 flops (eight 5-bit debts, eight 8-bit activation counts, 13-bit interval counter, 25 request flops, idle and residency timers, fill address, three kept 8-bit mode-register values and their 3-bit write mask), eight saturating subtractors and 16 threshold compares (about 550), debt steps and compares (about 300), interval scaling (about 150), three 8-bit mode-register compares (about 50), power and init state machines (about 450)
     - 1,400
     - 2,060
     - 2,189
   * - datapath (codec, buffers' control, read return, scrubber, DFI data)
     - recounted without the DFI registers and the zero gating: eight encoders (about 740) and eight decoders with correction (about 2,760), write-buffer write-port mux (576), read-buffer write mux for the copies (576), mask and poison write registers (160), issued-read and completion FIFO control, window checks, announcements of arriving beats, drain and read-enable schedules and scrubber (about 1,400)
     - 5,300
     - 6,210
     - 7,332
   * - channel registers and counters
     - 430 flops (upper 28 bits of nine counters behind clock gates, their 4-bit and 10-bit lower parts, carry and service state, the one-hot select of the shared counter, ECC and protocol logs, interrupt status, read word), one shared 28-bit incrementer with its 9-way multiplexer (about 180), lower-part adders and clears (about 110), read multiplexer of 18 words (about 250), logs and interrupts (about 100)
     - 1,200
     - 1,490
     - 1,371
   * - channel total
     -
     - 20,000
     - 25,420
     - 29,777

Frequency switching and the other changes from release 1.0 (commit 2a5a99d) to release 1.1 (commit 0bd3d57) added 239 cells to the default build, against the 150 cells allowed for the switch (see ``known_issues.rst``). The channel's part of the switch lies in ``lbn_maint`` and the three units inside it, and the bank engine's timing engine now forms the PREA timing check. The table gives each of them synthesized alone on both trees (``make synth TOP=<unit>``). A second run on each tree gave the same counts.

.. list-table::
   :header-rows: 1

   * - unit
     - release 1.0
     - release 1.1
     - change
   * - ``lbn_power``
     - 267
     - 288
     - +21
   * - ``lbn_refresh``
     - 1,362
     - 1,377
     - +15
   * - ``lbn_init_seq``
     - 479
     - 490
     - +11
   * - ``lbn_maint`` (the three above included)
     - 2,167
     - 2,189
     - +22
   * - ``lbn_bank_engine``
     - 5,453
     - 5,467
     - +14
   * - ``lbn_channel``
     - 29,538
     - 29,777
     - +239
   * - ``lbn_channel`` with kept units (``KEEP_UNITS=1``)
     - 30,042
     - 29,817
     - -225

The units alone account for 36 of the 239 cells. The rest comes from the flat synthesis of the channel, which optimizes across the unit borders and reaches a different result for the whole once any unit changes. At release 1.0 the flat channel came out 193 cells below the sum of its six units synthesized alone (29,731), and at release 1.1 it is 10 cells above that sum (29,767). With the units kept as modules the channel is 225 cells smaller than at release 1.0, and the transaction queues alone, whose RTL did not change, have 237 fewer cells there.

The maintenance and register rows are recounted at two cells per flop. Both units stay over their lines of 1,400 and 1,200 cells. The registers hold 294 counter flops (588 cells) at the widths that the specification needs, and the activation and debt counters of the eight banks alone take about 1,000 cells.

The bank engine, scheduler and timing engine miss their line of 4,000 cells (``make synth TOP=lbn_bank_engine``, about 1,130 registers). The timers are down to three a bank, and most of the remaining cells are in the bank-queue entries, their reads and the picks. A narrower entry needs its row, tag and link to come from the transaction queues' slot memory at the line start.

The transaction queues take the largest share. Their entry flops alone (bank, hit, age, dependency and status bits, the read columns and signatures, and the write line addresses that the exact lookup needs) come to about 3,300 cells, so the queue budget of 5,000 cannot hold them together with the 64 lookup compares and the per-entry eligibility. The datapath is over its line by its eight encoders and eight decoders (about 3,500 cells) and the two 512-bit write multiplexers. Savings not taken: one set of check-bit trees shared by the encoder and the syndrome generator (about 700 cells), which needs the drain's RAM read and a read beat's arrival never to fall in the same cycle, and bank-queue entries without row, tag and link, which needs the line start to read them from the queues' slot memory.

The figures of this section were taken before the read classes were added. The classes add to the transaction queues the 32 class flops and their flag, a second read scan with its pointer and the select, the 4-bit run counter with its compare, and the hold boost, which were counted at about 500 cells against an allowance of 600 cells per channel. The table gives each figure on this tree and on the tree before the classes (commit 4be13cd). The queues alone gained 78 flops, and in the other four builds the channel grew by 410 (no ECC), 676 (no guard), 656 (no RFM) and 636 (no counters) cells on the same two trees.

.. list-table:: Read classes in synthesis
   :header-rows: 1

   * - run
     - before the classes (4be13cd)
     - classes in the read queue (release 1.3)
     - classes also at the line start
   * - ``make synth TOP=lbn_txn_queue``, cells
     - 11,063
     - 11,463
     - not run again (the class rides in the slot memory)
   * - ``make synth TOP=lbn_cmd_sched``, cells
     - 3,451 (release 1.3 tree)
     - 3,451
     - 3,542
   * - ``make synth TOP=lbn_bank_engine``, cells
     - 5,756 (release 1.3 tree)
     - 5,756
     - 5,899
   * - ``make synth TOP=lbn_channel``, cells
     - 29,870
     - 30,164
     - 30,411 (+541 over 4be13cd)
   * - ``make synth TOP=lbn_channel``, worst setup slack
     - +159.5 ps
     - +221.0 ps
     - +202.5 ps
   * - ``make synth TOP=lbn_group``, worst setup slack
     - +127.9 ps
     - +43.6 ps
     - +185.9 ps (247,340 cells)

The class at the line start adds 16 class flops in the bank queues, eight registered head classes, the class hold over the older heads, the mask of the pick candidates and the 4-bit run count with its flags. Synthesized alone, the scheduler grew by 91 cells and the bank engine, which contains it, by 143. The flat channel grew by 247 over release 1.3, so the classes together add 541 cells against their allowance of 600. The first version of the class order, with a second age pick over the critical heads, came to 30,596 cells (+726) with +195.3 ps.

Layout
------

``make pnr`` places and routes the channel whole and the units that sit beside the channels in the group (``lbn_reset_sync``, ``lbn_apb_bridge``, ``lbn_grp_regs`` and the apply sequencer ``lbn_grp_tset``) one by one. Synthesized alone the apply sequencer has 1,009 cells and +540.4 ps of worst setup slack (``make synth TOP=lbn_grp_tset``), and ``lbn_grp_regs`` has 2,937 cells and +453.5 ps (``make synth TOP=lbn_grp_regs``). The group itself, 251,682 cells after synthesis, is past the 40,000 cells that one layout run takes, so it is synthesized and timed whole by ``make synth TOP=lbn_group`` only. Each unit is synthesized from the default build with the block constraints (``syn/lbn.sdc``), and every unit is laid out from the one configuration in ``syn/pnr/config.mk``. Timing is checked after extraction at the slow corner (WC, SS cells at 0.63 V and 100 °C) and at the fast corner (BC, FF cells at 0.77 V and 25 °C), with clk at 2,222 ps and pclk at 1,000 ps.

The channel is laid out whole, with its six units (``lbn_ingress``, ``lbn_txn_queue``, ``lbn_bank_engine``, ``lbn_datapath``, ``lbn_maint`` and ``lbn_chan_regs``) kept as modules through synthesis and layout, so that the routed channel is proved equal to the RTL unit by unit (see ``verification.rst``). Synthesis keeps the ports of the RTL at these borders and optimizes nothing across them. The router keeps the modules, but its buffers may drive a unit's output from the parent and add ports to the unit. The units are listed in ``syn/synth.mk`` (``KEPT_UNITS_lbn_channel``).

The channel core is sized for 45% utilization, cells and macros together, and the group units for 30%, which leaves room for their ports. The reset synchronizer gets a fixed 12 µm core, because the M5 and M6 supply straps are 5.4 µm apart. Macros are placed by the flow with a 2 µm halo.

Port delays are 30% of the period as maximum and 5% as minimum delay, at every input and output (666.6 ps and 111.1 ps for clk, 300 ps and 50 ps for pclk). In synthesis and until the clock tree is built they count from the virtual clocks ``clk_virtual`` and ``pclk_virtual``, which carry the same ideal latency of 230 ps as the real clocks, so a port path is timed like a path between two registers. After the tree is built, every port delay counts from the real clock at a flip-flop of the unit (``syn/pnr/port_reference.tcl``). The input hold and output setup checks count from the flip-flop that the tree reaches first, and the input setup and output hold checks from the one that it reaches last. Each corner takes the arrival at these pins from its own tree, so the ports are checked at BC with the BC tree and at WC with the WC tree, and no port check assumes a neighbour clocked earlier or later than every flip-flop of the unit. Clock tree synthesis then aims at no latency of its own, and each tree takes its natural length.

The reset inputs of the laid-out units (``rst_n``, and ``presetn`` of the bridge) carry the resets that the group's reset synchronizers have already released on the unit's own clock, so they are timed like the other inputs of that clock, and the layout checks the recovery and removal of every asynchronous set and reset pin. In the group, ``rst_n`` and ``presetn`` reach only the two reset synchronizers (``u_core_reset`` and ``u_apb_reset``), whose release is asynchronous by design, so the paths from these ports to the synchronizers are false paths. The reset synchronizer laid out alone times its reset input like any other input, which is stricter than the group needs.

Only the APB bridge has paths between clk and pclk. The request and acknowledge levels and the clear handshakes cross through two-stage synchronizers, and beside them 82 bits cross as bundled data without one: the address, write data and write flag, which the core half captures on ``core_serve``, and the read data and error, which the APB half captures on ``apb_answer``. Every path from one clock to the other has a maximum delay of one period of the capturing clock with the clock latency left out (``set_max_delay -ignore_clock_latency``), 2,222 ps into clk and 1,000 ps into pclk, and no hold check. Bundled data are captured two edges of the capturing clock after the first stage of the synchronizer has taken the level that covers them, so the limit leaves them at least one period to spare.

.. list-table:: Clock arrival at the registers after layout (``make pnr-layout``, ps)
   :header-rows: 1

   * - unit
     - clock
     - WC, earliest to latest
     - BC, earliest to latest
   * - ``lbn_reset_sync``
     - clk
     - 18.0 to 21.2
     - 9.4 to 10.7
   * - ``lbn_apb_bridge``
     - clk
     - 74.3 to 81.5
     - 39.0 to 42.6
   * - ``lbn_apb_bridge``
     - pclk
     - 29.4 to 37.9
     - 17.6 to 23.4
   * - ``lbn_grp_regs``
     - clk
     - 73.4 to 92.5
     - 43.0 to 55.3
   * - ``lbn_grp_tset``
     - clk
     - 88.3 to 98.8
     - 46.1 to 52.4
   * - ``lbn_channel``
     - clk
     - 187.9 to 442.9
     - 108.6 to 249.5

The earliest arrivals of the channel are at its register-file macros, which the tree reaches before its first flip-flop, from which the ports are timed.

A unit passes when the router leaves no violation, every net of two or more pins is routed, the rule check of the finished layout finds no violation, and the worst setup, hold, recovery and removal slack are at least 0 ps at both corners. Every asynchronous set and reset pin that is not tied to a constant must have a recovery and a removal check at both corners, and a unit whose report lacks them fails. The setup and hold figures are the worst of all late and early checks, recovery and removal included. The figures of each unit are written to ``build/pnr/<top>/layout_checks.rpt``, and the routed netlist, SDC, DEF, ODB, GDS and SPEF are kept beside it as ``6_final.*``. Cells are counted after layout without fill and tap cells, so they include the port, clock-tree, repair and hold buffers. Hold buffers are counted by their instance names (``hold`` and a number).

.. list-table:: Layout results (``make pnr``, worst slack in ps, every total negative slack 0)
   :header-rows: 1

   * - unit
     - cells
     - hold buffers
     - core area
     - utilization
     - WC setup
     - WC hold
     - WC recovery
     - WC removal
     - BC setup
     - BC hold
     - BC recovery
     - BC removal
     - run time
   * - ``lbn_reset_sync``
     - 10
     - 0
     - 138.6 µm²
     - 0.8%
     - +1,428.5
     - +68.5
     - +1,552.2
     - +95.9
     - +1,498.3
     - +31.7
     - +1,552.6
     - +101.5
     - 48 s
   * - ``lbn_apb_bridge``
     - 753
     - 0
     - 284.7 µm²
     - 36.2%
     - +272.7
     - +52.1
     - +527.5
     - +52.1
     - +334.9
     - +30.8
     - +618.8
     - +50.0
     - 47 s
   * - ``lbn_grp_regs``
     - 4,170
     - 0
     - 1,560.3 µm²
     - 36.3%
     - +515.6
     - +76.3
     - +1,223.4
     - +141.0
     - +710.2
     - +36.5
     - +1,387.4
     - +123.3
     - 61 s
   * - ``lbn_grp_tset``
     - 1,835
     - 0
     - 597.1 µm²
     - 40.8%
     - +518.7
     - +62.1
     - +1,372.4
     - +122.4
     - +710.0
     - +28.6
     - +1,469.0
     - +116.3
     - 55 s
   * - ``lbn_channel``
     - 35,698 and 29 macros
     - 273
     - 24,880.0 µm²
     - 46.8%
     - +367.3
     - +56.0
     - +902.3
     - +137.5
     - +660.3
     - +25.2
     - +1,246.1
     - +114.1
     - 198 s

Every unit has no router violation and every net routed.

The figures come from a run of ``make pnr NUM_CORES=4`` on this tree, with the group netlist given by ``GLS_NETLIST`` and testbench builds and simulations beside it. Every unit passes, and ``make pnr-layout`` took 432 s for the five units and their checks, ``make pnr-equiv`` 92 s and ``make gls`` 74 s. The apply sequencer has 498 input and 243 output bits, and 740 of its 1,838 cells were port buffers in the layout of release 1.4. These lift its utilization from the 30% that its core is sized for to 40.8%, and the 597.1 µm² core still takes every pin.

Every RAM of the channel is tiled from ``fakeregfile_64x64``, the read buffer (``u_datapath.u_read_return.u_buffer_ram``) as two rows of eight. The platform abstract of ``fakeregfile_128x64`` draws its M4 supply rails to 0.048 µm from the pin edge, and 52 of its signal pins lie on the tracks of those rails and end 0.024 µm short of them, so the router cannot reach these pins without a spacing, end-of-line or short violation. A channel whose read buffer was built of eight of these macros had 1,523 router violations after layout, 1,519 of them at their pin edges. The ``fakeregfile_64x64`` abstract leaves 0.072 µm at the same place and routes clean.

Before the synthesis aim and the queue, lookup and refresh changes of Synthesis timing, the channel entered layout with 29,632 cells and a worst setup slack of -2.3 ps with kept units (``make synth TOP=lbn_channel KEEP_UNITS=1``), against 29,634 cells and +11.3 ps flat. The worst path of both ran inside the transaction queues and crossed no kept border. Synthesis times the channel with an ideal clock and wires estimated from fan-out. The table below compares layouts of that earlier RTL.

The kept borders cost little area but lengthen the clock tree. The table compares three layouts of the channel by ``make pnr-layout/lbn_channel``: flat with the single port latency of 230 ps, the channel with kept units and the same port timing, and the channel as laid out now. The middle one was run with the router flattening the netlist, and gave the same cells and slack when the router kept the modules.

.. list-table:: Cost of the kept units in the channel (slack in ps)
   :header-rows: 1

   * - layout
     - flat, one port latency
     - kept units, one port latency
     - kept units, ports from the tree
   * - cells after layout, macros excluded
     - 35,833
     - 36,630
     - 34,779
   * - hold buffers
     - 829
     - 307
     - 205
   * - WC setup / hold
     - +348.6 / +56.1
     - +185.0 / +62.7
     - +217.1 / +54.1
   * - BC setup / hold
     - +631.9 / +18.0
     - +564.3 / +16.8
     - +607.8 / +25.7
   * - clock tree after tree synthesis at WC
     - 246.2 to 332.9 ps
     - 327.1 to 463.5 ps
     - 243.1 to 502.1 ps
   * - cells and setup slack after synthesis
     - 29,634, +11.3
     - 29,632, -2.3
     - 29,632, -2.3

The tree of the kept channel is longer and wider than the flat one, which takes 131 ps to 164 ps off the worst setup slack at WC. The figures after tree synthesis are the router's own report (CTS-0901), and the trees come out shorter after extraction. Synthesis of the kept channel takes 9 s against 7 s for the flat one.

Transaction queue implementation
--------------------------------

Entries hold only what the scan and the lookup need, and the rest of every entry sits in the slot memory. Bank fields are binary (3 bits). Each entry's insert-only fields (bank, column, dependency index, and the row of a write entry or the signature of a read entry) and each bank's tail row sit behind their own clock gate, so they need no enable multiplexer. The queue logic is written for any depth and bank count (``lbn_txq_core``), so its proofs run at four entries and two banks.

The 64-slot memory (read entries in slots 0 to 31, write entries in 32 to 63) holds the row, column and read payload of every entry in one 64x64 register-file macro. It is written at every insert and read every cycle at the pick of the queue that would be granted, so the granted entry's fields are at the macro output in stage 3. The scan pointer holds the last granted entry, and the scan starts strictly above it. The lowest set bit is found by a parallel prefix OR, which synthesis does not turn into a ripple chain as it does a subtract.

The queues have ten row comparators of 16 bits. At the push the macro output is compared with the tail row of every bank, and the granted bank's one-hot flops select the result, so the guard does not wait for the binary push bank, whose buffer tree reaches every entry and the bank engine. Two more are on the insert path (the new row against the tail row and against the row being pushed, selected by the push, which settles late). Per entry there are only the signature compare of the broadcast and the lookup compares: 21 bits for a write entry and 7 bits (bank, column and a 2-bit signature) for a read entry.

Five choices keep the scan path, from the entry flops through eligibility and the scan to the slot-memory read address, short of the push decision, the macro and the bank engine:

* The entry part of eligibility (valid, no fill pending, no open dependency and the age rule) is registered in a ready vector of each queue, computed from the next entry state. The scan starts from these flops, and only the bank masks (the bank granted in the previous cycle, bank full, bank block and the row-hit admission) are applied after them. The vector equals the ready term of the current entry state in every cycle, which ``lbn_txn_queue_chk`` asserts. An insert always lands on a free entry, which is not old, so the next age epoch is taken from the entries already held and the insert from the ingress stays off the epoch and urgency terms.
* The granted bank is registered one-hot at the grant, so the bank mask of the next scan comes from a flop. The binary bank pushed to the bank engine is encoded from it.
* The bank masks are formed from flops alone. ``bke_txq_bank_full``, ``bke_txq_bank_block`` and ``bke_txq_bank_empty`` are registered in the queues, and a bank that took a push into a bank queue holding a line is left out for one more cycle, because that push may have filled it. The miss and hit summaries of the served queue are registered as well, so the admission rules see them one cycle old. They only steer which misses wait, and the guard at the push still reads ``bke_txq_bank_empty`` of its own cycle, so the late view costs grants but never admits a miss to a bank queue holding a line.
* The per-bank summaries behind the admission rules and ``txq_bke_pend_*`` are taken over the ready vector and the hit bits alone, so they do not wait for the guard. The entry in the grant register is still ready and counts. A bank let back in by the late bank view is refilled a cycle later, and a hint that left the granted entry out closed the row under the last hit of a run (``top_queue_guard_pattern``). In the admission rules it can only hold back its own bank for one cycle after its push, which costs performance only.
* The comparisons of the age, drain and streak counters with their limits are registered, computed for each possible next count, so the settings and the late grant stay off the scan path without changing any decision. The clear and the step of the drain count are decoded from the scan results rather than from the grants, which drive the grant registers.

The push is decided in two parts. The try (a grant whose write entry is not fill-pending) comes from flops, and the guard result settles after the macro output and the compare. The entries take the two apart and keep the guard result to the last gates of each term. The next age-epoch flag, which is an OR over every entry, is formed for both outcomes of the push and selected by the guard result.

The hit bit of the granted entry is registered with the grant (``grant_hit_q``), beside the granted bank, so the guard reads it from a flop when it refuses a predicted hit that misses into an empty bank queue. A hit granted in the cycle in which its bank's tail row is dropped is therefore refused as well. Reading the entry's bit in the push cycle instead, which lets that grant in as a miss, gave 11,803 to 11,899 cells in the forms tried against 11,527 (``make synth TOP=lbn_txn_queue``).

The signature width ``ROW_SIG_W`` trades entry flops and compare gates against false hits. A false hit costs one grant and leaves the entry to the miss rule, and it never admits a miss. The width was chosen by measurement of the two targets that depend on it. A width of 2 keeps both with margin and gives the random-read utilization of a width of 4, which is about 390 cells larger, so 2 is the default. The cell counts come from ``make synth TOP=lbn_txn_queue PARAMS="ROW_SIG_W=n"`` and the rest from a harness build with ``-GROW_SIG_W=n``, refresh on and seed 1. The random-read column was measured on the whole array before the guard refused false hits into empty bank queues, and at a width of 2 this tree gives 62.2% (``top_perf_gups``). The other columns come from earlier releases.

.. list-table::
   :header-rows: 1

   * - ``ROW_SIG_W``
     - cells
     - random 128 B reads (``top_perf_gups``, at least 60%)
     - SPMV bytes per ACT against FR-FCFS (``top_perf_spmv``, at least 95%)
     - streaming reads (``top_perf_streaming``, at least 88%)
   * - 1
     - 11,040
     - 62.1%
     - 99.2%
     - 96.2%
   * - 2
     - 11,041
     - 62.5%
     - 99.0%
     - 95.8%
   * - 4
     - 11,428
     - 62.5%
     - 98.6%
     - 95.8%

The queues alone were synthesized for ASAP7 at the slow corner and 450 MHz (``make synth TOP=lbn_txn_queue``), with the slot memory in one 64x64 register-file macro. Before the read classes were added they had 11,051 cells and 306.6 ps to spare in the default build, and this tree gives 11,527 cells and 302.9 ps.

The queues miss their line of 5,000 cells by about 6,000. The flops that the entries must keep come to 1,632 (about 3,300 cells at two cells a flop), and with the tail rows, counters, grant registers and registered bank view the queues hold about 2,000 flops. The rest is the logic that each of the 64 entries needs every cycle: the lookup compares, the bank-indexed eligibility, broadcast and tail-clear selects, the per-bank summaries and the dependency clear. The write line addresses and read signatures with their compares (about 2,500 cells) were counted with the ingress in the budget, but the port interface between the units keeps them in the queues, and the ingress line of 2,900 would not hold them beside its own 2,380 cells either. The front end (queues and ingress) therefore comes to about 13,500 cells against 7,900.

Read classes
~~~~~~~~~~~~

Each read entry has a class flop (``read_critical_q``), written at the insert from ``ing_txq_ins_critical_s1``. The ingress drives that bit from the request's ``critical`` bit for a read and clears it for a write or a scrub correction. The flop is not cleared at the push, so it is read only together with the entry's valid bit.

The read queue has two instances of ``lbn_txq_scan``. ``u_critical_scan`` searches ``critical_eligible`` and ``u_read_scan`` searches ``ordinary_eligible``, the two parts of the read entries' eligible vector split by ``read_scan_critical``. They run side by side, so the second scan adds no search to the grant path. ``pick_critical`` selects between their one-hot picks and indices, one multiplexer level in front of the slot-memory read address, the granted bank and the grant registers. ``u_critical_scan`` advances its pointer on ``critical_grant`` and ``u_read_scan`` on ``ordinary_grant``. The drain mode and the choice between reads and writes see only ``read_found``, the OR of the two scans' results, and are unchanged.

The run counter (``run_count_q``) has the 4 bits of ``qos_run_max``. It steps on a critical grant while the ordinary scan has a pick and the limit is not yet reached, so it stops at the limit, and it is cleared by an ordinary grant and in every cycle in which ``qos_en`` is 0. Its compare with the limit reads only the counter and the broadcast setting, both flops, and settles while the scans run. Unlike the age, drain and streak compares it is therefore not registered, and it uses the setting of the current cycle as the specification requires.

The hold boost (``read_hold``) is the read lookup's match vector ``txq_ing_rd_match_s1`` gated by ``ing_txq_lookup_write_s1`` and ``critical_waiting_q``. The match vector is the one that the hazard decision uses. It is not registered again but is formed from the entry flops and the ingress's own registered copy of the lookup address, so the boost puts the 7-bit read compare in front of the class split but adds no path from the ingress decision. ``ing_txq_lookup_write_s1`` is high while a write or scrub correction in stage 1 waits for its decision, and low while it waits for its data. ``critical_waiting_q`` registers the OR over the valid critical entries together with a critical insert. This keeps the 32-input OR off the scan path, and the flag stays set for one cycle after the last critical read has been pushed.

Synthesis timing
----------------

The clock is met by structure rather than by the synthesis settings alone. The queue scan admits grants from the bank state and per-bank summaries of the previous cycle, which the queues register themselves, so no bank-engine input and no summary reaches the grant in the same cycle. The guard at the push still reads the emptiness of its own cycle and stays exact. The lookup compares only the entries as registered at the start of the cycle, and a request that finds a write in its push cycle is held for that cycle, so the push decision no longer reaches the ingress decision. The ingress drives the lookup from its own copy of the address, which synthesis must not merge with the request register. The refresh interval counter forms every value it can load from flops, and the late run and tick conditions only choose among them.

Synthesis aims at 0.9 of the period and every report times the full 2,222 ps. At an aim of 1 the synthesis tool spends any time to spare on area until its own layout estimate is just met, while the reported paths count wires from the die area. That left the group, whose die is eight channels wide, up to 300 ps short on paths that the channel alone met, and it moved the worst path between units from one version of the RTL to the next. On the release 1.0 tree the channel has 29,538 cells at 0.9 and 29,483 at an aim of 1, where its worst path falls 40.4 ps short (``make synth TOP=lbn_channel`` with the aim of the synthesis script set to 1).

.. list-table:: Channel builds (``make synth TOP=lbn_channel BUILD_NAME=<build>``) and the group
   :header-rows: 1

   * - build
     - cells
     - worst setup slack
   * - ``default``
     - 30,553
     - +259.7 ps
   * - ``no_ecc``
     - 25,822
     - +184.7 ps
   * - ``no_guard``
     - 29,320
     - +224.5 ps
   * - ``no_rfm``
     - 29,387
     - +218.7 ps
   * - ``no_counters``
     - 29,643
     - +235.1 ps
   * - group (``make synth TOP=lbn_group``), aim 0.85
     - 251,682
     - +100.6 ps

The flag that a grant was a predicted hit, the refresh flags of the PREA check, the scrub hold in power-down and the end of host activity taken from the idle count add 142 cells to the default channel over release 1.4 (30,411). The flat synthesis of the build without ECC moves by some 1,500 cells on changes of a few cells. Applied one at a time to the release 1.4 tree (25,843 cells), each of the first three changes and the new constraints moved it by less than 50 cells, but together they brought it to 27,356, and the idle-count mend, 5 cells in ``lbn_power`` alone, brought it back to 25,822. Each of these two counts came out the same in a second run on its tree. The class at the line start puts the OR of the free critical heads and one AND level in front of the age pick of the line start. Against the tree before the classes (4be13cd) the four other builds grew by 511 (no ECC), 312 (no guard), 517 (no RFM) and 758 (no counters) cells. The worst path of the default channel runs from the priority enable of the settings, an input timed from 30% of the period, through the read pick of the transaction queues into the read address of their slot memory, and that of the build without the guard from the same input into the grant register of the queues. The group is synthesized at an aim of 0.85 of the period, because at 0.9 it missed the clock by 34.6 ps in release 1.1 on a path inside the timing engine of one channel that had over 200 ps in the channel alone, its wires being estimated over the whole die. Its worst path runs from the grant register of one channel's transaction queues into a tFAW slot of that channel's timing engine. A first version of the turnaround hold, which read the heads' requests of the same cycle, left the group 102.4 ps short on the path from a bank queue's head pointer through the head decode and the hold into the line pick, so the hold takes the waiting heads from the previous cycle. The layout places one channel at a time, and the routed channel keeps the setup slack given under Layout.

Datapath implementation
-----------------------

No 512-bit register sits between the DFI and the buffer RAMs. The channel constraints (``syn/lbn.sdc``) give every port 30% of the 2,222 ps period outside the block, which leaves 1,555 ps inside it for a path that starts or ends at a port. Read data is decoded straight from ``dfi_rddata`` and ``dfi_rddata_ecc`` into the read buffer, or into the write-data RAM for an RMW merge. The write-data RAM output (218 ps clock to output) drives ``dfi_wrdata`` directly and ``dfi_wrdata_ecc`` through the encoders. The drain reads the RAM one cycle later than it did with the write register, so the PHY sees the same ``dfi_t_wrdata``, ``dfi_t_rddata_en`` and read timing as before.

The paths below were timed on the netlist of ``make synth TOP=lbn_datapath`` at the slow corner. The first is the longest from ``dfi_rddata``.

.. list-table::
   :header-rows: 1

   * - path
     - slack
   * - ``dfi_rddata`` (input delay 667 ps), decoder, double-error flag of the read capture
     - +381 ps
   * - ``dfi_rddata``, decoder, data bit into the write-data RAM
     - +582 ps
   * - write-data RAM output, encoder, ``dfi_wrdata_ecc`` (output delay 667 ps)
     - +840 ps

These margins hold only while the neighbours of the block keep to the 30% share, which the channel and group constraints apply to every datapath port. A PHY interface that takes more of the cycle needs the DFI read register back first, because the read direction has the smaller margin.

The merge mask and the write-port reservation are announced a cycle ahead of a beat, so ``dp_ing_wr_ready`` and the write-port select come from a flop and not from ``dfi_rddata_valid``. The reservation needs the FIFO entry behind the issued-read FIFO output, which ``lbn_ram_fifo`` shows from its RAM read register.

In the channel, the ingress line compare drives ``ing_dp_wr_merge`` and ``ing_dp_wr_line``. The merge flag used to reach the mask and poison write pins in the same cycle, which made it the worst path of ``make synth TOP=lbn_channel`` (-342.8 ps once the DFI registers were gone). The poison bits now sit in a macro of their own, and both they and the mask words are written a cycle later from about 80 flops. The line still reaches the write-data RAM address in the cycle of the beat, from the ingress lookup address, with +693 ps of slack on the netlist of ``make synth TOP=lbn_channel``. The worst path of that netlist (+214.1 ps) runs inside the timing engine (see Synthesis timing).

Fill lines are read from line 31 instead of gating the 576 lanes to zero. The clear after reset selects neither source of the write-port mux, whose AND-OR form then writes zeros without extra gates.

.. list-table::
   :header-rows: 1

   * - build
     - cells
     - macros
     - worst setup slack
   * - default (``make synth TOP=lbn_datapath``)
     - 7,332
     - 28
     - +151.9 ps

The worst path runs from the cycle counter of the read capture through the arrival checks to the count of the issued-read FIFO. The datapath stays 2,032 cells over its line of 5,300. The read-buffer write mux and the write-port mux are not shared, because their second sources differ (the write-data RAM output for copies and the upstream beat for the write port), so one 512-bit mux cannot serve both RAMs. Neither can be narrowed, because copies and merges write any byte of the beat.

Bank engine, scheduler and timing engine
----------------------------------------

The bank engine (``lbn_bank_engine``) turns transactions from the transaction queues and the maintenance unit into commands on the DFI row and column buses. It holds eight two-entry bank queues, the state of each bank and the page policy. Its scheduler (``lbn_cmd_sched``) picks the commands of each cycle, and the scheduler's timing engine (``lbn_timing``, built of ``lbn_slot_timer`` counters) tracks every device timing at slot resolution. The channel sees only ``lbn_bank_engine``. Signal names below are those of the channel microarchitecture.

A decision made in cycle d is registered into the DFI command registers and is on the bus in cycle d + 1. Every report (``bke_mnt_act``, ``bke_mnt_refpb_done``, ``bke_mnt_rfm_done``, ``bke_mnt_refab_done``, ``bke_crg_act``, ``bke_crg_rd_line``, ``bke_crg_wr_line``, ``bke_txq_tail_clear``) and every datapath start (``bke_dp_rd_start_valid``, ``bke_dp_wr_start_valid``) is registered with it and appears in the cycle that carries its command.

Bank queues
~~~~~~~~~~~

Each bank queue holds two lines in push order. A push from the transaction queues (``txq_bke_push_valid``) is always taken. The maintenance admission port (``mnt_bke_adm_valid``, ``bke_mnt_adm_ready``) takes a line only when its bank queue is empty as the cycle starts and no push arrives from the transaction queues in the same cycle, because a grant made by the queues in that cycle may still push the same bank one cycle later. ``bke_mnt_adm_ready`` is low during reset and in the first cycle after it.

``bke_txq_bank_empty`` and ``bke_txq_bank_full`` are registered and include every push and every line start up to the previous cycle. ``bke_txq_bank_block[b]`` is the OR of ``mnt_bke_ref_urgent[b]``, ``mnt_bke_rfm_req[b]`` (RFM builds) and ``mnt_bke_refab_req`` as they stood in the previous cycle. It is taken from the request flops to keep the maintenance unit off the queues' grant path. The queues register the flag once more, so they see a stop raised in cycle r from cycle r + 2. Lines granted in cycles r and r + 1 are still pushed and wait in their bank queue, because the stop reaches the ACT pick in cycle r. ``bke_txq_tail_clear[b]`` is high in the cycle that carries a PRE, REFpb or RFMpb of bank b, a PREA while bank b is open, or a REFab, when the bank queue is empty after the pushes of the deciding cycle. For an auto-precharge it is high one cycle after the line's first column command.

A queue entry keeps the row and line column of its line, a read flag, the class of a read and one field that depends on the kind. A read keeps its tag and link there. The other kinds keep their write-buffer line, if any, and their kind in two of the spare bits.

.. list-table::
   :header-rows: 1

   * - kind
     - column commands
     - kept with the line
   * - ``TXN_READ``
     - RD x 4
     - tag, link valid, link index
   * - ``TXN_WRITE``
     - WR x 4
     - write-buffer line
   * - ``TXN_RMW``
     - RD x 4, then WR x 4 after ``dp_bke_rmw_done_valid`` for its bank
     - write-buffer line
   * - ``TXN_SCRUB``
     - RD x 4
     - none
   * - ``TXN_FILL``
     - WR x 4 with ``bke_dp_wr_start_zero``
     - none

Bank states and page policy
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A bank is open from its ACT until a PRE, a PREA or the auto-precharge of one of its lines is decided, and closed otherwise. Whether a closed bank has finished its precharge or refresh is left to the timing engine, which holds the bank's ACT and refresh until then. The bank engine decides ACT or PRE from its own state, never from the row-hit bits of the transaction queues. The head line of a bank hits when the bank is open on its row. The engine records this as a bit: set by the head's own ACT, and for a new head taken from the line behind it (which records at its push whether it shares the row of the line ahead) or from a push into an empty queue (compared with the row of the last line issued, which stays in its slot). A maintenance admission has a comparator of its own, so the late push valid selects between two results rather than between the inputs of one compare.

A closed bank with a queued line asks for an ACT of its head's row. An open bank asks for a PRE when its head misses, or when its queue is empty and one of these holds: the queue has been empty for ``grp_chn_cfg.page_idle_close`` cycles, a refresh or RFM of the bank is requested, or ``mnt_bke_close_all`` is high. The page is therefore open with an idle-close timer, and a value of 0 closes it as soon as its queue empties.

Lines
~~~~~

A line is four column commands with atom columns 4 c + 0 to 4 c + 3 in four consecutive slots, starting in p0 or p1. Lines never interleave. A new line starts in a free column slot of a cycle: p0 when no atom of the previous line is left, p1 when one is left. The line of the oldest ready head is started, by the order in which the heads reached the front of their queues, in p0 when it meets its timing there. A line is ready when its bank is open on its row and its first command meets its timing in that slot, so the rest of the line meets it as well. A head line starts its RD or WR phase as its kind gives, and an RMW line's write phase waits for ``dp_bke_rmw_done_valid`` with its bank. The line leaves its queue when it starts, except for the read phase of an RMW, which stays at the head.

A head waits in a cycle when, in the previous cycle, its bank was open on its row and it asked for its line (a read phase only while ``dp_bke_rd_block`` is low). Taking the heads from the previous cycle keeps the decode of the head lines off the line pick, and a head that has just begun to wait neither holds nor counts a line for that one cycle. A read head is not ready until tWTR after the last write, and a write head not until the read-to-write turnaround after the last read, so the oldest-ready rule alone would hold a read head for as long as write lines to other banks keep starting, and the reverse. Each direction therefore has a turnaround count:

* A write line that starts while an older read head waits adds one to the write count. The write count is cleared when the oldest waiting read head starts its line.
* Once the write count has reached ``grp_chn_cfg.turn_max``, a write head does not start while an older read head waits. A ``turn_max`` of 0 acts as 1.
* Read lines count, and are held, against waiting write heads in the same way.

A head older than every waiting head of the other direction is never held, so the oldest waiting head always has its turn. A line that would take a count past ``turn_max`` is held, so a count never exceeds the largest ``turn_max`` set since it was last cleared and needs no saturation. The count is updated in the cycle after a line start from flags registered at the start, which is early enough because no line starts in the cycle after another.

The reset value of ``turn_max`` is 8. It was chosen from the sweep below, run with the harness at seed 1 and ``+cfg_turn_max=N`` on the tests named in the heading (``top_perf_particle``, ``top_perf_spmv``, ``top_turn_read_in_writes`` and ``top_turn_write_in_reads``). Without the limit the particle mix reached 41.8% and the SPMV-like trace 100.0% of FR-FCFS, and the lone requests waited up to 4,648 cycles. At 8 the particle mix keeps its figure and the lone waits stay short, while smaller limits turn the bus around more often in the particle mix.

.. list-table::
   :header-rows: 1

   * - ``turn_max``
     - particle mix utilization
     - SPMV bytes per activate against FR-FCFS
     - longest lone read among writes (cycles)
     - longest lone write among reads (cycles)
   * - 1
     - 40.4%
     - 99.1%
     - 155
     - 128
   * - 2
     - 41.1%
     - 100.6%
     - 145
     - 141
   * - 4
     - 41.4%
     - 99.5%
     - 159
     - 105
   * - 8
     - 41.8%
     - 100.2%
     - 155
     - 145
   * - 16
     - 41.4%
     - 98.7%
     - 179
     - 150
   * - 31
     - 41.4%
     - 98.7%
     - 208
     - 184

Read classes at the line start
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The class of a read comes with its push (``txq_bke_push.critical``), which the transaction queues read from the slot memory beside the tag, so it costs no entry flop there. The bank engine keeps it in a flop of each bank-queue entry, set only for ``TXN_READ``, and gives the class of each head to the scheduler as ``eng_sch_col_critical`` (zero for an empty queue). The scheduler's ``lbn_sched_class`` registers it as ``critical_q``, so a head's class is taken from the previous cycle like its wait, and the head decode stays off the line pick.

* The class hold (``cls_sch_hold_write``) is the OR over the older heads of ``wait_read & critical_q``, masked by ``eng_sch_ref_urgent``. It holds a write head in the same way as the turnaround hold, and it reads only flops.
* The class order removes the ordinary read heads from the candidates of the age pick (``cls_sch_pick_cand``) while ``critical_free``, the free read heads whose ``critical_q`` is set, is not empty and ``run_at_limit_q`` is low. One age pick serves both cases. The class order adds the OR of ``critical_free`` and one AND level in front of it.
* The run count (``run_count_q``, 4 bits) is updated in the cycle after a start from flags registered at the start, as the turnaround counts are. The limit flag ``run_at_limit_q`` is registered from the next count, which keeps the 4-bit compare off the line pick.

A first version replaced an ordinary age pick by a second age pick over the critical heads. It needed two pick networks and a multiplexer, and with it the classes came to 726 cells over the tree before them, against 600.

In the cycle that carries the first column command of a line, ``bke_dp_rd_start_valid`` with ``bke_dp_rd_start`` is high for every read phase (``TXN_READ``, the read phase of ``TXN_RMW``, ``TXN_SCRUB``), and ``bke_dp_wr_start_valid`` with ``bke_dp_wr_start_line`` and ``bke_dp_wr_start_zero`` is high for every write phase (``TXN_WRITE``, the write phase of ``TXN_RMW``, ``TXN_FILL``). ``bke_dp_rd_start`` carries the kind and line address, the tag and link of a read, and the write-buffer line of an RMW. The fields a kind does not use are 0, and so is the line of a fill. ``bke_dp_rd_start.start_p1`` is 1 when the line's first RD is in slot p1 and 0 when it is in p0. ``dp_bke_rd_block`` stops new read phases in the cycle it rises.

Auto-precharge
^^^^^^^^^^^^^^

The last command of a line carries auto-precharge (``COL_RDA``, ``COL_WRA``) when both of these hold in the cycle after the line starts:

* the bank queue holds no further line to the open row, ``txq_bke_pend_miss[b]`` is set and ``txq_bke_pend_hit[b]`` is clear;
* the implied precharge, tRTP after the last RD or write recovery after the last WR, meets tRAS and the recovery of every earlier line of the row.

The second condition lets a device that does not hold an auto-precharge back for tRAS accept every RDA and WRA. The read phase of an RMW never carries auto-precharge, because its head still hits. A bank counts as closed once its auto-precharge is decided, and PREA waits for the implied precharge.

Command scheduling
~~~~~~~~~~~~~~~~~~

Each cycle the scheduler fills the two row slots and the column bus.

* Maintenance first: a command-port command, then PREA or REFab, then REFpb or RFMpb of a bank whose refresh is urgent, then of any bank. It takes the first slot in which it meets its timing.
* Then one ACT, of the oldest head that meets its timing in either slot, placed in p0 if it can go there and in p1 otherwise. At most one ACT goes per cycle. No ACT goes in a cycle with a maintenance command.
* Then one PRE in a slot left free. A command-port command, PREA or REFab takes the row bus alone.
* One line start when the column bus is free, of the oldest ready head that the turnaround count does not hold, in p0 if it can go there.

The ACT of a bank that is closed and empty can come straight from the pushed line in the push cycle when no queued head is ready for an ACT, so an unloaded read pushed in cycle t has its ACT in slot p0 of cycle t + 1 on the bus, and its first RD tRCD (read) later. With the request handshake in cycle 0 and the push in cycle 3, the ACT is on the bus in cycle 4. The push valid settles late in the cycle, so the precharge pick is made both with and without the bypassed ACT, and the push request selects one of them.

``mnt_bke_hold`` stops every command but those of the command port, and lines already started finish. Hold, ``dp_bke_rd_block``, the activate stops (``mnt_bke_ref_urgent``, ``mnt_bke_rfm_req`` in RFM builds, ``mnt_bke_refab_req``) and the command port act in the cycle they rise. The other requests from the maintenance unit are registered first and steer the scheduler from the next cycle.

Maintenance
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - request
     - bank engine
   * - ``mnt_bke_ref_req[b]``
     - REFpb of bank b once its queue is empty, precharging it first when it is open
   * - ``mnt_bke_ref_urgent[b]``
     - no ACT of bank b; its queued hits finish, then PRE and REFpb
   * - ``mnt_bke_rfm_req[b]``
     - as urgent, with RFMpb; ignored without ``RFM_EN``
   * - ``mnt_bke_refab_req``
     - no ACT; every hit finishes, then PREA (if a bank is open) and REFab
   * - ``mnt_bke_close_all``
     - PRE of every open bank whose queue is empty
   * - ``mnt_bke_hold``
     - only the command port
   * - ``mnt_bke_cmd_valid``
     - MRW, PDE, PDX, SRE or SRX when every bank is closed, no line is in flight and the command meets its timing; ``bke_mnt_cmd_ready`` is high in the deciding cycle

After PDE only PDX is taken, and after SRE only SRX. A refresh request falls no later than the cycle after its report, which sets the lower limit of tRFCpb, tRFMpb and tRFCab in the specification. ``bke_mnt_idle`` is registered. It is high when every bank queue is empty, no push or admission arrives, every bank is closed and no column command is left to place. ``bke_mnt_bank_qempty`` and ``bke_mnt_bank_open`` give each bank's queue and state.

Timing engine
~~~~~~~~~~~~~

The engine counts slots. A command decided in cycle d that goes in slot s of cycle d + 1 with a constraint of n slots loads n into a timer's count and s into its slot bit, so a load needs no adder. The next command may go from slot 2(d + 1) + s + n on. Each cycle the count drops by 2 until it is below 2. In a cycle whose timer holds count c and slot bit s, the command may go in p0 when c + s is at most 2 and in p1 when it is at most 3. These ready flags are a few gates from the timer's flops.

Every bank has three timers: its rest (ACT and refresh, after tRP, an implied precharge or the refresh interval), its precharge (tRAS or tRC - tRP after ACT, then the recovery of its lines), and the longer of tRCD (read) and tRCD (write). The channel has timers for tRRD, the four tFAW windows, tRREFD, bus turnaround, and the commands that stop every other command (tRFCab, tMRD, tXP, tXS and the hold after a timing-set load). Line timers count from the line's first command, three slots before its last. The turnaround timer holds write to read after a write line and read to write after a read line, because a line waits only for the last line of the other direction.

An open bank has no use for its rest timer, because its ACT and refresh wait for its close and every close loads the timer. The ACT loads it with the shorter tRCD instead, and once that has passed it counts the page idle time. It is loaded with 2 ``page_idle_close`` + 2 while the bank queue holds a line and runs down once the queue is empty, so it runs out ``page_idle_close`` cycles after the queue empties. The idle load starts in the first cycle in which the shorter tRCD is met in p1, which is no later than the start of the bank's first line, so the queue never empties before it. A flag set with the first idle load and cleared by the ACT keeps the shorter tRCD met from the next cycle until the bank closes. The choice of the longer tRCD is registered and is one cycle late after a timing-set load, when the load hold stops every command. An ACT is never decided in a cycle in which a maintenance command is picked, so it shares the rest value of REFpb and RFMpb. The value is chosen by the maintenance pick, which settles well before the ACT grant.

A bank is in refresh while its rest timer counts tRFCpb or tRFMpb. A flag of each bank, set by its REFpb or RFMpb and cleared by its ACT, marks that timer, and PREA waits for the rest timer of every marked bank as well as for the precharge timer of every bank. PREA cannot wait for every rest timer, because an open bank's counts its idle time. REFab and the command port need every bank closed, so they wait for every rest timer.

The recovery of a line (tRTP or write recovery after its last command) is applied to its bank's precharge timer in the cycle after the line starts, with one comparator shared by the banks. The line replaces the timer when its recovery ends no earlier than the timer, and only then may it carry auto-precharge. No PRE of that bank and no PREA is decided in that cycle.

.. list-table::
   :header-rows: 1

   * - parameter
     - earlier command
     - later command
   * - tRC
     - ACT
     - ACT, same bank
   * - tRAS
     - ACT
     - PRE or implied precharge, same bank
   * - tRP
     - PRE, PREA, implied precharge
     - ACT, REFpb, RFMpb, REFab, command port, same bank
   * - tRCD (read), tRCD (write)
     - ACT
     - RD, WR, same bank
   * - tRTP
     - RD
     - PRE or implied precharge, same bank
   * - write recovery, WL + 1 + tWR
     - WR
     - PRE or implied precharge, same bank
   * - tRFCpb, tRFMpb
     - REFpb, RFMpb
     - ACT, REFpb, RFMpb, PREA, REFab, command port, same bank
   * - tRRD
     - ACT
     - ACT
   * - tFAW
     - the fourth ACT back
     - ACT
   * - tCCD
     - last command of a line
     - first command of the next line
   * - read to write, RL + 1 + tRTRS - WL
     - RD
     - WR
   * - write to read, WL + 1 + tWTR
     - WR
     - RD
   * - tRREFD
     - REFpb, RFMpb
     - ACT, REFpb, RFMpb
   * - tRFCab
     - REFab
     - every command
   * - tMRD
     - MRW
     - every command
   * - tXP
     - PDX
     - every command
   * - tXS
     - SRE, SRX
     - SRX, every command

Read and write data take one slot after RL or WL. A line's four commands go in consecutive slots, so tCCD has no timer. tRC is met by holding PRE until tRC - tRP after ACT when that is later than tRAS, and tRREFD is applied to the same bank as well. Both are stricter than the device needs.

The lengths are taken from ``grp_chn_timing`` in the cycle that loads them, without a copy in the channel. The group changes ``grp_chn_timing`` only while every channel acknowledges a timing-set request and holds its commands.

Timing-set load
^^^^^^^^^^^^^^^

An interval running at a load in cycle L ends no earlier than the later of its old end and its new length after p0 of cycle L + 2 (DR11, DR31). The bank and channel timers keep their old counts, and the timer of the commands that stop every other command is loaded in cycle L with the larger of its running count and the hold, so no command goes on the bus before slot 2(L + 3) plus the OR of every new length (which is at least the longest). The larger count is kept when a REFab, SRX or PDX shortly before the load still runs longer than the hold. REFab and the command port wait for this timer like every other command. A refresh decided in the cycle of the load is covered, because the hold is longer than its new length. The channel is quiesced at a load, so the wait costs no bandwidth.

The mode-register writes of an update come from ``lbn_init_seq`` on the command port, which ``lbn_maint`` passes to the scheduler after initialization whenever a write is presented, and otherwise passes the power commands. ``lbn_init_seq`` presents a write only while ``lbn_power`` is in its write state, which presents no power command, so the two never meet. ``lbn_power`` lowers ``mnt_bke_hold`` while the channel waits for the load, so the quiesced channel keeps refreshing, and raises it from cycle L + 1 until the acknowledge falls.

Frequency switch
^^^^^^^^^^^^^^^^

A request with ``grp_chn_tset_switch`` high takes the quiesce of an update, but at the quiet point ``lbn_power`` enters self-refresh through its own entry states instead of waiting for the load. The self-refresh is marked by a clear ``for_sr_q``, which is otherwise set in every self-refresh because only a quiesce for self-refresh entry leads there. One flop delays the acknowledge to the cycle after SRE is on the DFI. In this self-refresh the unit looks at nothing but the request and the residency count, so training, power-state requests and upstream work wait for the end of the switch.

A load in this self-refresh marks the differing latency registers as at an update, and starts the residency count again with the new set's tXS. The scheduler's command timer counts tXS from SRE, and the load keeps the larger of that count and the load hold, which keeps SRX on the bus at least tXS of the old set after SRE as well. When the request has fallen and the count has run out, the unit presents SRX. The refresh counter does not count the cycle in which SRX is on the DFI, and in the next cycle it clears its rate selects as for a new base interval, so it ticks there and restarts the interval in the new clocks. The REFab owed after self-refresh and every positive debt are then paid as after any self-refresh. If the load left a register to write, the unit goes on to its write state, and the acknowledge falls in the cycle after the last write has been taken. Otherwise it falls in the cycle after the debt is paid.

``lbn_init_seq`` leaves the PHY handshake of initialization only in a cycle with both ``dfi_init_complete`` and ``grp_chn_clk_ready`` high, so the fixed waits of initialization never start at a clock that the group is about to change.
