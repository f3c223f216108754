Known issues
============

This list holds every test that is known to fail, every target that is missed and every feature or check that is not complete, each with its reason. A release has all its features and no known data corruption or hang.

Missed targets
--------------

.. list-table::
   :header-rows: 1

   * - target
     - measured
     - make target
     - reason
   * - at most 20,000 cells per channel with every feature built in, macros excluded
     - 30,553 cells
     - ``make synth TOP=lbn_channel``
     - Every unit but the ingress is over its budget line when synthesized alone: transaction queues 11,051 against 5,000 (11,463 with the read classes), datapath 7,332 against 5,300, bank engine 5,467 against 4,000 at release 1.1 (5,721 with the turnaround limit, 5,899 with the class at the line start), maintenance 2,189 against 1,400, channel registers 1,371 against 1,200 (1,360 in this release). The queues' entry flops alone need about 3,300 cells. The read buffer's two rows of 64x64 macros, which the layout needs, add a 512-bit row multiplexer to the datapath. Two area passes were made on each unit, and the savings not taken are listed in ``channel.rst``.
   * - at most 150 cells added to a channel by frequency switching
     - 239 cells (29,538 at release 1.0, 29,777 at release 1.1)
     - ``make synth TOP=lbn_channel``, ``make synth TOP=<unit>``
     - Synthesized alone, ``lbn_maint``, which holds the channel's part of the switch, grew by 22 cells (``lbn_power`` +21, ``lbn_refresh`` +15 and ``lbn_init_seq`` +11 on their own), and ``lbn_bank_engine`` by 14 for the PREA timing check. The other 203 cells are in no unit's own growth. They come from the flat synthesis of the channel, which came out 193 cells below the sum of its units synthesized alone at release 1.0 and 10 cells above it in this release. With the units kept (``KEEP_UNITS=1``) the channel has 225 cells fewer than at release 1.0. A second run on each tree gave the same counts. The figures are in ``channel.rst``.

   * - critical reads of the 44%-write particle mix with one read in eight critical: mean latency at most half of the ordinary reads' mean, 99th percentile at most three quarters of theirs, utilization at most 2 points below priority off
     - 0.96 of the mean (57.1 against 59.3 cycles) and 1.04 of the 99th percentile (169 against 163 cycles) with the class at the line start, at the reset settings. Release 1.3, with the classes in the read queue only, gave 0.97 and 1.03, and 1.00 and 0.99 with shorter drains
     - ``top_qos_particle``
     - The reads of this mix wait neither in the read scan nor at the line pick. With priority on, a critical read from DRAM spends on average 22.9 cycles before it enters its bank queue (15.4 of them while that bank queue holds a line, which keeps a row miss out under the guard, and 7.7 while it is full), 4.6 cycles behind lines in its own bank queue, 16.1 cycles as head, of which 8.0 after its own ACT, which is tRCD, and 15.3 cycles from its first RD to its first beat. Ordinary reads spend 23.4, 5.4, 16.3 (9.3 after the ACT) and 15.6 cycles. The line pick therefore has almost nothing to take from. Utilization with priority on is just over 2 points below priority off (40.5% against 42.5%), so its target is missed too, although moving the start of the run moves the priority-off figure between 39.2% and 42.5%. Settings do not help: at ``RUN_MAX`` 1 and 15, ``TURN_MAX`` 1 and 31, shorter drains and lower watermarks, ``AGE_MAX`` 16 and ``STREAK_MAX`` 0 the mean ratio stayed between 0.90 and 0.98 and the 99th-percentile ratio between 0.94 and 1.12. Admission to the bank queue and the row commands treat both classes alike by design (review rows DR44 and DR45), so the classes do not reach the part of the wait that this mix has. Only 5.4 reads per channel are in flight on average. The shares are printed by ``top_qos_particle``.

Failing tests
-------------

``top_qos_particle`` fails on the missed latency and utilization targets of the critical class given above, and it is listed in ``dv/known_fail.list``.

``top_freq_switch_temp4x_postpone`` (review row DR38) fails, and it is listed in ``dv/known_fail.list``. Before each switch it waits up to four rounds for a moment at which every bank has had a refresh within the last 1.25 rounds, because it takes every bank to sit at the postpone limit and be refreshed once a round. That holds only while every bank always has row hits waiting. Its traffic leaves banks without a queued line now and then, so a bank takes its refresh early and may then postpone for several rounds, which the specification allows. With the guard refusing false hits into empty bank queues the wait times out at seed 72, and on the tree without that change it times out at 4 of 8 seeds. In every run the device model and ``lbn_refresh_chk`` saw no refresh past its deadline, and the device model's debt was 0 or 1 during the wait. The test's check that a bank reached the postpone limit reads the highest debt of the whole run, so the switches are not taken at the limit that DR38 names. The test needs traffic that keeps every bank loaded, or a precondition taken from an independent count of each bank's debt.

Every other test of ``dv/tests.list`` passes.

Weaknesses
----------

- ``.ci/run`` took 3,105 s on a clean clone of this tree, over its aim of 30 minutes, with ``make test`` at 1,809 s against 1,108 s in release 1.4 for ten more tests on the same machine, and the guard proof at 1,244 s against 328 s. The cause of the slower runs was not found.
- The read classes add 541 cells to the default channel (294 in the read queue, 247 more at the line start) but 511 (no ECC), 312 (no guard), 517 (no RFM) and 758 (no counters) to the other builds (``make synth TOP=lbn_channel BUILD_NAME=<build>`` on this tree and on commit 4be13cd). The allowance of 600 cells is measured on the default build, and the units alone grew by 400 (transaction queues) and 143 (bank engine), so the spread comes from the flat synthesis of the channel. The build without counters is over the allowance.
- The group meets the clock with +100.6 ps (``make synth TOP=lbn_group``), against +185.9 ps in release 1.4 and +43.6 ps in release 1.3. The worst path of the group moves between units from one version of the RTL to the next, so this margin is not a property of any one path.
- The flag that a critical read is queued is registered, so a read that holds a write can be scanned as critical in the one cycle after the last critical read has been pushed. The specification states this, and the checkers follow it.
- ``top_qos_war_hold`` cannot tell from the ports whether the read that holds the write was granted by the critical scan, because nothing enters the read queue while the write is held. The case ``qos_hold`` of the ``txq_*`` unit runs checks the boost against the testbench's model, and ``lbn_txn_queue_chk`` checks it in every run.
- No case of the queue testbench checks that the drain count is cleared in read mode when no read is granted there. A planted fault of that kind survived every case and the proof, because it needs a drain that ends at the low mark, a refill to the high mark while the queues are stopped, and reads that become eligible only when they are released. The cycle-by-cycle check of ``drain_marks`` and the step of ``drain_limit`` that blocks the write banks for two cycles catch the other drain faults that were planted.
- The first part of ``drain_marks`` requires at least 20 reads before the first write below the high mark, a number that the specification does not give. It passed at 30 seeds and was left as it was.
- A direct ``make sim`` in the four-state simulator needs an absolute ``OUT``, because its build runs in that folder. The test runner passes one.
- The run count of the line start counts every critical line that starts while the class order leaves an ordinary read head out, whether that head is older or younger than the line, so the class order can stop before an older ordinary read has been passed ``RUN_MAX`` times. This keeps one age pick in the line start (see the class at the line start in ``channel.rst``) and never lengthens an ordinary read's wait.
- A read head counts as critical for the class order from its second cycle at the front of its queue, also in the first cycle in which it asks for its line after a read-fault block or a hold, but it holds younger writes only once it waits. The first version of the scheduler checker took the class only of waiting heads and failed on this, and the specification states the built rule.
- The wait of a critical read head at the line start is bounded by a count of lines with idle gaps of at most 10 cycles between them, 90 cycles with no urgent bank. The first text of the bound counted two cycles a line (38 cycles), which a read that waited 33 cycles behind seven lines after refreshes showed to be too short.
- The device model's own refresh deadline is up to seven intervals looser than the controller's postpone limit for a bank that is refreshed late in its round, so in ``top_qos_dr49_*`` the tests' debt count and ``lbn_refresh_chk`` are the checks that fail on the rejected first plan.
- The figures of the routed channel's register-file clock in this list come from the layout of release 1.3 and were not taken again.
- ``top_qos_dr43_pointer`` was not run on a design with one shared pointer. Its bound was worked out from the pattern, and the unit case ``qos_pointers`` was run on such a copy, where the read at entry 2 was never granted.
- The random-read tests (``top_perf_gups``, ``top_qos_gups``, ``top_qos_sweep_gups_*``) load each line that they read outside rows 0 to 63 into the device model just before the read is offered, because initialization fills only those rows in the tests and a fill of the whole array would take two million cycles. These lines are never written through the controller, and their check bytes come from the encoder of the transaction model. A code that differed from the channel's decoder would show as flagged or wrong data on these reads.
- The training-window limit of the specification, (postpone limit - 2) x 8 x tREFIpb, is zero or negative at a postpone limit of 1 or 2, so the specification gives no window length that keeps the refresh deadline there. ``top_refresh_prea_temp4x`` runs at a postpone limit of 1 with windows of 100 cycles and holds the deadline, which is the test's own derivation and not a rule of the specification.
- A predicted hit granted in the cycle in which its bank's tail row is dropped is refused once, because the guard takes the hit bit from the grant register. The specification states this. Only the random traffic of the ``txq_*`` unit runs reaches this case, and no directed test places a grant in that cycle.
- ``top_guard_false_hit_stream`` runs at ``AGE_MAX`` 1023 and ``RFM_EN`` 0, so that no urgent read or RFM splits a run, and its rows lie outside the initialization fill, so it checks ACTs and completions but not data. ``top_scrub_power_down`` runs with ``REF_EN`` 0, because refresh commands would wake the channel between patrol reads. The case ``scrub_power_down`` of the maintenance testbench (``refresh_scrub_power_down_verilator``) covers the same idle channel with refresh on.
- The flat synthesis of the build without ECC moves by some 1,500 cells on changes of a few cells (``make synth TOP=lbn_channel BUILD_NAME=no_ecc``). It rose from 25,843 to 27,356 cells with the guard, PREA and patrol-scrub mends and their constraints, each of which moved it by less than 50 cells alone, and fell to 25,822 with the idle-count mend, which adds 5 cells to ``lbn_power``. The cause was not found. The target is measured on the default build, which grew by 142 cells over release 1.4.
- The particle runs of the read classes see 2,240 reads per channel, so the 99th percentile of the critical class comes from 280 reads, and the start cycle of a run alone moves the utilization of the mix by about one point.

- ``top_turn_read_in_writes_random_rows`` failed without the turnaround limit at its seed with only 13 of 256 reads above the bound, and three channels had none, because a stream with a new row for every write leaves gaps of its own. At another seed it could pass without the limit. The whole-row tests fail firmly without it.
- The turnaround hold takes the waiting heads from the previous cycle, so one more line of the other direction can start past a head in its first cycle of waiting. The wait bound counts this line, and ``lbn_cmd_sched_chk`` takes the waiting heads from the previous cycle as well.
- Mutant m044, the reset value of a turnaround flag that is loaded in every cycle, survives its test and is waived, because nothing waits in the first cycle after reset. Its equivalence proof ended without an answer.
- The harness takes the load of a timing-set update from ``grp_chn_tset_load`` and the acknowledges from ``chn_grp_tset_ack`` inside the group, but uses the acknowledges only to record the steps of an apply. The rule that no refresh is decided after the load until the acknowledge falls is checked through the load hold, the update writes and tMRD instead.
- ``rand_maint`` applies its timing sets without the harness's apply, so the harness leaves its loads alone. It holds the device models to the looser of the two sets until ``BUSY`` falls, and its applies check neither the switch at the load nor the mode-register writes.
- A PHY whose read latency changes at any time other than a training window or a timing-set update takes one read fault, and the reads outstanding at that moment return with the error flag.
- The ``top_first_line_recovery_*`` tests take the first line after a recovery to be the first RD after 20 cycles without one, with ``T_RDLAT_MAX`` at 24. A gap of that length in a saturating stream for another reason would move the drop to a line that is not the first after a recovery.
- A push refused for a false hit is not visible at the ports or in the registers. The narrow-signature tests compute the signature of every request and count the cases in which the specification predicts a refused push, but they cannot count the refusals themselves. ``top_queue_sig_collision_narrow_sig`` sees the refusal only through its effect, the order of the ACTs. ``top_sweep_rand_mixed_two_rows_narrow_sig`` uses rows 0 and 1, whose one-bit signatures differ, so it never takes a false hit, and ``top_queue_rand_mixed_four_rows_narrow_sig``, which does, checks data only.
- ``top_queue_scrub_meets_miss`` sees the guard at a patrol-scrub line only through the auto-precharge rule of the bank engine, which the channel microarchitecture states and the interface specification does not. A change of the page policy needs a new check there. Only the meetings in which the miss was granted in the cycle of the admission tell a miss held back from one pushed behind, and the test does not see the grant, so it holds every meeting that qualifies to the rule (6 of 96 at seed 1).
- A read linked in the grant cycle of a pinned write whose push the guard then cancels keeps its dependency until that write is pushed (DR33). The queue and hazard checkers and the narrow-signature tests cover the write case, but no directed top-level test places a linked read in that cycle.
- The miss rule of the queues reads the previous cycle, so a hit that becomes ready in the grant cycle is not seen and a miss to its bank can go first, at the cost of one activation (DR36). This costs performance only.
- A maintenance admission into an empty bank queue drops that bank's tail row in the queues, because its row is not known there. A push right after a patrol-scrub or fill line is then treated as a miss even where it hits the open row. This costs performance only.
- ``txq_bke_pend_hit`` and ``txq_bke_pend_miss`` count the entry in the grant register by its predicted hit bit, so a grant that the guard then cancels can steer the auto-precharge of its bank for one cycle. It changes performance only.
- No test ends a second ``APPLY`` in the one-cycle load step of a switch, because the harness sees the refusal only at the end of the APB transfer. The cover point ``switch_load_second_apply`` is therefore not required. The register block refuses every write of ``TSET_CTRL`` while ``BUSY`` is high, in every step alike.
- ``top_freq_switch_close_applies`` starts each apply as soon as ``BUSY`` of the one before is seen low, but writing a whole set and ``TSET_CTRL`` takes about 110 cycles even at a 1 GHz ``pclk``. Only the pairs whose ``tREFIpb`` is longer than that come closer than ``tREFIpb`` (four of eight at its seed), so the test requires at least one switch and one update among them rather than every pair.
- After a timing-set load every command waits for the longest of the new intervals once, which is safe but slower than restarting each interval on its own.
- A bank's refresh is pulled in (marked urgent) once its activation count reaches ``rfm_ref_decrement``, so that the random-read load issues no RFMpb. The bound checker allows this, and the specification states it.
- The closed-bank latency test leaves out samples in which a refresh or RFM falls between the request and the data. A read to a bank in the middle of a pulled-in refresh waits up to 148 cycles.
- A read atom lost inside the PHY while ``dfi_rddata_valid`` keeps its pattern, with the later atoms moving up by half a beat, cannot be seen by the channel, because every word keeps its own check byte and no beat is missing until the stream ends. The lost-beat tests drop whole beats, which leave a gap in ``dfi_rddata_valid``.
- The elaboration check reports races on register groups clocked through ``lbn_clock_gate``, because the gate is a black box there. Both simulators run these groups as intended.
- The ordering cover points of the harness are taken at the ports, so ``order_link`` and ``order_waw_dependency`` also count cases that the queues decide otherwise (see the verification notes).
- The unbounded proofs of the queues take 170 s to 217 s alone and took 620 s and 659 s beside the coverage runs and the mutants of a clean CI run. Their limit is 1,800 s, raised from 900 s with the read classes, so a much busier machine can still end them in a timeout.
- The proof of ``lbn_apb_bridge`` runs with the control rule off, because the bridge has both clocks, so glitches and clock crossings are not checked there.
- ``make gls`` runs the synthesized group of the default build only, and without the bound checkers, whose modules the netlist no longer has. Its harness ties off the view of the timing-set handshake, so a gate-level test applies no timing set.
- The ports of every laid-out unit are timed from the unit's earliest and latest flip-flop, which stands for a neighbour whose port registers are flip-flops behind a tree like the unit's own. The tree of the routed channel reaches its register-file macros up to 216.3 ps before its first flip-flop at WC and 116.6 ps at BC (``make pnr-layout``), so a port that a neighbour launched or captured at such a macro would be checked optimistically by up to that figure.
- The routed modules of the channel's units are not proved on their own, because the router's buffers change their ports. The routed channel is proved equal to its synthesized netlist register by register, and that netlist unit by unit to the RTL (see the verification notes).
- The testbench clock periods are rounded up to an even number of femtoseconds, so at code 0 the all-bank refresh interval of 3,510 DRAM clocks lasts 3.12 ps longer than the 3.9 µs of the device table. The real-time deadline check of the device model gains a whole cycle on the controller's ticks only after about 712 intervals (1.25 million cycles), and even then it can flag only a bank that sits at the postpone limit.
- A late acknowledge of a same-code clock request that a core reset cut short can arrive while the group is idle. The group ignores it, but a clock request or the release of an update that meets it waits until it has fallen.
- At a load in the self-refresh of a switch the power unit restarts its residency count with the new set's tXS in place of the count still running, so it can present SRX before tXS of the old set has passed since SRE. The scheduler holds SRX for the longer count, so tXS is kept on the DFI.
- The refresh interval also restarts at the SRX of a refused switch, although the clock has not changed. That exit brings the next tick forward, one tick more than the time calls for, and the REFab after SRX pays it.
- ``clk_ack`` and ``clk_freq`` are timed in ``syn/lbn.sdc`` like every other core input, with input delays of 30 % (late) and 5 % (early) of the 2,222 ps period against the virtual core clock. They reach only their two-flop synchronizers, so no path exception was set for them. The exceptions of the file are the false paths from the group's ``rst_n`` and ``presetn`` to its reset synchronizers, and the maximum delay without hold check on every path between ``clk`` and ``pclk`` in the APB bridge (see the layout section of ``channel.rst``).
- The group is not laid out, so the tree that carries the released core reset from ``u_core_reset`` to every register of the group is built only in the synthesis estimate. Each laid-out unit is checked for recovery and removal against an input delay of 30% (late) and 5% (early) of the period at its reset input, which stands for that tree.
