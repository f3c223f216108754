Design review
=============

The plan of the channel was reviewed before any RTL by reviewers who had no part in it and were given only the requirements and the plan. They worked concrete cases through it and reported faults shown with a failing case. A second round on the revised plan added the R rows, a review of the queue and area redesign added DR16 to DR19, a review of the rule that the first read line after reset or a recovery returns alone added DR20 to DR25, a review of the mode-register writes at a timing-set update added DR26 to DR32, a review of the queue admission from the previous cycle's bank state and of the lookup against registered entries added DR33 to DR37, a review of frequency switching added DR38 to DR42, a review of the read classes added DR43 to DR47, a check of the built bank engine made in that review added DR48, a review of the class at the line start added DR49 and DR50, and the Murphi models of the ordering rules added the M rows. Each row gives the failing case, its severity, the fix taken and the test or run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR1
     - A partial write takes a dependency on write W in the cycle W is granted. The clear has already fired, so the dependency never clears and the channel deadlocks.
     - serious
     - The queue clears a dependency on W for an entry inserted in the grant cycle or the cycle after.
     - ``txq_verilator`` (insert in the grant cycle and the one after), ``make formal``, ``top_dr1_insert_grant``, ``top_order_grant_meets_insert``
   * - DR2
     - After a forward pins W1 and a newer full write W2 is queued, a read matches both entries and may take W1's stale data.
     - serious
     - A newest-for-line bit qualifies every write compare, so one entry per line matches.
     - ``model/lbn_order_msg.m``, ``top_dr2_newest_write``, ``top_order_newest_for_line``
   * - DR3
     - A write's beats arrive late, its target line is granted and drained first, and the data is lost or lands in a reused line.
     - serious
     - The target entry is fill-pending until both beats and the mask are written and is not eligible meanwhile.
     - ``txq_verilator``, ``top_dr3_late_beats``, ``top_order_fill_pending_coalesce``, ``top_order_fill_pending_new_entry``
   * - DR4
     - The scrub RMW reads a mask word nobody wrote, so stale bytes are written back with good check bits.
     - serious
     - Superseded by R1: the scrub correction writes both mask words with zeros when it is allocated.
     - ``top_order_scrub_after_reset``
   * - DR5
     - The one-cycle scan, grant and hit-bit loop does not fit the clock, and registering the broadcast lets a stale hit bit admit a miss behind a just-granted miss.
     - serious
     - Registered one-hot grant, granted bank masked from the next scan, insert compare against the next-state tail row, ACT or PRE decided from the bank's own open-row state.
     - ``txq_verilator`` (miss then hit one cycle later), ``make formal`` (guard), ``make synth TOP=lbn_txn_queue``
   * - DR6
     - Two credit returns of one class in one cycle; a one-bit pulse drops one.
     - moderate
     - Credits are returned as a count per cycle.
     - credit check at the end of every top-level test, ``ingress_verilator``, ``top_order_read_credit_pair``
   * - DR7
     - A read time-out or stray atom shifts the in-order issued-read FIFO and every later read returns shifted data.
     - serious
     - Channel read fault: reads stop, atoms are dropped for the PHY's maximum latency, outstanding reads complete with the error flag, tags are released, the fault is logged.
     - ``rr_verilator`` (dropped, late, early and stray beats); ``rr_rl16_faults_verilator`` fails at an even RL, see ``known_issues.rst``
   * - DR8
     - The APB toggle handshake replays an old write after a core reset alone, or applies a write answered with PSLVERR.
     - serious
     - Either reset clears both halves through an acknowledged clear level, the request is four-phase rather than a toggle, and the APB side answers PSLVERR until the core is seen out of reset.
     - ``apb_fourstate`` (each reset alone after an odd number of transfers), ``top_rand_core_reset``, ``top_rand_apb_reset``
   * - DR9
     - Under saturating traffic a long training window or forced self-refresh entry misses a refresh deadline.
     - serious
     - Early refresh when a bank closes anyway, every quiesce pays all positive debt, the longest PHY window is stated.
     - ``refresh_verilator`` (quiesce pays debt), ``top_stress_training``, ``top_corner_train_tfaw``, ``top_dr9_train_max``, ``top_dr9_train_max_all_bank``
   * - DR10
     - Without the guard, a bank one below the RFM threshold activates twice before the RFMpb.
     - moderate
     - At the threshold the bank issues no further ACT.
     - ``sched_verilator`` (no ACT to a bank under an RFM request), ``refresh_random_verilator``, ``top_dr10_rfm_no_guard``, ``top_dr10_rfm_no_guard_high_decrement``
   * - DR11
     - After a timing-set update a running counter still holds the old value and the next command is early.
     - moderate
     - Every running interval restarts with the larger of its remaining time and its new value.
     - ``sched_verilator`` (loads to larger values after a PRE and a REFpb)
   * - DR12
     - The budget omitted the 512-bit register stages and the scrubber and undercounted the queues.
     - serious
     - Register stages cut to the DFI registers, macro outputs used as stages, bottom-up count in the specification.
     - ``make synth TOP=lbn_channel``: 28,202 cells, over the target, see ``known_issues.rst``
   * - DR13
     - Rounded timings and refresh lower the random-read ceiling to about 70%, and RFM at a low threshold to about 62%.
     - moderate
     - Refresh order by load; the RFM default threshold triggers nothing below 80 activations per bank per tREFI.
     - ``top_perf_gups`` (62.2% on reads over the whole array, with refresh and RFM on), ``refresh_rfm_quiet_verilator``
   * - DR14
     - A hit misses the guard window while the head finishes, and the empty bank queue admits an older miss first.
     - moderate
     - While a bank's row is open and a hit for it waits within the streak limit, the bank's misses are masked.
     - ``txq_verilator`` (A, M, H case), ``top_perf_spmv``
   * - DR15
     - tREFIpb rounded up falls one refresh behind every 1,755 intervals.
     - serious
     - Maximum intervals round down.
     - ``refresh_dr15_verilator``
   * - R1
     - A write coalesces into a queued scrub correction, whose forced-zero merge mask lets old DRAM data overwrite it. A read linked to the correction merges under unwritten mask words.
     - serious
     - The scrub correction writes zeros to both mask words when allocated and merges like any partial write.
     - ``model/lbn_order_msg.m``, ``ingress_verilator``, ``top_order_scrub_coalesce``; ``top_order_scrub_linked_read`` cannot run yet
   * - R2
     - A forwarded beat stalled by the slice changes when a drain reads the shared write-data port.
     - serious
     - Every upstream beat is read from the read buffer, which holds its read data until the next read, and forwarded or linked lines are first copied into the read buffer under the line's mask, so a stalled beat stays stable without a hold register.
     - ``rr_verilator`` (stalled beats while drains use the RAM)
   * - R3
     - With ECC, partial writes to never-written DRAM read a double-bit error and stay poisoned for good.
     - serious
     - Initialization fills the array with zeros and valid check bits before upstream ready rises. The fill range is a register that software may lower during the power-up waits.
     - every top-level test (the device model starts with random contents and the initialization fills the rows in use)
   * - R4
     - After a core reset alone the slice still holds a write beat and has lost its credits, and cannot tell the reset from backpressure.
     - serious
     - ``up_init_busy`` is high from core reset until initialization ends. The slice then drops outstanding requests and beats and reloads its credits.
     - ``top_rand_core_reset``
   * - R5
     - An APB reset alone clears the core half of the handshake asynchronously and corrupts a register being written.
     - serious
     - Each reset enters the other domain as a synchronized level that clears the handshake synchronously.
     - ``apb_fourstate``
   * - R6
     - The hazard compare needs column bits that the plan kept in a macro.
     - serious
     - The column bits of every entry are kept in flops and compared.
     - ``model/lbn_order_msg.m``, ``top_order_column_compare``
   * - M1
     - A write decided while the older write to its line is being granted takes no dependency, and both entries keep the newest-for-line bit for one cycle.
     - moderate
     - The newest-for-line bit of the matched entry is cleared on every same-line write insert.
     - ``model/lbn_order_pipe.m``, directed case ``grant_meets_newest``
   * - M2
     - A coalesce, a drained unpinned line and a last pin release return three write credits in one cycle, and a 0 to 2 count loses one.
     - moderate
     - ``up_wr_credit`` counts 0 to 3.
     - ``model/lbn_order_msg.m``, directed case ``write_credit_triple``
   * - DR16
     - A write W granted on a false signature hit has its push cancelled, but its dependants are released on the grant, so a newer write to the same line reaches DRAM first and is overwritten by W.
     - serious
     - The dependency clear, the insert path's granting test and the newest-for-line update follow the accepted push, never a cancelled grant.
     - ``model/lbn_order_pipe.m`` (refused pushes), ``make formal`` (nothing lost or duplicated with cancels), ``top_queue_dr16_sequence``, ``top_queue_dr16_cancel_narrow_sig``
   * - DR17
     - A write coalesces into the entry that the scan picks in the same cycle. The entry is pushed and drained before the new beats arrive, so they are lost.
     - serious
     - A write that coalesces into the picked entry cancels its push.
     - ``model/lbn_order_pipe.m``, ``top_queue_dr17_pick_coalesce``, ``top_queue_dr17_pick_coalesce_narrow_sig``
   * - DR18
     - A scrub correction merged under a forced empty mask overwrites a write that coalesced into it, and a read linked to it merges an unwritten mask row.
     - serious
     - The correction's allocation writes zero mask words and it merges like any partial write.
     - ``top_order_scrub_coalesce``, ``top_order_scrub_linked_read``
   * - DR19
     - Counted at two cells per flop, the redesigned units come to about 21,700 cells per channel, and the slot memory was not listed.
     - serious
     - Per-unit budget recounted with its measures, and the slot memory listed as a macro.
     - ``make synth TOP=<unit>`` of each unit and ``make synth TOP=lbn_channel`` (the channel still misses the budget, see the known issues)
   * - DR20
     - The first line after reset is an RMW and its beat 0 is lost. Beat 1 is accepted as beat 0 and merged with clean poison bits, the missing second beat is a fault, and the recovery completes only beat 1, so the wrong words go to DRAM with valid check bytes.
     - serious
     - A fault taken while the first line is out, up to its settle cycle, completes both of its beats through the recovery.
     - ``rr_*`` case ``first rmw line, beat 0 lost, wide window``
   * - DR21
     - A PHY 30 cycles late (inside ``rd_timeout``) returns the lines of a fault after the recovery's wait of ``dfi_t_rdlat_max`` cycles, and the first line issued after the recovery takes them as its own.
     - serious
     - The wait also lasts until the latest cycle in which a beat of any issued line may still arrive.
     - ``rr_*`` cases ``stream, beat 0 lost, slow phy`` and ``stream, beat 1 lost, slow phy``
   * - DR22
     - A PHY one DRAM clock slower than RL returns lines of one start slot a cycle later than those of the other, which one return offset cannot describe, so every change of slot is a fault.
     - serious
     - The specification requires the PHY's extra read latency to be a whole number of controller cycles for both slots. The PHY model keeps the table exactly.
     - none, a requirement on the PHY
   * - DR23
     - A fault in the settle cycle of the first line left its ECC log undefined.
     - minor
     - The log is given only with a clean settle cycle, like the completion.
     - ``rr_*`` case ``first line, stray beat ahead``
   * - DR24
     - Step 1 of the recovery allowed a line start in the first two cycles of the block, while the bank engine sees the block in the cycle in which it decides.
     - minor
     - The text and ``blocked_start_a`` allow one start, in the first cycle of the block.
     - ``lbn_read_capture_chk`` in every test
   * - DR25
     - The fault rule named the first line's window end as the cycle its beat 0 is due, so a beat on time would be early.
     - minor
     - The early bound is the expected cycle plus the return offset.
     - text only
   * - DR26
     - Channel 0 is in a training window while channels 1 to 7 already acknowledge a timing-set request at ``TEMP_RATE_4X``. They issue no refresh while they wait, and after a window of about 2,100 cycles and the quiesce of channel 0 that follows, a bank of channel 1 owes 9 refreshes before the load and 11 by the end of the load hold.
     - missed deadline
     - A channel that acknowledges keeps refreshing by the rules of quiesce step 3 until the load, so only the span from the load to the end of the writes is free of refreshes. The specification states that an update waits for training windows and that a PHY that keeps training delays it.
     - ``lbn_power_chk`` (refresh only before the load) in every test, ``refresh_*`` (a load pulsed under traffic, hold checked before and after it), ``top_tset_*`` apply against training (to be run at integration)
   * - DR27
     - The step 3 bound left out the ticks that fall while step 3 runs. At 4X it takes 13 REFab instead of 8, a tRFCab of 872 or more at the default tREFIpb never lets it end, and the stated acknowledge limit left out the load hold and the tMRD after the last write.
     - missed deadline, hang
     - Step 3 bound recomputed. ``T_RFC_AB`` must be below 8 x tREFIpb_eff and tREFI_eff at 4X, and an apply of a set that breaks it is refused. The refresh-free span from the load to the end of the hold or tMRD after the last write is stated with its bound, and must stay within W taken from the smaller ``T_REFI_PB`` of the two sets.
     - ``apb_fourstate`` (an apply that breaks the ``T_RFC_AB`` rule is refused), ``top_tset_*`` random applies (to be run at integration), ``lbn_refresh_chk`` debt limit in every test
   * - DR28
     - An apply during the power-up waits of initialization is acknowledged, and an ``MR_RL`` write from an unset kept value goes out while ``dfi_reset_n`` is still low.
     - timing violation
     - No training or timing-set acknowledge is given before initialization has ended, fill included, and the initialization writes set the kept values. The RTL already held the acknowledge until initialization ended.
     - ``lbn_power_chk`` (no acknowledge before initialization ends), ``top_tset_*`` apply during initialization (to be run at integration)
   * - DR29
     - A training request while ``chn_grp_tset_ack`` is high could be acknowledged as well, so the mode-register writes would reach a PHY that owns the device and ``grp_chn_timing`` could change under resumed traffic.
     - spec gap
     - One acknowledge at a time. A training request waits until ``chn_grp_tset_ack`` falls, and the specification gives the PHY's longest wait.
     - ``lbn_power_chk`` (never both acknowledges) in every test, ``top_tset_*`` apply against training (to be run at integration)
   * - DR30
     - An apply changes WL to 8 while ``dfi_t_wrdata`` stays 4 in ``DFI_CTRL``, so write data reaches the PHY a cycle late for the device and is written wrong without an error. ``dfi_t_rddata_en`` and ``dfi_t_rdlat_max`` likewise stayed fixed while RL moved.
     - data corruption
     - The three DFI latencies move into the timing set (TIM4 bytes 1 to 3) and switch at the load with RL and WL. An apply of a set that breaks a rule of Timing, including the WL rule of ``T_WRDATA``, is refused with PSLVERR.
     - ``top_rl_set_after_init``, ``top_rl_wl_wr_set_after_init``, ``top_first_line_*_rl16``, ``rr_*`` restart cases, ``top_tset_*`` RL 16 and WL 10 under traffic (to be run at integration)
   * - DR31
     - The load hold replaced the running count of the shared stop timer, so a set with shorter lengths applied right after the REFab of step 3 let an MRW go 75 slots inside the old tRFCab.
     - timing violation
     - At the load the timer keeps the larger of its running count and the hold. An interval running at the load ends no earlier than the later of its old end and its new length after p0 of L + 2, and every pair whose first command follows the load uses the new set.
     - ``top_tset_*`` shorter-interval set (to be run at integration)
   * - DR32
     - The rules of the update were stated relative to ``grp_chn_tset_load``, which the ports do not show, and the cycle from which the refresh period changes was not given.
     - spec gap
     - ``grp_chn_tset_load`` is named as the point at which a testbench observes the switch, every rule is stated relative to it, and the refresh unit counts with the new interval from cycle L + 1.
     - text, the harness probe (to be run at integration)
   * - DR33
     - A write decided in the grant cycle of an older pinned write to its line took no dependency under the ordering rules, so when the guard cancelled the older write's push the newer one could reach the device first and the older bytes would land over it. An unpinned granting write was given a new entry in one table and a coalesce in the ingress table.
     - data corruption (specification)
     - The RTL already kept a dependency on a granting write until its push goes ahead and coalesced into an unpinned granting write, cancelling its push. The ordering rules, the chain paragraph and the meeting-point row now state this.
     - ``top_queue_dr16_cancel_narrow_sig``, ``top_queue_dr17_pick_coalesce_narrow_sig``, ``lbn_hazard_chk`` and the pipeline model. A directed test of a read linked in that cycle was not added.
   * - DR34
     - A row hit granted in the cycle in which a patrol-scrub line enters the empty queue of its bank would be pushed behind that line of another row.
     - performance (guard rule)
     - The RTL already compares the pushed row with a dropped tail row in the cycle in which the queues first see an admission, so the hit is cancelled. The specification now states this.
     - ``top_queue_scrub_meets_miss`` and ``lbn_txn_queue_chk`` (a miss only into an empty bank queue)
   * - DR35
     - The credit table returned a read credit when the read is granted, which since the lookup change includes a cancelled push, so a read cancelled and pushed later would return two credits.
     - spec gap
     - The read-queue credit comes back when the read is pushed into its bank queue, as the upstream protocol and the RTL already did.
     - every top-level test (the harness checks that the slice holds 32 read credits at the end)
   * - DR36
     - The miss rule reads the previous cycle, so a hit that becomes ready in the grant cycle is not seen and a miss to the same bank goes first, costing one activation.
     - performance
     - Stated as an exception of the miss rule. The hit summary was not widened.
     - ``top_perf_spmv`` (bytes per activate against FR-FCFS)
   * - DR37
     - The wait bound named only the grant cycle for an admission that cancels a miss, and the bank-engine text allowed only the grant of the cycle in which a refresh stop rises, while the queues see the stop two cycles later.
     - spec gap
     - Both sentences corrected. Two line times fit within the margin of the refresh deadline rule.
     - ``lbn_refresh_chk`` debt limit in every test
   * - DR38
     - The plan let every running interval restart with the larger of its remaining time and its new value. Applied to the refresh due timer, applies less than one tREFIpb apart keep pushing the due time out, and at a switch the remainder counted in set A's clocks is counted again at set B's half-speed clock, a due time twice as late in nanoseconds.
     - serious
     - Only minimum intervals keep the larger of the two. A changed refresh interval ticks at once and restarts, and at a switch the interval restarts at SRX with a tick in the next cycle, after the self-refresh that the switch runs through, so no count in old clocks is carried over.
     - ``top_freq_switch_close_applies``, ``top_freq_switch_temp4x_postpone``, ``top_freq_switch_down_up``, the device model's real-time refresh deadline (``refresh_deadline_ns``), ``lbn_refresh_chk``, ``tset_switch_*``
   * - DR39
     - A PHY that never answers the DFI frequency handshake holds all eight channels in self-refresh forever, and a time-out cannot back out once the new set is loaded, because set B's counts at set A's clock break tRCD.
     - serious
     - The set is loaded only after every PHY has accepted within ``ACCEPT_MAX`` cycles. Otherwise the switch is refused: ``dfi_frequency`` returns, ``dfi_init_start`` falls, the channels leave self-refresh under the old set, and ``REFUSED`` and the error interrupt are set. A PHY that locks later than ``LOCK_MAX`` sets ``LOCK_LATE`` and the interrupt while the group waits.
     - ``top_freq_switch_refuse`` (each channel in turn, an accept in the last allowed cycle and one a cycle later), ``top_freq_switch_lock_late``, ``make formal`` (``grp_tset``: no load and no clock request before every PHY accepted)
   * - DR40
     - A core reset between the group's clock request and the source's acknowledge drops the request, a synchronizer just reset reads the old acknowledge low, and the late acknowledge of the change to B completes the group's request for set A, so initialization runs at B's clock.
     - serious
     - The source finishes a change it has taken and lowers its acknowledge only after the request is low. After a reset the group keeps the request low for 32 cycles, waits for three cycles of low acknowledge, always runs the handshake for the reset code and checks the code at the acknowledge, asking again on a mismatch. The channels hold the PHYs in initialization until then. The Murphi model showed that skipping the handshake when the code in force matches is not enough.
     - ``top_freq_switch_core_reset_early``, ``top_freq_switch_core_reset_late`` (a reset in every step, one between the request and its acknowledge), ``make model`` (``lbn_freq_switch.m`` and its variants), ``make formal`` (``grp_tset``), ``make gls``
   * - DR41
     - The plan said each reset is asserted asynchronously into the other domain's half of the APB bridge, which could tear a register write in the core domain.
     - moderate (plan text)
     - Sentence corrected to the built bridge, which resets each half from its own reset and crosses a clear handshake.
     - ``top_freq_switch_apb_reset`` (an APB reset in the cycle of a write to ``TSET_CTRL``), the existing reset tests
   * - DR42
     - If the code compare read the register set rather than the values the channels use, an apply of a rewritten active set would skip the clock change.
     - moderate
     - The compare uses the group's copy of the active code, and a write to the active set, its ``FREQ`` included, is refused.
     - ``top_freq_switch_active_freq``, ``top_cov_registers``
   * - DR43
     - With one round-robin pointer for both classes, every critical grant moves the pointer back to the low entries that new reads keep taking, because a read takes the lowest free entry. With a critical read at entry 0 and ordinary reads at entries 1 and 2, the grants go to entry 0, entry 1, a new critical read at entry 0, a new ordinary read at entry 1 and so on, and the ordinary read at entry 2 waits until its epoch is urgent (at least ``wq_age_max``, 512 cycles) instead of one round. The scan-progress proof fails on this pattern.
     - serious
     - Each class has its own pointer, moved only by a grant from its own scan.
     - ``top_qos_dr43_pointer`` (the read at entry 2 granted after at most 4 lines, 171 cycles, against 17 lines and 411 cycles), the case ``qos_pointers`` of the ``txq_*`` unit runs (with one pointer shared by both scans, entry 2 was never granted while entry 1 took 26 grants), and ``make formal`` with the class input free and scan progress stated per class
   * - DR44
     - The plan's per-bank class mask made the streak counter see critical reads only. A critical client reading row X of bank 3 keeps a critical hit ready, the ordinary miss to row Y of bank 3 is masked, the streak counter is cleared every cycle, and when the run limit asks for an ordinary read the miss is not eligible, so it waits for its epoch.
     - serious
     - No per-bank class mask. Bank admission, the guard, the streak counter and the page-policy hints do not see the class, so every miss keeps its streak bound.
     - ``top_qos_dr44_streak``, a stream of critical hits to one bank with an ordinary miss to another row of that bank (the miss started after 5 lines and 44 cycles, against ``streak_max`` + 3 = 7 lines and 381 cycles)
   * - DR45
     - The plan paused a drain for a critical read, which is then pushed into its bank queue mid-drain. The column pick keeps starting the writes of the other banks as the oldest ready heads, and the read is not ready until tWTR after the last of them, so it gains nothing. Each pause that is forced through idles the data bus for about 20 cycles for two cycles of data, which breaks the utilization of the 44%-write particle mix.
     - serious
     - The drain is not paused for a critical read. Software shortens drains with ``drain_max`` and the watermarks.
     - ``top_qos_particle``, the particle mix with one read in eight critical, priority on and off. Utilization is 1.3 points lower with priority on, within the 2 points allowed. The latency targets are missed, because the reads of this mix wait in the bank engine rather than in the read queue (see ``known_issues.rst``)
   * - DR46
     - With the plan's minimum drain length of 0, every write turn lets a ready critical read win and each such read clears the drain count. Under a stream of critical reads no write is granted, the write buffer fills and a read that took over a write's dependency never becomes ready.
     - serious (hang)
     - Removed with the drain pause (DR45). The drain count and the write turn do not see the class.
     - ``top_qos_dr46_writes``, a saturating stream of critical reads with writes, each write's response and WR checked against the wait bound (7,100 writes, slowest response 279 cycles, slowest request to WR 1,191 cycles), ``top_rand_*`` rows with every read critical in each build
   * - DR47
     - Counted at two cells per flop, the planned read classes with per-bank critical summaries, a minimum drain length and two performance counters came to about 1,550 cells per channel against an allowance of 600.
     - serious
     - The per-bank class logic, the drain setting and the counters were left out. What is built is 32 class flops, a second read pointer and scan with its select, the run counter and the hold boost, counted at about 500 cells.
     - ``make synth TOP=lbn_channel``: 29,870 cells before the classes (commit 4be13cd) and 30,164 with them, 294 more. ``make synth TOP=lbn_txn_queue``: 11,063 and 11,463, 400 more
   * - DR48
     - The column pick starts the oldest ready head, and a read head is not ready until tWTR after the last write line. A read pushed to one bank while the slice streams writes to the other seven at one line per two cycles, the column-bus rate, is never ready while the writes last, and in read mode the queues grant writes whenever no read is eligible, so nothing ends the stream. A write head behind a read stream waits in the same way. The time at the bank head in the wait bound left this out.
     - serious (hang)
     - Once ``turn_max`` lines of one direction have started while an older head of the other direction waited at its open row, no line of that direction younger than such a head starts until the oldest of them has started. ``turn_max`` is a field of ``SCHED_CTRL`` (0 acts as 1). The time at the bank head in the wait bound adds ``turn_max`` lines and one turnaround.
     - ``top_turn_read_in_writes``, ``top_turn_read_in_writes_random_rows``, ``top_turn_write_in_reads``, ``top_turn_read_in_writes_limit0``, ``top_turn_read_in_writes_limit31`` (each failed before the limit was built), ``lbn_cmd_sched_chk`` (turnaround bound) in every test
   * - DR49
     - The first plan of the class at the line start let a waiting critical read head hold every write head, older ones included. Under a steady critical stream each write line then cost a whole run of ``turn_max`` read lines and two turnarounds (12 + 2 ``turn_max`` cycles at ``turn_max`` 16), so a bank with two write hits queued and its refresh urgent was still waiting at cycle 484 against a deadline near cycle 438 at the highest refresh rate, and the time at the head in the wait bound no longer held.
     - serious (refresh deadline)
     - A critical read head holds only the write heads younger than itself, so the oldest waiting head is never held, and the write heads of a bank whose refresh or RFM is urgent are never held by it.
     - ``top_qos_dr49_turn8``, ``top_qos_dr49_turn16`` (each bank's refresh debt checked by the test against the postpone limit at the highest refresh rate, and by ``lbn_refresh_chk``), ``lbn_cmd_sched_chk`` (class hold) in every test
   * - DR50
     - The first plan put critical read heads first among all ready read heads. With ``turn_max`` 1, an ordinary read O oldest, a write W younger and critical reads C1 and C2 younger still, C1 starts and fills the read count, the turnaround hold then stops C2, the class order still wants C2, O may not pass it, W is held by the write count, and no line ever starts.
     - serious (hang)
     - The class order chooses only among the heads that the holds leave free: while a free read head is critical, the ordinary read heads are left out of the age pick, and the pick never waits for a held head.
     - ``top_qos_dr50_turn0_run4`` to ``top_qos_dr50_turn8_run15`` (six runs), the case ``dr50`` of the ``sched_*`` unit runs, ``lbn_cmd_sched_chk`` (line start within its bound) in every test

The review of the read classes also found that priority stretches the write-after-read hold. A write held at the ingress for a read in the read queue waits for a read that priority may defer, and the hold stops every request behind the write, critical reads included. The reads that hold a write are therefore scanned as critical while a critical read is queued (see Scan and grant in the specification). ``top_qos_war_hold`` runs the hold under a saturating critical stream, and the case ``qos_hold`` of the ``txq_*`` unit runs checks that the held read is granted by the critical scan.
