Verification
============

The block is checked at three levels. Unit testbenches check the hardest units against models of their own. A C++ harness runs the whole group against a PHY model, a device model that checks every timing and refresh deadline, and a transaction-level model of the expected data. Formal proofs cover the transaction queues at small sizes and the apply sequencer of the group, a Murphi model covers the handshakes of a frequency switch, and one-line RTL faults (mutants) check that the tests can fail. ``make test`` runs every test listed in ``dv/tests.list``, and ``dv/known_fail.list`` names the tests that are known to fail, each with its reason.

Targets
-------

The measurement tests run the traces written by ``dv/tests/gen/gen_traces.py`` on every channel with refresh on. The committed traces in ``dv/tests/cases/`` (streaming, SPMV-like and particle) stay in rows 0 to 63, which the tests fill at initialization, and every channel gets the same one. ``top_perf_streaming`` reports data-bus utilization as column commands over twice the cycles from the first to the last column command. ``top_perf_spmv`` compares bytes per activate with the full-window FR-FCFS model in ``dv/model/frfcfs.cpp``, which gets each request at the cycle the channel accepted it. ``top_perf_latency`` measures from the request handshake to the first data beat. ``top_perf_particle`` reports the utilization of the particle mix (44 % writes) with the slice always ready, in the same way as ``top_perf_streaming``. Each prints a line starting with ``RESULT`` and fails below its target. The particle mix has no target, so its test fails only on the checks of the harness and of the trace run, which must complete with the activate and line counters of every channel moved by the commands seen on its DFI. ``+cfg_turn_max`` runs it at another turnaround limit. The measured figures of the four targets are in the README.

``top_perf_gups`` measures the random-read target on the trace ``gups``, which holds for each channel a stream of its own of 57,344 reads drawn uniformly from every row, bank and line column of the array. At about 4 MB it is not committed. Each test that uses it writes it into its output folder first (``python3 dv/tests/gen/gen_traces.py --out $TEST_OUT/cases gups``) and reads it from there (``+cases``). Initialization fills only rows 0 to 63 in the tests, so the line of each read outside them is loaded into the device model just before the read is offered, with the line's initial data and the check bytes of that data, and the transaction model and the slice's shadow expect the same data (``TopEnv::preload_reads``). The stream is offered from the end of initialization on, each read as soon as the slice holds a read credit, with every control register at its reset value.

Because the channels are never idle, they pull no refresh in. They start with the refreshes that fell due during initialization, at most ``POSTPONE_MAX`` a bank, and pay them at the early mark on top of their ticks. The warm-up leaves a round of eight tREFIpb for each of them (8 rounds, 14,016 cycles), and the measured window lasts 16 rounds (28,032 cycles). A whole number of rounds gives every bank the same number of refreshes due in the window. A window fails on a channel whose bank refreshes in it differ from the 128 that fall due by more than one per bank, and a stream that runs out before the reads of the window have completed fails as well. The utilization of a channel is the column commands of the window over twice its cycles. The test prints each channel's figure and the mean of the eight, and it fails when the mean is below 60 %. The mean is the measure, because the figure of one channel over one window moves by a few points with the stream drawn. ``--seed`` of the generator draws other streams.

Ingress
-------
The testbench in ``dv/unit/ingress`` drives the ingress with stand-ins for the transaction queues and the datapath and checks every decision against a reference of the decision table, written from this specification. The queue stand-in answers the lookup, takes inserts and fill updates, grants reads at random, and picks writes at random to push them in the next cycle. A coalesce in the pick cycle or a random refusal cancels the push, and every push clears the dependencies on its write. Directed cases decide a read and a write in the push cycle of their write, with the push going ahead and refused, and check that each waits exactly one cycle. The datapath stand-in keeps the mask words, drains granted writes and returns reads with their tags and pins. Credits, write responses, protocol errors, beat fields, mask contents and line allocation are checked in every cycle, and every credit must be back at the end of each test. The bound checkers ``lbn_ingress_chk`` and ``lbn_hazard_chk`` run in the same simulation.

.. list-table::
   :header-rows: 1

   * - test
     - case
   * - actions
     - every action, a coalesce, a pinned write taking a new line with a dependency
   * - pin limit
     - three forwards, a fourth read held until an unpin
   * - write after read
     - a write held until the read to its line is granted
   * - coalesce credit
     - one write credit in the cycle after a coalesce
   * - line release
     - drain then unpin, and unpin then drain
   * - busy tag
     - a read on a busy tag held, one protocol error
   * - write responses
     - responses withheld, the fifth write held, responses in order
   * - credit counts
     - two line releases and a coalesce in one cycle (3), a grant and a forward in one cycle (2)
   * - scrub correction
     - allocation on line 31, a coalesce and a link into it, a second correction waiting for line 31, a correction held by a read, a correction coalescing into a write
   * - random
     - 12 phases of 1,500 requests on two to seven lines with random readies, grants, drains, returns, maintenance holds and a reset in mid-traffic in three phases

Run it with ``make sim TB=dv/unit/ingress SEED=1``. It passes with seeds 1 to 6 under Verilator and with seed 2 under the four-state simulator.

Bank engine, scheduler and timing engine
----------------------------------------
The unit testbench (``dv/unit/sched``) drives ``lbn_bank_engine`` with a model of the transaction queues that grants a bank only when it is not full, not blocked and was not granted in the previous cycle, and pushes one cycle after the grant. It adds random scrub and fill admissions, merge completions after random delays, read-fault blocks, random hold windows and random per-bank, urgent, RFM and all-bank refresh requests withdrawn in the cycle after their report. An independent checker times every DFI command against every rule of the table above at its programmed value, with the DR11 restart, and checks bank states, the line split, power states, PREA during a pending auto-precharge and PREA inside tRFCpb or tRFMpb of any bank. A scoreboard keeps each bank queue in push order and checks every line start against its head (kind, column, open row, datapath start and payload), the queue flags, tail clears, reports, idle and stops in the cycle they rise. Each run also checks the unloaded ACT path, loads a random legal timing set with tRC above tRAS + tRP, performs two loads to larger sets right after a PRE and a REFpb with lines waiting for both banks, resets in mid-traffic with a push right after, and drains. It fails when any rule never binds at its minimum, when no interval is restarted, or when no RMW or auto-precharge line ran.

Every random phase sets ``turn_max`` to 0, 1, 31 or a random value from 0 to 31, each picked one time in four, draws it again in the same way halfway through and restores the default of 8 at its end. The directed turnaround cases below follow the first random phase. Each case first opens bank 1 on the row of a line that it sends later, and then streams lines of one direction to banks 2 to 7 in turn, each bank on a row of its own, at the rate of the column bus, so that a line of the other direction never meets its turnaround while the stream lasts. Rows stay open (``page_idle_close`` of 255 and no auto-precharge hint). After 100 cycles of stream a line of the other direction is pushed to bank 0, which is closed, and a younger line of that direction to the open row of bank 1. Let L be ``turn_max``, with 0 counting as 1. The case fails when the line of bank 0 has not started 300 + 8 L cycles after the stream began, or when more stream lines started between its ACT and its line start than the six stream heads that can be older than it (one a bank) plus L. The cases with a tRCD of 60 cycles let the line of bank 1 start first, and that start must not restart the count of the lines that pass bank 0.

.. list-table::
   :header-rows: 1

   * - stream
     - ``turn_max``
     - tRCD for reads and writes
   * - writes
     - 8 (default)
     - default
   * - reads
     - 8 (default)
     - default
   * - writes
     - 0
     - 60 cycles
   * - reads
     - 1
     - 60 cycles
   * - reads
     - 31
     - default
   * - writes or reads, from the seed
     - 1 to 30, from the seed
     - default or 60 cycles, from the seed

Every random phase also draws the read classes at its start and 16 times more: ``qos_en`` (1 three times in four), ``qos_run_max`` (0, 1, 15 or a random value, each one time in four) and the share of pushed reads that carry the class bit (0, 25, 50, 90 or 100%). Writes, RMW lines and maintenance admissions carry class 0. Between the draws ``qos_en`` falls for one to four cycles with a chance of one in 100 in each cycle, and ``qos_run_max`` is drawn again with a chance of two in 1,000. The phase ends with the default settings and no class bits, which the directed cases keep.

The DR50 case follows the turnaround cases. It opens all eight banks and then pushes, in this order and each to the open row of its bank, an ordinary read to each of banks 4 to 7, an ordinary read O to bank 0, a write W to bank 1 and critical reads C1 and C2 to banks 2 and 3. The reads to banks 4 to 7 keep the column bus busy until the four heads wait. The case runs at ``turn_max`` 1, 0 and 8, each with ``qos_run_max`` 4, 15, 1 and 0. It fails when a line has not started 400 cycles after the pushes or when O starts before C1. With a run limit of 1 or a ``turn_max`` of 0 or 1, C2 must start after O, and otherwise before it. With a ``turn_max`` of 0 or 1, C2 must also start after W, because C1 takes the read count past W to its limit.

Two refresh cases follow each maintenance case, at the default and at the random timing set. In the first, seven banks are opened and left idle, the eighth is given a REFpb, and an all-bank refresh is requested in the cycle in which the REFpb is seen on the bus. The PREA must go exactly tRFCpb after the REFpb, the first slot that its timing allows, and the REFab no earlier than tRP after the PREA. RFM builds run the case again with an RFMpb and tRFMpb. In the second, every bank is closed, and PDE or SRE is sent right after a REFpb or an RFMpb. It must go exactly tRFCpb or tRFMpb after the refresh.

.. list-table::
   :header-rows: 1

   * - run
     - result
   * - ``make sim TB=dv/unit/sched SIM=verilator SEED=1..12``
     - pass, about 90,000 cycles and 120,000 commands each, every rule binding
   * - same, with ``DEFINES=TB_NO_RFM``, seeds 1 to 3
     - pass
   * - ``make sim TB=dv/unit/sched SIM=fourstate``, seeds 2 and 5
     - pass
   * - Verilator line and branch coverage, seed 3
     - all lines and branches of the four modules but the ``RFM_EN`` = 0 branch
   * - synthesis of ``lbn_bank_engine`` alone at 450 MHz, slow corner
     - 7,495 cells (1,555 registers, 17 clock gates), 1,135 um2, worst setup slack +32 ps
   * - ``sched_verilator``, ``sched_random_verilator``, ``sched_no_rfm_verilator`` and ``sched_fourstate``, with the turnaround cases and limits
     - pass
   * - the same, with the refresh cases
     - pass, every PREA, PDE and SRE of the cases exactly tRFCpb (252 tCK at the default set) or tRFMpb (180 tCK) after the refresh

The other rows were measured before the turnaround limit was built.

The bound checkers (``lbn_bank_engine_chk``, ``lbn_cmd_sched_chk``) assert bank-queue overflow and underflow, at most one ACT per cycle, no two column commands in one slot, NOP in every slot without a command, commands only in legal bank states, and the admission and command-port handshakes. ``lbn_cmd_sched_chk`` also holds the line start to its turnaround rule with the assertions below. It orders the heads by the cycle in which they were loaded, and by bank within one cycle. A count starts from zero when its head is loaded, and again when that head or an older head of its direction starts a line.

.. list-table::
   :header-rows: 1

   * - assertion
     - property
   * - ``turn_bound_a``
     - While a head waits as the oldest waiting head of its direction, the lines of the other direction that start from younger heads number no more than the largest ``turn_max`` (0 counting as 1) set since its count began.
   * - ``oldest_not_held_a``
     - When the oldest of all waiting heads is ready, its line is the one picked, unless it is an ordinary read that the class order leaves out, which needs ``qos_en`` at 1 and a free critical read head.

The largest limit is taken because a new ``turn_max`` reaches the scheduler one cycle late.

For each bank the checker also counts the DRAM clocks from a REFpb or RFMpb on the DFI to the end of its tRFCpb or tRFMpb, taken from the set in force when the refresh was decided. ``prea_after_refresh_a``, ``pde_after_refresh_a`` and ``sre_after_refresh_a`` assert that no PREA, PDE or SRE goes on the bus before the count of every bank has run out, and the cover point ``cov_prea_refresh_end`` counts a PREA in the first slot after a refresh.

The checker holds the line start to the read classes with the assertions below. A read head is critical when it was at the front of its bank queue in the previous cycle with its class bit set, and it holds younger writes only when it also waits. A free head is ready and held neither by the turnaround hold, which is taken from the scheduler, nor by the class hold of the checker's own model. The checker keeps two counts. The order count is the run count of the specification: the critical lines that start while the class order leaves an ordinary read head out, cleared by the start of an ordinary read line and while ``qos_en`` is 0. The pass count takes only the critical lines that start past a free ordinary read head older than them, with the same clears, and the bound is stated on it. The first version of the checker took the class only of heads that had waited and replaced an ordinary age pick by the oldest critical one, and it failed on the built rule, which the specification was brought in line with (the class of a head that asks for the first time after a read-fault block counts, and the ordinary heads are left out of the pick).

.. list-table::
   :header-rows: 1

   * - assertion
     - property
   * - ``class_hold_a``
     - With ``qos_en`` at 1, no write line starts while a read head older than it waits as critical, unless the scheduler sees an urgent refresh or RFM of the write's bank.
   * - ``class_run_bound_a``
     - The pass count never passes the largest run limit (``qos_run_max``, 0 counting as 1) set since it was last cleared.
   * - ``class_order_a``
     - A line starts when a free head exists and neither hold nor, for a read, ``dp_bke_rd_block`` stops it, and only then. While a free critical read head exists, ``qos_en`` is 1 and the order count is below the run limit of the previous cycle, it is the oldest free head that is not an ordinary read. Otherwise it is the oldest free head.
   * - ``line_progress_a``
     - Some line starts within K consecutive cycles in which a head is ready and hold and ``dp_bke_rd_block`` are low.

K is 8 (D / 2 + 3) + 2 cycles, where D is the longest of the two tRCD values, the write-to-read turnaround (WL + tWTR + 4 slots) and the read-to-write turnaround (RL + tRTRS + 4 - WL slots). The oldest waiting head is never held, so it starts at most D slots after it began to wait or after the last line started. A head older than it can begin to wait only once while no line starts, by its ACT or its RMW merge, so at most eight such waits follow each other. The cover points ``cov_class_hold_write``, ``cov_class_critical_first``, ``cov_class_run_limit`` and ``cov_class_urgent_write`` count a write held by the class hold, a critical line started in place of an ordinary age pick, an ordinary read started at the run limit, and a write of an urgent bank started past an older waiting critical read. The assertions run in every simulation that reads ``rtl/lbn_chk.f``, the unit testbench and the harness tests on RTL among them.

Maintenance
-----------
The testbench in ``dv/unit/refresh`` runs ``lbn_maint`` with a stand-in for the bank engine, the transaction queues, the ingress handshake, the datapath's busy and scrub signals and the PHY's initialization handshake. The stand-in keeps bank queues, open rows and the timing of PRE, ACT, REFpb, REFab, RFMpb and the maintenance commands in controller cycles, honors every request as the bank engine does and reports commands one cycle after it issues them. Traffic comes from per-bank load profiles with a chosen share of row hits. An independent model written from this specification keeps D(t), the interval counter with its scaling on a rate change and its restart on a new interval, each bank's ticks, the debt with its clamp, and both activation counts. In every cycle it checks the deadline rule, the controller's stronger rule, urgency at the limit, the idle and pull-in requests, the all-bank refresh for two urgent banks, the RFM requests and the device's activation limit. Because the model places every tick in the cycle the specification gives, the debts are compared exactly, also after rate and interval changes. Port checks cover the initialization order, waits, MR values and fill, the acknowledges (only after idle with no debt owed, dropped after the request), the hold in windows and low-power states, the self-refresh residency, the REFab before any ACT after SRX, the state report, the scrub admission and the scrub interval, which must run in power-down and stop in self-refresh. The bound checkers ``lbn_refresh_chk``, ``lbn_power_chk``, ``lbn_init_seq_chk`` and ``lbn_maint_chk`` run in the same simulation.

.. list-table::
   :header-rows: 1

   * - test
     - case
   * - ``reset``
     - initialization with fills of 2, 3 and 1 rows, a core reset during traffic, outputs in reset
   * - ``rates``
     - each temperature rate held under 12 random load profiles, then 60 random rate changes
   * - ``urgent``
     - every bank kept loaded with row hits at 4X until it sits at the postpone limit
   * - ``pullin``
     - an idle channel pulls every bank in to the limit
   * - ``pullin_lower``
     - the limit lowered from 8 on an idle channel pulled in to 8, then traffic, then the limit raised back
   * - ``two_urgent``
     - windows of 7.5 rounds at 4X under load leave several banks urgent, which an all-bank refresh serves
   * - ``rfm``
     - one bank with only row misses at a threshold of 24, RFMpb issued and counted
   * - ``rfm_quiet``
     - random misses on every bank at about 70 activations per bank per tREFI for 200,000 cycles, no RFMpb (default settings)
   * - ``dr15``
     - every bank held at the postpone limit for 2,000 rounds at the default 438 tCK
   * - ``train``
     - six windows of the stated limit at 4X after saturating traffic, then 20 random windows
   * - ``power``
     - power-down on idle, forced and automatic self-refresh, a request right after SRE, forced power-down, a timing-set update that changes the interval, training in power-down
   * - ``scrub_power_down``
     - patrol reads at an interval of 300 cycles on an idle channel with ``pd_idle`` 32 for 3,500 cycles, first with refresh off and then on. With refresh off each read must fall due in power-down, bring PDX within two cycles and be admitted at most tXP + 3 cycles after it, and reads must come at most the interval plus tXP plus 6 cycles apart. In both runs power-down must be entered again between two reads, and 11 or 12 reads must be admitted
   * - ``scrub_self_refresh``
     - patrol reads at an interval of 300 cycles on an idle channel with ``sr_en`` 1 and ``pd_idle`` 32, in four runs from reset with ``pd_en`` 0 and 1 and refresh off and on. ``sr_idle`` is drawn so that the count falls due while the eighth read is in the channel. SRE must come no earlier than ``sr_idle`` cycles after the channel is first empty and at most ``sr_idle`` plus a bound after initialization, with no read waiting and no line left in the channel. Once the count is due, SRE must be presented within tXP + 12 cycles of the channel being idle for entry, plus eight tRREFD with refresh on. Reads must come at most the interval plus 2 tXP plus 12 cycles apart, and with ``pd_en`` 1 PDE must be presented within three cycles of the channel being idle for entry, with the count past ``pd_idle`` and no refresh owed. No read may be admitted in the following 900 cycles of self-refresh. After the exit a single request is offered behind a patrol read, while the read's line is still in its bank queue, and SRE must then come at least ``sr_idle`` and at most ``sr_idle`` plus the bound after the channel is next empty
   * - ``all_bank``
     - all-bank mode at 4X under ten load profiles
   * - ``random``
     - 60 phases mixing rates, scrub, training, timing-set updates, power requests, settings and refresh switched off

The bound of ``scrub_self_refresh`` covers one patrol read that is served before the entry: 2 tXP + 12 cycles to its admission, tRFCpb with refresh on for a REFpb pulled in on its bank, tRCD, 16 cycles for the RD and the read return, ``page_idle_close``, and the entry itself. At the default timing this is 76 cycles with refresh off and 234 with it on.

The default test runs all but ``rfm_quiet`` and ``dr15`` in sequence. Run one with ``make sim TB=dv/unit/refresh SIM=verilator SEED=1 PLUSARGS=+test=train``. Define ``MAINT_NO_RFM`` to build the testbench against ``lbn_maint`` without RFM.

Refresh and patrol scrub at the top level
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The device model holds every command to the refreshes of the banks it acts on. ACT, PRE, REFpb, RFMpb and the column commands act on their own bank, and PREA, REFab, PDE, PDX, SRE and SRX on every bank. Each of these banks must be past its last REFpb by tRFCpb and its last RFMpb by tRFMpb, in DRAM clocks of the set in force and in real time against the part, and a command that is not is reported as ``tRFCpb`` or ``tRFMpb`` with the bank named. MRW names no bank and is held only to tRFCab, tMRD and closed banks. ``top_device_selftest`` feeds the model a PREA, a PRE, a PDE and an SRE inside the refresh of a bank, each of which must be reported, and a PREA exactly tRFCpb after a REFpb, which must pass.

``refresh_prea`` (``dv/tests/top/refresh_prea.cpp``) streams reads and writes with no idle cycle and no backpressure over 64 rows of every bank of every channel, 6,000 requests a channel, 30 % of them writes and a quarter of those partial. The PHY models report ``TEMP_RATE_4X`` from reset, and ``REF_CTRL`` is written with a postpone limit of 1 and an early debt of 1 before MR_REF. Every 500 cycles the next channel in turn asks for a training window of 100 cycles. The test counts the debt of every bank from the DFI. Ticks fall every floor(tREFIpb / 4) DRAM clocks from the cycle MR_REF is on the DFI, to one bank after the other, and REFpb and REFab pay as the debt table gives. At a postpone limit of 1 the training-window limit of the specification is negative, so the windows are kept below one round of ticks less the three cycles before the acknowledge (433 cycles at 4X), which still lets a bank take at most one tick in a window.

``scrub_power_down`` (``dv/tests/top/scrub_power_down.cpp``) writes ``PD_EN`` 1, ``PD_IDLE`` 32, ``SR_EN`` 0 and ``REF_EN`` 0 on the idle channels after initialization, then ``SCRUB_EN`` 1 with an ``INTERVAL`` of 300, and watches every channel on the DFI for 3,500 cycles with no upstream traffic. Self-refresh holds scrub reads and no scrub read ends it, so ``SR_EN`` stays 0. Refresh is off because an idle channel pulls refreshes in at every wake, which keeps it up for tRFCpb and can hold the patrol read's bank. The bounds below are derived in the test from the scrub interval, PDX and tXP, and the closing of the patrol row. They allow 16 cycles from a scrub request to its admission and 4 cycles for the slot of the RD.

.. list-table::
   :header-rows: 1

   * - test
     - build
     - passes when
   * - ``top_refresh_prea_temp4x``, ``_no_ecc``
     - default, ``no_ecc``
     - no device-model violation, every read returns the transaction model's data, no bank owes more than the postpone limit at the end of any cycle (the controller's rule, stronger than the device model's deadline), every channel has at least three REFab and a training window under traffic, and every bank has read and write lines
   * - ``top_scrub_power_down``
     - default
     - every channel makes 10 or 11 patrol reads, the first 300 to 332 cycles after the ``SCRUB_CTRL`` write and each RD 296 to 320 cycles after the one before, of lines 0, 1, 2 and onward. Each read is woken from power-down by a PDX after the read before, its ACT comes at least tXP after that PDX, and PDE follows its RD within ``PAGE_IDLE_CLOSE`` + ``PD_IDLE`` + 35 cycles and before the next ACT. ``SCRUB_ADDR`` read after a patrol read holds the next line, and no other command than ACT, PRE, RD, PDE and PDX appears
   * - ``top_scrub_power_down_pd_off``
     - default
     - the same with ``PD_EN`` 0, with no PDE or PDX at all

All five pass on this tree. On the tree before the PREA and patrol-scrub mends ``top_device_selftest`` and ``top_scrub_power_down_pd_off`` passed (the patrol reads came 301 cycles apart) and the other three failed. ``top_refresh_prea_temp4x`` stopped at cycle 29,291 on ch0 on a PREA 185 tCK after the REFpb of bank 4, and ``_no_ecc`` at cycle 28,921 on ch7 on a PREA 233 tCK after the REFpb of bank 5, both against a tRFCpb of 252. ``top_scrub_power_down`` saw no patrol read on any channel, because the channels slept from before the write of ``SCRUB_CTRL``. With the model's new check ``top_dr9_train_max``, ``top_stress_training_latency``, ``top_freq_switch_temp4x_postpone`` and both ``top_qos_dr49_*`` tests failed there on a PREA inside tRFCpb as well, 7 to 245 tCK after a REFpb. ``top_stress_temp4x`` issues no REFab.

``idle_scrub`` (``dv/tests/top/idle_scrub.cpp``) writes the power and scrub settings while initialization runs, so that they are in force from R, the first cycle with ``up_init_busy`` low on a channel, and then sends no request. Refresh stays on. Patrol reads and refresh do not restart the idle count, so SRE can come no earlier than cycle R + ``SR_IDLE``. The test allows B cycles after that, the waits that can follow one another between the count reaching ``SR_IDLE`` and SRE: two refreshes of one bank of tRFCpb each (one that holds a presented PDE or the patrol line's ACT, and one pulled in after the wake or after the patrol row is closed), the rest of a refresh round of eight REFpb tRREFD apart, PDX and tXP with power-down on, a patrol line from its ACT to its bank closed by the idle timer and tRP after that, the quiesce of a quiet channel (4 cycles) and 8 cycles for registered steps. No bank owes more than one refresh at a time on these idle channels, so the quiesce pays no REFab. At the default timing set B is 338 cycles with power-down on and 332 with it off. With power-down on, each patrol read whose bank is closed more than tRP + tRFCpb + 8 cycles (142) before the entry is due must be followed by PDE within that span, because only the REFpb pulled in for the freed bank can hold the PDE back.

.. list-table::
   :header-rows: 1

   * - test
     - build
     - passes when
   * - ``top_idle_scrub_self_refresh``
     - default
     - with ``INTERVAL`` 305, ``PD_EN`` 1, ``SR_EN`` 1, ``PD_IDLE`` 33 and ``SR_IDLE`` 863, every channel has a patrol read before its SRE, SRE comes 863 to 1,201 cycles after R, PDE follows the patrol reads as stated above, and from SRE to the end of a run of five times ``SR_IDLE`` no other command appears on the DFI, the device model stays in self-refresh and ``pwr_state`` and ``PSTATE_STATUS`` report self-refresh
   * - ``top_idle_scrub_self_refresh_pd_off``
     - default
     - the same with ``PD_EN`` 0, SRE 863 to 1,195 cycles after R, and no PDE or PDX at all
   * - ``top_idle_scrub_self_refresh_reset_values``
     - default
     - the same as the first with only ``SCRUB_EN`` and ``SR_EN`` set on top of the reset values (``INTERVAL`` 4,096, ``SR_IDLE`` 8,192, ``PD_EN`` 1, ``PD_IDLE`` 64), SRE 8,192 to 8,530 cycles after R

All three pass on this tree, with SRE 145, 77 and 132 cycles past R + ``SR_IDLE``. In each case SRE follows a pulled-in REFpb by tRFCpb, and with power-down on that REFpb is issued after the wake for the entry. On the tree before the idle-count mend no channel entered self-refresh in any of them, because every patrol read restarted the count.

``idle_host`` (``dv/tests/top/idle_host.cpp``) checks the other side of the rule on every channel with refresh on, ``SR_EN`` 1 and patrol reads every 300 cycles, each test once with ``PD_EN`` 1 and once with ``PD_EN`` 0 (``_pd_off``, another seed). The host activity of a line is its request handshake, its last read beat returned upstream or its last write beat on the DFI. F is the first cycle at or after the last host activity in which no bank is open by the DFI's commands, or the end of initialization when there is none. Every SRE must come at least ``SR_IDLE`` cycles after F, so that host lines still restart the count. The upper bounds are derived in the test. A patrol line takes at most P = 179 cycles from its admission to its bank closed (a refresh of its bank of tRFCpb, tXP, tRCD, RL, tRTP, the idle close and 16 cycles of registered steps), and a correction C = 68 more (tRP, tRCD, RL, WL, tWR, a second idle close and 16 cycles). With one line that is waited for and one that is in the channel when the count is due, plus PDX and tXP, a pulled-in REFpb before SRE and 16 cycles of quiesce steps, K = 504 cycles, and K2 = 393 cycles with only the line and correction of the moment the count is due.

.. list-table::
   :header-rows: 1

   * - test
     - build
     - passes when
   * - ``top_idle_host_restart``, ``_pd_off``
     - default
     - with ``SR_IDLE`` 2,000, bursts of random reads and full and partial writes come after gaps shorter than ``SR_IDLE`` or longer than ``SR_IDLE`` + K + 64. Every SRE comes at least ``SR_IDLE`` after F, every long gap holds patrol reads, an SRE within ``SR_IDLE`` + K of the last host activity and no SRX before the next burst, every read returns the transaction model's data, and no line is written that the host did not write
   * - ``top_idle_scrub_correction``, ``_pd_off``
     - default
     - with ``SR_IDLE`` 3,000 and single-bit errors planted in 15 of the lines 0 to 18 before the first patrol read, the first SRE comes ``SR_IDLE`` to ``SR_IDLE`` + K2 cycles after the end of initialization, patrol lines are read in address order, every planted line read at least 200 cycles before SRE is corrected before it, at least 5 corrections come before SRE, no clean line is written, and ``SCRUB_FIX`` and the single-bit count of ``ECC_COUNT`` show the corrections
   * - ``top_idle_host_during_patrol``, ``_pd_off``
     - default
     - in six rounds a channel, a read wakes the channel and a request is offered in the cycle after the next patrol ACT (a read, full write or partial write, to the patrol row, another row of its bank or another bank), and it is taken before the patrol bank closes. SRE comes at least ``SR_IDLE`` after the later of F and the close of the patrol bank, and at most ``SR_IDLE`` + K after the request's last activity, and the channel stays in self-refresh until the next round

All six pass on this tree. The closest SRE came 2,007 and 2,005 cycles after F in ``top_idle_host_restart`` and ``_pd_off``, and 5 to 7 cycles above the floor in ``top_idle_host_during_patrol``, and the latest 245 and 225 cycles past ``SR_IDLE`` with power-down on and 144 and 142 with it off. ``top_idle_scrub_correction`` made 7 corrections a channel before SRE, which came 3,135 and 3,045 cycles after initialization. On the tree before the idle-count mend all six failed, each on a missing SRE: in a long gap of ``top_idle_host_restart``, within K2 in ``top_idle_scrub_correction``, and in the first round of ``top_idle_host_during_patrol``. The lower bound of ``top_idle_host_restart`` holds there only because no SRE comes. In ``top_idle_host_during_patrol`` the patrol line outlasts the request in one or two of the six rounds of a channel, and in ``top_idle_scrub_correction`` the eight channels run the same stimulus and behave alike.

Datapath
--------
The codec test (``dv/unit/ecc``) checks the encoder and decoder against a model built from the column rule above, which decodes by searching for the codeword one flip away. It covers every single-bit error in 64 words, every double-bit error in 40 random words, and poisoned words. The read-return test (``dv/unit/rr``) runs the datapath with a stand-in ingress, bank engine and PHY and checks every upstream beat, DFI write beat, release, log and merge against a model of the write buffer and the DRAM, with random ``up_rdata_ready`` stalls while drains use the write-data RAM. It covers forwarded, linked and plain reads, RMW merges with and without a double-bit error, a dropped, a late, an early and a stray beat, lines one cycle early and late in each start slot, a beat lost inside a saturating stream at ``rd_timeout`` 0 and 64, the first line after a recovery with a saturating stream behind it and beat 0, beat 1 or both lost (``rd_timeout`` 0, 8 and 64) or a stray beat just ahead of it, as a read and as an RMW, a restart for a training window or a timing-set update with nothing outstanding, after which the first line must return alone and a stream must run clean at a PHY latency 8 cycles later or 20 cycles earlier, or at RL raised or lowered by one, a lost line, an RMW and a scrub read caught by a fault, the scrubber with patrol addresses loaded through its register port, and a reset in the middle of traffic followed by writes and reads from the first cycle after it. It runs in both builds and from a random start state, and the fault cases run at RL = 15 and RL = 16. The bound checkers (``lbn_read_capture_chk``, ``lbn_read_output_chk``, ``lbn_dfi_data_chk``, ``lbn_wbuf_chk``, ``lbn_scrub_chk``, ``lbn_ram_fifo_chk``) hold FIFO overflow and underflow, port ownership, output stability under a stall and beat order.

Read faults at the top level
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``top_lost_beat_*`` and ``top_cov_read_faults`` lose a beat inside a stream or on a single line. The ``top_first_line_*`` tests (``first_line`` in ``dv/tests/top/first_line.cpp``) aim at the first read line after reset or after a recovery, whose return offset is not yet known. Each writes 128 distinct lines over the eight banks of channel 2 with full writes, which issue no read, and then reads them in one saturating stream while the PHY model loses beats of a chosen line. The PHY model picks the line by its RD: the first read line it sees, or the first one after 20 cycles without an RD, which in a saturating stream only a recovery leaves once ``T_RDLAT_MAX`` is raised to 24.

Every run with a lost beat checks the following at the ports, with the expected data taken from the transaction model:

- every read completes exactly once, and a beat without the error flag carries the data of the model;
- the faulted line and every line whose RD went before the lost beat carry the flag;
- a line whose two beats were delivered before the lost beat carries no flag, and a line with the flag was issued no later than ``rd_timeout`` + 6 cycles after the lost beat;
- ``CHN_IRQ_STATUS.RD_FAULT`` is set, ``CHN_ECC_COUNT`` stays at zero and no beat arrives without a line outstanding;
- a second stream of the same lines then returns correct data with no flag and no new fault.

.. list-table::
   :header-rows: 1

   * - tests
     - stimulus
   * - ``top_first_line_beat0*``, ``*_beat1*``, ``*_both*``
     - beat 0, beat 1 or both beats of the first read line after reset lost, at ``rd_timeout`` 64, 0, 1, 8 and 255 and at RL 15 and 16
   * - ``top_first_line_recovery_*``
     - beat 0 lost inside the stream, then the beats of the first line after that recovery lost
   * - ``top_first_line_late_phy*``
     - every line returned 1 to 15 cycles later than programmed, within ``rd_timeout``. A clean stream must run without flags, and then beat 0 lost inside the stream is a fault at its own line, with the lines before it clean. ``top_first_line_late_phy_clean21`` and ``top_first_line_late_phy_clean64`` run only the clean stream, 21 and 64 cycles late
   * - ``top_first_line_rmw*``
     - the first read line is the read of one of eight partial writes, with beat 0 lost. The merge of every line whose RD went before the lost beat must read back with the flag, and a merge issued after the recovery with its data
   * - ``top_first_line_scrub*``
     - the first read line is a patrol read of line 0, with beat 0 lost. The stream is sent at its ACT and starts with the other lines of its row, so its first line is accepted at least two cycles before the patrol RD and would follow the patrol line directly if that line did not return alone. Because the patrol line is the only read line out at the fault, every stream line must return clean with the model's data, and the first RD after the patrol line must come after the last cycle in which a beat of the patrol line could still arrive (its expected beat 0 cycle plus ``rd_timeout`` + 1)
   * - ``top_first_line_alone*``
     - no beat lost on the first line. The next RD must not go before beat 0 of the first line after reset, or of the first line after a recovery, is delivered by the PHY, also with a PHY 8 cycles late

A core reset restores the reset timing set, so the ``_rl16`` tests apply RL 16 through timing set B after initialization, and the update writes ``MR_RL`` of every device.

Timing-set updates
------------------

The harness applies a set with ``Harness::apply_timing_set``, which the tests reach through ``TopEnv::apply_timing``. It writes the inactive set and ``TSET_CTRL``, then reads ``TSET_STATUS`` until ``BUSY`` is low and ``ACTIVE`` names the new set. Each device model keeps the old set until the load and takes the new one from there. An interval that began before the load keeps its old end, and one still running at p0 of cycle L + 2 ends no earlier than its new length after that slot. RL, WL and tWR of the device change at the update's own writes to ``MR_RL``, ``MR_WL`` and ``MR_WR``, and the PHY model takes RL from the device when a read line starts.

No port of the group shows the load pulse (``grp_chn_tset_load``), so the testbench top brings it out as ``tb_tset_load`` by a hierarchical reference into the group. The harness samples it together with the DFI commands of the same cycle. In the load cycle L the device models check the commands of cycle L on the old set, and then every device model and PHY model takes the new set, whether or not the update writes a mode register. A second load in one apply, or none between the ``APPLY`` write and ``BUSY`` seen low, is reported as an error. A load that comes outside an apply of the harness, as in ``rand_maint``, leaves the models alone.

The device model reports these as rule ``tset_update``:

- a command other than REFpb, REFab or RFMpb in cycle L + 1, which was decided in the load cycle;
- any command from cycle L + 2 before slot 2(L + 1) + H, where H is the OR of the new lengths plus 4, also after ``BUSY`` has been seen low, because an update without writes can end long before its hold does;
- a write to a register whose value the new set does not change, a write out of the order ``MR_RL``, ``MR_WL``, ``MR_WR``, or a value other than the new set's;
- a command other than an update write between cycle L + 2 and the last write;
- a mode-register write outside initialization and an update.

tMRD after each write is checked like every other interval. The harness reports every register that was still unwritten when ``BUSY`` was seen low. ``TopEnv::check_apply`` also compares the writes with the registers that differ between the two sets, checks their tMRD spacing and the device latencies after the update, and requires ``BUSY`` to have been seen high when writes are due and ``IRQ_STATUS.TSET_DONE`` to be set. ``TopEnv::apply_timing`` alone does not require the writes, because the ``_rl16`` tests stand in for them. The ``+tim_<field>`` and ``+random_timing`` settings of the harness do require them.

``tset_directed`` and ``tset_training`` also check that the first read line after an update returns alone, taking the first RD after the last write, or after cycle L + 1 when nothing is written. The next read line must not start before the third cycle after the first line's beat 1 is due, which is the earliest start two cycles after its settle cycle. ``tset_training`` checks the first line after the training window in the same way, from the fall of ``dfi_phymstr_ack``.

.. list-table::
   :header-rows: 1

   * - tests
     - stimulus
   * - ``top_tset_device_selftest``
     - the device model alone against scripted commands around an update: the old tRCD before the load and the new one after it, a running tRFCab that keeps its old end or is restarted at a longer new length, writes out of order, with a wrong value, inside the hold, not needed or outside an update, a refresh between two writes, writes missing when ``BUSY`` falls, RL switched at the ``MR_RL`` write, and for an update without writes the old set before the load, the new set after it, a command inside the hold, a refresh and an ACT decided in the load cycle, and no load before ``BUSY`` falls
   * - ``top_tset_directed``
     - saturating mixed traffic on every channel, a set with every interval shorter and RL 16, WL 10 applied after 3,000 cycles, and the reset set applied again 1,500 cycles later
   * - ``top_tset_random_*``
     - five or eight applies at random points of a mixed run, each of a random legal set with every interval either up to half shorter or up to half longer, tREFIpb 100 tCK shorter to 40 tCK longer, RL up to 4 and WL up to 3 longer and tWR within -4 to +6, and one apply in four of the reset set. The ``_intervals`` tests keep RL, WL and tWR
   * - ``top_tset_training_*``
     - a training window of 300 cycles on channel 3, requested two cycles before the ``APPLY`` write (``before``), right after it while the channels quiesce (``quiesce``) or at the channel's first update write (``writes``), under mixed traffic, with the short set of ``top_tset_directed``
   * - ``top_tset_during_init*``
     - ``APPLY`` written 200 cycles after reset, while every channel initializes, then traffic. The first update write must follow the write of ``MR_REF`` that ends initialization
   * - ``top_tset_writes``
     - seven applies that change RL, WL and tWR alone, in pairs and all three, each followed by an apply of the reset set and by traffic
   * - ``top_tset_no_change``
     - applies of the reset set and of a set that changes intervals only, which write no mode register

With the load taken from the group, every test of the table passes (``make test TESTS='top_tset_*'``), together with ``top_rl_*``, the ``_rl16`` first-line tests, ``top_corner_train*`` and the sweep tests of all six builds.

Restart after a training window
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The tests in ``dv/tests/top/train_restart.cpp`` check that a PHY training window is a restart of the read return. The PHY model takes a new extra read latency when it drops ``dfi_phymstr_req``, while the acknowledge is high and no read is in flight. A test sets the latencies with ``set_training_read_latencies``, and any test can take them from ``+train_read_latency`` (for example ``+train_read_latency=7,0,12``), one per window in turn. Each test raises ``T_RDLAT_MAX`` to 16 plus the longest latency of the run and keeps ``rd_timeout`` at 64 unless its row sets it.

``train_restart`` sends saturating reads (``+traffic=read``) or the mixed traffic of the top-level environment (``+traffic=mixed``, which brings read-modify-write reads in ECC builds) to the selected channels. Training windows of 300 cycles open on all of them at once, 1,500 cycles apart, and channel i ends its windows with the list of ``+latencies`` rotated by i. The test checks the following:

- every read returns the data of the transaction model without the error flag, and ``CHN_IRQ_STATUS.RD_FAULT`` stays clear;
- beat 0 of the first read line after each window reaches the DFI exactly the new latency after its expected cycle, which shows that the stimulus took effect;
- that line returns alone. The next read line's RD may go no earlier than the line's beat 1 plus 3 cycles, which is its settle cycle plus the two cycles in which the bank engine sees ``dp_bke_rd_block`` fall.

``train_restart_fault`` arms a fault on the first read line after the window while the acknowledge is high. Its reads are of distinct lines, so that every flag can be traced to its line. Exactly that line must complete with the error flag, ``RD_FAULT`` must be set, and a further 1,500 cycles of reads must return clean with no new fault.

``latency_change_outside`` changes the PHY latency outside a window. A longer latency is taken in the middle of the stream and a shorter one only while no read is in flight, because the PHY returns lines in issue order. The fault cycle F is the expected beat 0 cycle of the first line with the new latency plus the lower of the two latencies, where a longer latency misses its beat 0 and a shorter one delivers it early. Every line whose RD went from that line up to F + 1, the first cycle of the block, must carry the flag, and no other line may. A second fault would flag a line issued after the first recovery, because reads stay queued through it, so the test takes the flags as evidence of exactly one fault. ``RD_FAULT`` must be set, and a further batch of reads must return clean with no new fault.

.. list-table::
   :header-rows: 1

   * - tests
     - stimulus
   * - ``top_train_restart_0_to_7``, ``_7_to_0``, ``_3_to_12``
     - one window on channel 2 under saturating reads, with the PHY latency changing from the first figure to the second
   * - ``top_train_restart_same``
     - one window with the latency kept at 4 cycles
   * - ``top_train_restart_mixed_0_to_7``, ``_mixed_12_to_3``
     - one window on channel 2 under mixed traffic, with the latency changing from 0 to 7 and from 12 to 3
   * - ``top_train_restart_windows``
     - six windows on channel 2, the latency going 7, 0, 12, 3, 7 and 0
   * - ``top_train_restart_all_channels``, ``_all_channels_mixed``
     - four windows on all eight channels at once, under saturating reads and under mixed traffic
   * - ``top_train_restart_mixed_no_ecc``
     - two windows on channels 0 and 7 of the build without ECC
   * - ``top_train_restart_fault_beat0``, ``_beat1``, ``_both``
     - beat 0, beat 1 or both beats of the first line after the window lost, with the latency changing from 0 to 5
   * - ``top_train_restart_fault_both_window0``
     - both beats lost at ``rd_timeout`` 0, with no latency change
   * - ``top_train_restart_fault_stray``, ``_stray_channels``
     - a stray beat in the cycle before beat 0 of the first line, inside its acceptance window. The latency changes from 0 to 5 on channel 2, and from 9 to 1 on channels 0, 1, 4 and 5
   * - ``top_latency_change_outside_0_to_7``, ``_7_to_0``, ``_3_to_12``
     - the latency changed outside a window from 0 to 7 and from 7 to 0 on channel 2, and from 3 to 12 on channels 2 and 3
   * - ``top_stress_training_latency``
     - the random traffic of ``top_stress_training``, with backpressure on all eight channels, and every window ending with the next latency of 7, 0, 12 and 3

Every test of the table passes (``make test TESTS='top_train_*,top_latency_*,top_stress_training*'``). A beat 0 that is missing when due is taken as a fault in the next cycle, so ``top_latency_change_outside_0_to_7`` expects the lines started up to two cycles after the due cycle to be flagged.

Transaction queues at the top level
-----------------------------------

The queue cases of ``dv/tests/top/queue_cases.cpp`` run on channel 0 and check data against the transaction model and the device contents at the end.

``top_queue_scrub_meets_miss`` offers a row miss, a read or a write, around the cycle in which a patrol-scrub read is admitted to the same bank, at 16 offsets from one interval after the patrol read of column 1 of a row. ``page_idle_close`` is 255, so the patrol read of column 2 hits the row that the read of column 0 opened. The guard must keep the miss out of the bank queue that holds the patrol line. The DFI timing of the miss's PRE and ACT cannot show this, because tRTP and tRP after the patrol line's last RD (19 tCK) outlast the grant and push of a miss that waits for the empty bank queue. The auto-precharge rule of the bank engine does show it. A miss that is still ready in the queues in the cycle after the patrol line starts sets ``txq_bke_pend_miss``, so the patrol line must end in ``COL_RDA`` wherever the implied precharge meets tRAS and tRC - tRP. A miss pushed behind the patrol line leaves the pending bits clear and is served by an explicit PRE. The test applies this to every meeting in which the miss was ready at least one cycle before that decision (three cycles after a read's handshake, two after a write's second data beat), the miss's ACT came after the patrol RD and no refresh of the bank fell in between. Of its 96 trials, 6 qualify at seed 1, and the test fails when fewer than four do. The last third of the trials also reads the scrubbed line behind the miss and checks data only.

The narrow-signature tests run the build ``narrow_sig`` (``ROW_SIG_W`` = 1), where the signature is bit 0 of the row, and take the width from the testbench. A push refused for a false hit is not visible at the ports or in the registers, so each test computes the signature of its requests, counts the cases in which the specification predicts a refused push and fails unless cases with and without one both ran.

.. list-table::
   :header-rows: 1

   * - test
     - predicted refused push
     - cases with one, of all (seed)
   * - ``top_queue_sig_collision_narrow_sig``
     - Y after X, where rows X and Y share a signature. Y's false hit comes from the push of X, and every pattern must show exactly two ACTs, X then Y.
     - 12 of 35 (1)
   * - ``top_queue_dr16_cancel_narrow_sig``, pinned part
     - W, where rows B and A share a signature. The push of A, which goes first because reads are granted first, gives W its false hit.
     - 8 of 24 (1)
   * - ``top_queue_dr16_cancel_narrow_sig``, sweep part
     - as above, where W is decided before the push of A, which depends on the delay
     - at most 64 of 192 (1)

The random part of the collision test counts the requests that follow another row of the same signature in their bank (749 of 3,000 at seed 1, 508 of 2,000 in ``top_sweep_queue_sig_collision_narrow_sig``). ``top_queue_rand_mixed_four_rows_narrow_sig`` runs ``rand_mixed`` over rows 0 to 3, two pairs with a shared signature, and checks data only. ``top_sweep_rand_mixed_two_rows_narrow_sig`` uses rows 0 and 1, which never share a signature at this width. In the default build the same tests (``top_queue_guard_pattern``, ``top_queue_dr16_sequence``) use rows 40 to 43, whose 2-bit signatures all differ, so they predict no refused push.

The case ``false_hit_empty`` of the ``txq_*`` unit runs sends lines of rows 0xBB9, 0xBBB and 0xBBF, where the last two share a 2-bit signature, to one idle bank. The reads are offered in consecutive cycles and the writes are queued behind a stop. The push of 0xBBB gives the queued 0xBBF a false hit while the bank queue is empty. The case fails unless the rows reach the bank in three runs, 0xBB9, 0xBBB and 0xBBF, with each line pushed once and one grant cancelled.

False hits at the guard
~~~~~~~~~~~~~~~~~~~~~~~

The guard tests of ``dv/tests/top/guard_cases.cpp`` take the row commands and line starts of one bank from the DFI and place each line under the ACT that opened its row. They run with ``REF_EN`` at 0. When every line of a row was queued before the row's first line started, the guard must serve them all under one ACT of that row. A predicted hit of another row with the same signature is cancelled at its grant and then waits as a miss, and the miss rule keeps it out while a hit to the open row is ready (Eligibility and admission, Scan and grant and Wait bound in ``interface.rst``). Each test also compares the ACT count of the bank with the FR-FCFS model of ``dv/model/frfcfs.cpp``, given the reads at the cycles they were accepted. The rows lie outside the initialization fill, so read data is not compared.

.. list-table::
   :header-rows: 1

   * - test
     - traffic
     - checks
   * - ``top_guard_false_hit_directed``
     - after one read to bank 0, seven reads to the closed bank 7 of each channel in consecutive cycles, as (row, column): (0xBB9, 0), (0xBB9, 1), (0xBBB, 1), (0xBBF, 2), (0xBBB, 0), (0xBBB, 2), (0xBBB, 3). Rows 0xBBB and 0xBBF share their 2-bit signature.
     - rows 0xBB9, 0xBBB and 0xBBF opened once each and in that order, the four lines of 0xBBB under its ACT, and three ACTs, as the FR-FCFS model gives
   * - ``top_guard_false_hit_stream``
     - 256 runs to one bank of each channel, each sent as the run's first line, a miss to the same bank and the run's three other lines, with ``RFM_EN`` at 0 and ``AGE_MAX`` at 1023. All rows have the same low ``ROW_SIG_W`` bits, and a miss differs from the run rows in the next bit. A run is sent whole once the miss of the run two before it has started.
     - one ACT for each run and each miss, and as many ACTs as the FR-FCFS model gives. The test also fails when a run was not queued whole before its first line started or a read took ``AGE_MAX`` cycles or more, because one ACT a run is promised only when neither happens.
   * - ``top_guard_false_hit_stream_narrow_sig``
     - the same in build ``narrow_sig`` at seed 2, where a miss shares only bit 0 of its row with the run rows
     - as above

``+runs`` sets the number of runs and ``+lag`` the number of runs sent past the last miss that has started (2 by default).

Planted faults of two top-level tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The two faults below are deliberate test bugs. Each was applied to a copy of the tree, never to the design, and run against the tests named, first with every assertion on and then with the assertions that fired removed from the copy, so that the test's own checks were seen to catch the fault. The unchanged copy passed all three tests.

.. list-table::
   :header-rows: 1

   * - file
     - old text
     - new text
     - test
     - result
   * - ``rtl/lbn_read_capture.sv``
     - ``assign dp_bke_rd_block = !running || probe_block || (!issued_in_ready && !issued_empty);``
     - ``assign dp_bke_rd_block = !running || (!issued_in_ready && !issued_empty);``
     - ``top_first_line_scrub``, ``top_first_line_scrub_window0``
     - fail on ``blocked_start_a`` and ``probe_alone_a``, and without them on the test's own check that the line behind the patrol read started while a patrol beat could still arrive
   * - ``rtl/lbn_txq_core.sv``
     - ``assign push_bank_empty = |(granted_bank & bke_txq_bank_empty);``
     - ``assign push_bank_empty = |granted_bank;``
     - ``top_queue_scrub_meets_miss``
     - fail on ``miss_push_empty_a``, and without it on the test's own check that the patrol line ended in a plain RD followed by a PRE while the miss waited

Read-write turnaround at the top level
--------------------------------------

The bank engine starts the line of the oldest ready head. A read head is not ready until tWTR after the last write line, and a write head not until the read-to-write turnaround after the last read line, so a stream of one direction to seven banks can hold a head of the other direction on the eighth bank for as long as the stream lasts. ``SCHED_CTRL.TURN_MAX`` limits the lines of one direction that start while an older head of the other direction waits at its open row (see Lines in the channel microarchitecture).

The tests in ``dv/tests/top/turnaround.cpp`` run a stream on banks 0 to 6 of every channel and send a lone request to bank 7 at a gap of 150 to 400 cycles, drawn from the seed and counted from the end of the request before. Each channel places 32 lone requests after 600 cycles of stream. Refresh runs at the default rate, and the slice is always ready. A lone request is therefore the only request of its direction in its channel, and its bank queue is empty when it is pushed.

.. list-table::
   :header-rows: 1

   * - test
     - stream on banks 0 to 6
     - lone request on bank 7
   * - ``top_turn_read_in_writes``
     - full writes, one every two cycles with both beats at the request, each row written whole and the banks in turn
     - a read of a line written with data of its own before the stream, timed from the request handshake to the first data beat
   * - ``top_turn_read_in_writes_random_rows``
     - the same writes, each to a new random row of its bank, so that every write misses
     - as above
   * - ``top_turn_write_in_reads``
     - reads of the filled rows whenever the slice holds a read credit, each row read whole and the banks in turn
     - a full write, timed from the request handshake to its first WR on the DFI
   * - ``top_turn_read_in_writes_limit0``, ``_limit31``
     - as ``top_turn_read_in_writes``, with ``TURN_MAX`` written as 0 and as 31 (``+cfg_turn_max``)
     - as ``top_turn_read_in_writes``

Every lone request must complete within the bound below. A read must return the data written to its line, and every lone write is read back after the stream and must return its data. A stream of whole rows must keep the column bus at least 85 % busy with its own lines from the first lone request to the last, so that the lone requests meet the load they are meant for. ``TURN_MAX`` must read back as written. A lone request still waiting after 20,000 cycles stops the stream of its channel, which then places no further request, and the test fails.

The bound is the wait bound of the transaction queues (see Wait bound in the interface specification) for a request that is alone in its queue and whose bank queue is empty. The head time T is 330 cycles at the default ``TURN_MAX`` of 8 and changes by two cycles with each step of ``TURN_MAX``, which acts as 1 when it is 0. The closed-bank latency counts tRCD once more, although T already holds a row cycle.

.. list-table::
   :header-rows: 1

   * - term
     - lone read (cycles)
     - lone write (cycles)
   * - pipeline from the request handshake to the push
     - 5, the unloaded 3 and 2 for a write in stage 1 that waits for its second beat
     - 4, the unloaded 3 and 1 for the second beat
   * - wait for the grant
     - ``drain_max`` + 1, the writes of one drain granted while the read is eligible
     - ``wq_age_max`` + 2, because reads stay eligible and the write is granted in the drain that its age starts
   * - at the head of the bank queue
     - T
     - T
   * - from the line start
     - tRCD + RL + 10, the unloaded closed-bank latency to the first data beat
     - 1, to the WR on the DFI
   * - total at the reset settings
     - 377 (363 at ``TURN_MAX`` 0, 423 at 31)
     - 849

The tests were first run on a tree in which ``TURN_MAX`` is written and read back but not yet used by the bank engine, and all five failed there. The figures below come from ``scripts/run_tests --jobs 3`` with the Verilator harness on the shared build machine, which took 117 s for the five tests once the harness was built.

.. list-table::
   :header-rows: 1

   * - test
     - requests above the bound
     - longest wait (cycles)
     - bound (cycles)
     - stream share of the column bus
     - simulated cycles, run time
   * - ``top_turn_read_in_writes``
     - 110 of 256
     - 4,648
     - 377
     - 94.7 % to 95.9 %
     - 67,294 in 60 s
   * - ``top_turn_read_in_writes_random_rows``
     - 13 of 256
     - 1,941
     - 377
     - 49.7 % to 50.0 %
     - 22,335 in 16 s
   * - ``top_turn_write_in_reads``
     - 129 of 256
     - 4,366
     - 849
     - 97.0 % to 97.8 %
     - 65,411 in 59 s
   * - ``top_turn_read_in_writes_limit0``
     - 106 of 256
     - 4,389
     - 363
     - 94.2 % to 95.9 %
     - 66,947 in 55 s
   * - ``top_turn_read_in_writes_limit31``
     - 98 of 256
     - 4,395
     - 423
     - 93.2 % to 96.0 %
     - 65,863 in 58 s

Without the limit a lone request waits until refresh management stops the stream. A bank of a stream of whole rows takes one ACT for every four lines, once in 56 cycles, so its activation count reaches ``rfm_ref_decrement`` (80) after about 4,500 cycles, and the urgent refreshes that follow hold the ACTs of the stream banks for long enough to let the lone line start (see Refresh management in the interface specification). With a new row for every write the count rises about twice as fast, and the stream leaves gaps on its own, so fewer reads wait and none waits as long.

With the limit built, the five tests are no longer listed in ``dv/known_fail.list``, and ``turn_bound_a`` and ``oldest_not_held_a`` run in each of them. Their figures with the limit at the reset setting, from ``scripts/run_tests --jobs 4`` with the Verilator harness, are below.

.. list-table::
   :header-rows: 1

   * - test
     - requests above the bound
     - longest wait (cycles)
     - bound (cycles)
     - stream share of the column bus
     - simulated cycles, run time
   * - ``top_turn_read_in_writes``
     - 0 of 256
     - 155
     - 377
     - 85.0 % to 91.7 %
     - 18,868 in 18 s
   * - ``top_turn_read_in_writes_random_rows``
     - 0 of 256
     - 169
     - 377
     - 49.1 % to 50.2 %
     - 18,781 in 17 s
   * - ``top_turn_write_in_reads``
     - 0 of 256
     - 153
     - 849
     - 92.1 % to 94.4 %
     - 18,720 in 19 s
   * - ``top_turn_read_in_writes_limit0``
     - 0 of 256
     - 123
     - 363
     - 86.3 % to 91.8 %
     - 18,818 in 17 s
   * - ``top_turn_read_in_writes_limit31``
     - 0 of 256
     - 215
     - 423
     - 86.3 % to 93.0 %
     - 20,606 in 19 s

Read classes
------------

The read classes are checked in the queue testbench against a model of both scans, in every simulation by assertions of ``lbn_txn_queue_chk`` and ``lbn_txq_core_formal_chk``, in the proof of the queues, and at the top level by the tests below. The rule is the one of Scan and grant in the specification.

The queue testbench (``dv/unit/txq``) draws a class for every request, writes included, and drives ``ing_txq_lookup_write_s1`` high while a write waits for its decision, as the ingress does, with some writes sent to lines of queued reads so that the hold boost acts. ``PRIO_EN`` and ``RUN_MAX`` (0, 1, 15 or a random value) are drawn again in mid-traffic, just after a clock edge, because a change at the edge itself raced the design's flops. Its model keeps the class of every entry, both pointers, the run counter and the flag that a critical read is queued, and it predicts every grant.

.. list-table::
   :header-rows: 1

   * - case
     - stimulus
   * - ``qos_pointers``
     - a critical read at entry 0 and ordinary reads at entries 1 and 2, the critical read sent again to entry 0 after each of its pushes (review row DR43), at limits 1, 4 and 15
   * - ``qos_run``
     - a saturating critical stream with ordinary reads eligible, at each limit
   * - ``qos_hold``
     - a write held by an ordinary read while critical reads are queued, so that the held read is granted by the critical scan
   * - ``qos_stream``
     - a critical stream with sparse ordinary reads
   * - ``qos_random``
     - random classes, settings and writes to queued lines

``make test TESTS='txq_*'`` passes its five rows in both simulators, and seeds 10 to 49 of ``random`` and ``qos_random`` passed as well. On a copy of the tree whose two read scans share one pointer, ``qos_pointers`` never granted entry 2 while entry 1 took 26 grants, at each limit. Four more faults, each a deliberate test bug applied to a copy, were caught: a run limit off by one, a run counter left running with priority off, a hold boost without the queued flag, and ordinary reads granted first. These runs gave the new cover points of ``lbn_txn_queue_chk`` 1,011 (critical over ordinary), 179 (run limit forced), 119 (hold boost), 1,897 and 3,083 (each pointer wrapping) hits, and every line and branch of ``lbn_txq_core.sv``.

``lbn_txn_queue_chk`` keeps its own class of every entry from the insert port, its own queued flag, hold vector, pointers and run count, and asserts the following in every simulation.

.. list-table::
   :header-rows: 1

   * - assertion
     - property
   * - ``no_ordinary_past_critical_a``
     - An ordinary read is granted while a read scanned as critical is eligible only with priority off, at the run limit, or when it holds a write.
   * - ``critical_run_limit_a``
     - While an ordinary read is eligible, no more critical reads are granted in a row than the largest limit (0 counting as 1) set since the run began.
   * - ``critical_pointer_stable_a``, ``ordinary_pointer_stable_a``, ``critical_pointer_a``, ``ordinary_pointer_a``
     - Each pointer moves only on a grant from its own scan, to the granted entry.
   * - ``classless_pick_a``
     - With priority off or no critical read queued, the grant is the pick of one round-robin scan over every eligible read from the ordinary pointer.
   * - ``read_pick_a``
     - Every read grant is the pick that the rule gives.
   * - ``run_count_off_a``, ``run_count_a``
     - The run counter is zero after a cycle with priority off, and it equals the checker's own count.

``lbn_txq_core_formal_chk`` counts the passes of each read by the grants of its own scan, which stay below the queue depth, and bounds the passes by the other class through the run limit. Its cycle bounds of the read wait apply per class as well.

The top-level tests run every channel at once with refresh on. ``dv/tests/top/qos_cases.cpp`` holds the directed tests. Each bound is written in the test beside its derivation from the specification's bounds: the head time T of 330 cycles, 25 cycles of an unloaded read, a grant at most every three cycles for a bank streaming hits and three lines of a bank that may start without having waited for the request. Where every read of a bank goes to one row, the order of RD commands of that bank is the order of the grants, and the tests count the lines started ahead of a request there.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - check
   * - ``top_qos_dr43_pointer``
     - the pointer pattern of DR43 from an empty read queue, the third read ordinary
     - the third read returns within one round, 17 lines and 411 cycles
   * - ``top_qos_dr44_streak``
     - critical hits to row X of bank 3 and one ordinary read of row Y of bank 3 (DR44)
     - the miss starts within ``streak_max`` + 3 lines and 381 cycles
   * - ``top_qos_dr46_writes``
     - every read critical at a saturating rate with writes mixed in (DR46)
     - every write's response and first WR within the wait bound (twice W and three times W plus T), data checked
   * - ``top_qos_run_limit0``, ``_limit4``, ``_limit15``, ``_limit4_long``
     - a saturating critical stream to one bank with sparse ordinary reads, at ``RUN_MAX`` 0, 4 and 15 (768 ordinary reads in the long run)
     - each ordinary read within ``RUN_MAX`` + 3 lines (0 counting as 1) and its cycle bound
   * - ``top_qos_war_hold``
     - an ordinary read of line L, then a write to L, under a saturating critical stream
     - the write's response within one round of the held write's reads (431 cycles, 34 lines), the request behind the write measured as well
   * - ``top_qos_toggle``
     - ``QOS_CTRL`` written 23 times under mixed traffic with critical reads, every ``RUN_MAX`` value
     - every request completes with its data
   * - ``top_qos_core_reset``, ``top_qos_apb_reset``
     - a core reset (twice) and an APB reset (three times) in mid-traffic with critical reads queued, an access in the first cycle after each
     - the upstream port closed during the core reset, a register access in the first cycle after each reset answered, ``QOS_CTRL`` at its reset value after the core reset and unchanged by the APB reset, and the traffic after each reset completing with its data

The class at the line start has top-level tests of its own in ``dv/tests/top/qos_pick.cpp`` and ``dv/tests/top/qos_control.cpp``, every channel at once with refresh on. Each ``qos_pick`` test sends one read per channel before it measures, because the first read after initialization returns alone, and keeps its own refresh-debt count from the refresh ticks against the postpone limit. It counts the lines that start while a read waits at its open row and the idle gaps between them, and checks them against the bound of Line start with classes in the specification: one line of each other bank, a second line of each urgent bank, one line in the first waiting cycle, and gaps of at most 10 cycles (two cycles plus the longest of the write-to-read turnaround of 8 and tRCD of 8). An ordinary read adds the run limit of critical lines for itself, and the wait bound of the writes takes :math:`T = T_0 + \max(16 L, 56)`.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - check and worst figure
   * - ``top_qos_dr49_turn8``, ``top_qos_dr49_turn16``
     - a steady stream of critical row hits to banks 0 and 1 and write hits to one row of each of banks 2 to 7, at the 4X refresh rate with no pull-in, so every bank postpones until it is urgent (review row DR49)
     - every bank's debt within the postpone limit (longest time at the limit 190 of 436 cycles), each critical read within its line bound (9 and 10 lines against 10 and 22, 36 cycles), every write within the wait bound (985 and 1,292 cycles)
   * - ``top_qos_dr50_turn{0,1,8}_run{4,15}``
     - 60 rounds per channel of an ordinary read O, a write W and critical reads C1 and C2 sent in that order to the open rows of four banks while whole-row writes stream to the other four (DR50), at ``TURN_MAX`` 0, 1 and 8 and ``RUN_MAX`` 4 and 15
     - every request completes, reads within their line and cycle bounds (waits of 26 to 32 cycles, 7 to 9 lines), writes within the wait bound (128 to 135 cycles)
   * - ``top_qos_pick_read_in_writes``
     - a lone critical read to a closed row of bank 7 while whole-row writes stream to banks 0 to 6 at the column-bus rate
     - latency 139 cycles (bound 291), wait from the ACT 31 cycles (bound 90), 8 lines
   * - ``top_qos_pick_ordinary_run0``, ``_run4``, ``_run15``
     - a lone ordinary read to bank 7 under saturating critical row hits to banks 0 to 6, at ``RUN_MAX`` 0, 4 and 15
     - latency 144, 158 and 174 cycles (bounds 354, 597 and 1,488), at most 7, 7 and 18 lines in a wait (bounds 9, 12 and 23)
   * - ``top_qos_pick_schedule_off``
     - one particle-like trace run with priority off and 25 % critical reads, and again with priority on and no critical read
     - the same digest of every DFI command and read beat with its cycle
   * - ``top_qos_pick_schedule_differs``, ``top_qos_pick_schedule_all_critical``
     - the same trace with priority on and 25 % or all reads critical
     - a digest that differs from the run without critical reads, so the comparison above can fail
   * - ``top_qos_pick_toggle``
     - ``QOS_CTRL`` written 107 times under a mix with critical reads and writes, both values of ``PRIO_EN`` and 16 values of ``RUN_MAX``
     - every request completes with the reference data, reads within the bound at run limit 15 (longest 827 cycles), writes answered within 321 cycles
   * - ``top_qos_pick_core_reset``, ``top_qos_pick_apb_reset``
     - three core resets and four APB resets, each alone, while critical reads wait at their open rows under a write-heavy mix, an access in the first cycle after each
     - the traffic after each reset completes with its data, and the access after each reset is answered

On a copy of the tree with the rejected first plan of DR49 (older write heads held too, no urgent exemption), both ``top_qos_dr49_*`` tests failed on a bank's refresh debt (9 owed, 437 cycles after the limit) and ``top_qos_dr50_turn1_run4`` hung. With the rejected first plan of DR50 (the class order over held heads as well), ``top_qos_dr50_turn0_run4`` and ``top_qos_dr50_turn1_run4`` hung. Without the class hold, ``top_qos_pick_read_in_writes`` and ``top_qos_dr49_turn8`` failed on the line count (13 to 15 lines against 8), and with a run limit that is never reached an ordinary read of ``top_qos_pick_ordinary_run4`` waited 10,828 cycles against 550. The scheduler checker was left out of these copies, so that the tests' own checks were seen to fail.

``dv/tests/top/qos_perf.cpp`` measures the targets of the classes on the GUPS and particle traces. A trace request carries a class, and every eighth read is critical (``+share``). On the particle trace each test runs the trace with priority off, lets the channels go quiet, writes ``QOS_CTRL`` and runs the same trace with priority on. On the GUPS trace it sends the streams as ``top_perf_gups`` does and measures a window with priority off, then writes ``QOS_CTRL`` alone and, after two rounds for the reads accepted before the write to complete, a window with priority on, so that the channels are never idle. The latencies of a window are those of the reads accepted in it, and the stream goes on until they have completed. A test fails on any channel whose critical mean exceeds half of the ordinary mean or whose critical 99th percentile exceeds three quarters of the ordinary one, when the mean utilization of the channels with priority on is more than 2 points below priority off, on the GUPS trace also below 60 %, and on the particle trace when a class's count of completed reads differs from the trace. ``top_qos_sweep_*`` run the shares one in 32, 8, 2 and all reads on both traces, on the GUPS trace in a window for each share and priority, and check only that every request completes. The figures are in the README.

Every run of these tests also splits the latency of each read served from DRAM into four shares and prints their means for each channel and class and for all channels together. The harness takes the pushes into the bank queues, the occupancy of each bank queue and the read line starts from inside each channel through the testbench top, and the first RD and the ACTs from the DFI. A read answered from the write buffer has no line of its own and is only counted. The shares of a read add up to its latency.

.. list-table::
   :header-rows: 1

   * - share
     - from
     - to
   * - queue
     - request accepted
     - push into its bank queue
   * - bank
     - push
     - the cycle in which it becomes the head of its bank queue
   * - head
     - head
     - its first RD on the DFI
   * - return
     - first RD
     - first read beat upstream

The queue share also gives the cycles in which the read's bank queue held lines, and of those the cycles in which it was full, because a row miss is only pushed into an empty bank queue. Of the cycles with an empty bank queue it gives those in which a write or another read was pushed. The head share gives the cycles after the last ACT of its bank and the fraction of reads whose row was opened while they were the head. The breakdown fails the test when the occupancy of a bank queue cannot follow from the pushes seen with at most one pop or maintenance admission a cycle, or when a read line starts in any cycle other than the one after its own pop from the head, or without a first RD of its bank on the DFI in that cycle.

The random tests draw the class of each request from a generator of its own (``+critical_percent``), which draws nothing at 0 %, so the earlier random runs keep their exact stimulus. ``top_rand_mixed_classes*`` and ``top_rand_mixed_all_critical*`` run 25 % and 100 % critical requests with ``+random_ctrl``, which now also draws ``qos_en`` and ``qos_run_max``, in each of the five builds. Three rows compare the command schedule of two runs of one test: ``rand_mixed`` prints a hash of every DFI command and read beat with its cycle, and ``+schedule_same_as`` fails a run whose hash differs from the saved one. Classes with priority off (``top_rand_mixed_classes_prio_off_schedule``), the class bit on writes alone (``top_rand_mixed_critical_writes_schedule``) and every read critical with priority off (``top_rand_mixed_all_critical_schedule``) each give the schedule of the same run without classes and with priority on, and 25 % classes with priority on gave another. Until the class reached the line start, ``top_rand_mixed_all_critical_schedule`` ran its critical reads with priority on, because a read queue in which every read is critical grants as one without classes. The line start now holds younger write heads for waiting critical reads, so that run differs by design, and the row compares the priority-off run instead. The harness counts the cover points ``critical_read``, ``critical_write`` and ``both_classes_outstanding``.

Frequency switches
------------------

Clock and clock source
~~~~~~~~~~~~~~~~~~~~~~

The harness generates ``clk`` in femtoseconds. Each code of the clock source has a period rounded up to an even number of femtoseconds, so that a DRAM clock is a whole number of them. Codes 4 and above have no clock.

.. list-table::
   :header-rows: 1

   * - code
     - ``clk``
     - period (fs)
   * - 0
     - 450 MHz
     - 2,222,224
   * - 1
     - 225 MHz
     - 4,444,446
   * - 2
     - 300 MHz
     - 3,333,334
   * - 3
     - 375 MHz
     - 2,666,668

A change holds ``clk`` low after its next falling edge for the longer half period of the two codes plus the stop time of the source, and then runs at the new period, while ``pclk`` keeps running. The harness logs every change with its cycle, time, codes and stop, and gives the start and DRAM clock of every cycle to the PHY and device models. The device model reports a stop or a change of the period outside reset and self-refresh (rule ``clock``). It also checks every interval in real time against the reference part (the rules ending in ``_ns``), the mode-register latencies against the part at the clock in force, and the refresh deadline in real time (``refresh_deadline_ns``), so a set too short for the clock in force is found even where its counts in DRAM clocks are legal.

The clock-source model (``dv/model/clock_source.*``) serves the four-phase handshake. It takes a request that it sees with ``clk_ack`` low, stops the clock, sets ``clk_freq`` a quarter period into the new clock and raises ``clk_ack`` later still. A request for the code in force is acknowledged without a change. It lowers ``clk_ack`` after it has seen ``clk_req`` low, and it finishes a change that it has taken even when a core reset lowers ``clk_req`` first. Its outputs change between edges of ``clk``, and a change that would fall on an edge is moved one femtosecond later. It reports a group that raises ``clk_req`` before it can have seen ``clk_ack`` low for three cycles or within 32 cycles of a core reset, changes ``clk_req_freq`` while ``clk_req`` is high, or lowers ``clk_req`` before the acknowledge without a core reset.

.. list-table::
   :header-rows: 1

   * - knob
     - plusarg
     - default
   * - cycles until the source sees a change of ``clk_req`` (1 to 32)
     - ``+clk_reaction``
     - 1
   * - cycles from taking a request to stopping the clock
     - ``+clk_take_delay``
     - 1
   * - stop beyond the longer half period
     - ``+clk_stop_ns``
     - 20 ns
   * - cycles at the new clock from ``clk_freq`` to ``clk_ack``
     - ``+clk_ack_delay``
     - 2
   * - cycles from seeing ``clk_req`` low to ``clk_ack`` low
     - ``+clk_release_delay``
     - 1
   * - offset of each output change after a rising edge
     - ``+clk_phase_fs``
     - a quarter period
   * - protocol checks
     - ``+clk_check=0`` turns them off
     - on

PHY frequency handshake
~~~~~~~~~~~~~~~~~~~~~~~

The PHY model (``dv/model/phy.*``) answers both handshakes on ``dfi_init_start``. With r the first cycle with ``dfi_init_start`` high after initialization, a PHY set to accept lowers ``dfi_init_complete`` in cycle r + n, with n from ``+phy_accept_delay`` (4 by default). One set to time out does so in the cycle r + n given by ``+phy_timeout``, one set to refuse never does, and one set to accept at the refusal does so in the cycle after ``dfi_frequency`` has returned to the old code. A PHY that has accepted locks for the code that ``dfi_frequency`` shows when ``dfi_init_start`` falls, and raises ``dfi_init_complete`` ``+phy_lock_time`` cycles (24 by default) after the first cycle with ``dfi_init_start`` low. ``+phy_refuse`` and ``+phy_accept_at_refusal`` take channel masks, and ``+phy_timeout_mask`` selects the channels that time out.

At initialization ``+phy_init`` selects the answer. ``before_fall`` raises ``dfi_init_complete`` ``+phy_init_delay`` cycles (12 by default) after the rise of ``dfi_init_start`` and again the lock time after a clock change, ``after_fall`` raises it only the lock time after the fall, and ``relock_at_fall`` lowers it in the cycle after the fall and raises it again the lock time after the fall. Each handshake is recorded with the cycles of its rise, accept, return of ``dfi_frequency``, clock change, fall and lock, and the code locked.

The PHY model reports these under the rules ``frequency`` and ``init``:

- a change of ``dfi_frequency`` other than with a rise of ``dfi_init_start``, at a core reset, or once at a refusal, where it must come one cycle before ``dfi_init_start`` falls;
- a clock change outside a handshake that the PHY has accepted and outside initialization, or in a cycle with ``dfi_init_start`` low;
- ``dfi_init_start`` raised again before the PHY has locked, and a lock for a code other than the clock's;
- a command while ``dfi_init_complete`` is low, while ``dfi_init_start`` is high after initialization, or with ``dfi_frequency`` other than the clock's code;
- ``dfi_reset_n`` released before ``dfi_init_start`` fell, or less than 451 cycles after the first ``dfi_init_complete`` that step 1 of initialization may take.

Apply record and switch tracker
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The switch tracker (``dv/harness/switch_tracker.*``) follows every apply at the boundary between the group and the channels, whoever wrote ``TSET_CTRL``. The testbench top brings ``grp_chn_tset_req``, ``chn_grp_tset_ack`` and ``grp_chn_tset_load`` out by hierarchical references. The tracker keeps the codes of both sets and the active code from the APB writes that the group accepted, and records the first cycle of each step: the rise of the request, the first and the last acknowledge, the rise of ``dfi_init_start``, every PHY accepting, the load, the rise of ``clk_req`` and ``clk_ack``, the fall of ``clk_req`` and ``dfi_init_start``, every PHY locked, the fall of the request and every acknowledge low. Tests use the step it reports to act inside a given step.

``Harness::switch_timing_set`` writes the inactive set, its ``TIM8`` only where the code differs, and ``TSET_CTRL``, and then reads ``TSET_STATUS`` until ``BUSY`` is low with ``ACTIVE`` naming the new set or ``REFUSED`` set. The device and PHY models take the new set at the load as under Timing-set updates. The apply record holds the codes before and after, whether the apply was a switch, refused or late, the cycles of the write, the load and the end, the tracker's steps, each device's update record, and the apply-to-done time from the start of the ``APPLY`` write to the end of the read that saw ``BUSY`` low. The harness reports a refused update, a load in a refused switch, a completed apply without a load, a clock change in an update or a refused switch, and a code other than the new one in force after a switch.

The frequency tests check each apply through ``FreqBench`` (``dv/tests/top/freq_env.h``). A completed switch must show its steps in order with the registers between them, ``clk_req`` and ``dfi_init_start`` falling together and the accept no later than ``ACCEPT_MAX`` cycles after the rise, the new code and period in force, ``dfi_frequency`` at the new code, the expected ``TSET_STATUS`` fields, the update writes of ``TopEnv::check_apply``, and, where the test gives one, an apply-to-done time within ``switch_bound``. That bound is summed step by step from the two sets and the model knobs, each step at its worst. A refused switch must leave the old set and clock, hold ``dfi_init_start`` high for ``ACCEPT_MAX`` + 1 to ``ACCEPT_MAX`` + 3 cycles, return ``dfi_frequency``, write no mode register, and set ``REFUSED`` and its interrupt. Every ``dfi_frequency`` must be equal in every cycle and ``clk_req_freq`` stable while ``clk_req`` is high. The switch tests under traffic (``down_up``, ``refuse``, ``lock_late`` and ``random``) also check that the first read line after each apply returns alone.

Tests
~~~~~

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
   * - ``top_harness_selftest_clock``
     - the clock generator and the source against a stand-in group with the core in reset: the four periods, a change to code 1 and its stop, every PHY low in the first cycle at the new clock and locked ``lock_time`` later, a request for the code in force, an early fall of ``clk_req`` with and without a core reset, ``clk_req`` raised 31 and 32 cycles after a core reset, while ``clk_ack`` is high, and four and five cycles after ``clk_ack`` fell, reactions of 32 and 33 cycles, and ``clk_req_freq`` changed while ``clk_req`` is high. Each broken rule must be reported once and each legal case not at all
   * - ``top_harness_selftest_apply``
     - a timing-set update through the harness, with its steps in order, the request falling one cycle after the load, no switch step, no clock change and no ``TIM8`` write
   * - ``top_harness_selftest_accept``
     - ``ACCEPT_MAX`` of 40, with the PHY of ch3 first low in cycle r + 40, which must switch, that of ch5 first low in cycle r + 41, which must be refused, and that of ch6 accepting in the cycle of the refusal, which must relock at the old code ``lock_time`` after the fall before ``grp_chn_tset_req`` falls
   * - ``top_harness_selftest_init_after``, ``_init_relock``
     - the harness self-test with PHYs that complete initialization only after the fall of ``dfi_init_start``, or relock at the fall with a lock time of 40 cycles
   * - ``top_device_selftest``
     - besides the cases of release 1.0, scripted switches through self-refresh into set B at half the clock and back, with and without a stop of 1 µs, refresh rounds at set B after a switch, and a clock change in reset, all clean. A switch up that keeps set B's tRCD, RL, WL or tWR must be reported (``tRCD_RD_ns``, ``read_latency``, ``write_latency``, ``write_recovery``), as must set A's refresh interval after a switch down (``refresh_deadline_ns``) and a clock change while active or a stop in power-down (``clock``)
   * - ``top_freq_switch_down_up``
     - mixed traffic on every channel, a switch to set B and one back to set A
   * - ``top_freq_switch_temp4x_postpone``
     - row hits on every bank at ``TEMP_RATE_4X`` with pull-in off, until every bank is refreshed only at the postpone limit, then a switch down and one back up, with the refresh deadlines checked in real time across both clocks and no debt above the limit
   * - ``top_freq_switch_close_applies``
     - nine applies under saturating traffic, switches and updates in turn, each started as soon as the one before has ended, with at least one switch and one update whose request comes less than tREFIpb after the acknowledges of the one before fell (``pclk`` of 1 ns)
   * - ``top_freq_switch_refuse``
     - a switch refused by the PHY of each channel in turn, with traffic on the old set after each, then ``ACCEPT_MAX`` of 40 with the PHY of ch3 first low in cycle r + 40, which must switch, and that of ch5 first low in cycle r + 41, which must be refused
   * - ``top_freq_switch_lock_late``
     - the PHY of ch6 locking 500 cycles after the fall with ``LOCK_MAX`` of 120. ``LOCK_LATE`` and its interrupt must come within four cycles of ``LOCK_MAX`` while ``BUSY`` stays high, no channel may leave self-refresh before every PHY is locked, and the next switch in time must clear ``LOCK_LATE``
   * - ``top_freq_switch_core_reset_early``, ``_late``
     - a core reset in each of the first five steps of a switch to set B, and in each of the last five, under traffic and with an APB access from the first cycle after it. Initialization must run at set A's clock after the group's own clock handshake. The reset in the clock step falls while the source has taken the change and not yet acknowledged it
   * - ``top_freq_switch_apb_reset``
     - an APB reset in successive ``pclk`` cycles of the ``TSET_CTRL`` write that starts a switch, then in each step of a running switch. ``SELECT`` and the apply must take effect together or not at all, and a switch that started must complete
   * - ``top_freq_switch_active_freq``
     - the reset values of the new fields, writes to ``FREQ`` and to the timing of the active set refused, an apply of the active set and one of the inactive set with the active code as updates, and every write to a set, ``FREQ_CTRL`` or ``TSET_CTRL`` refused while a switch runs
   * - ``top_freq_switch_training``, ``_power_request``
     - a training request, or a self-refresh request on the power-state port, at each step of a switch. Training waits until the channel's acknowledge has fallen, ``pwr_state`` and ``pwr_ack`` hold while the switch runs, and the request is served after it. The power case also switches with every channel in self-refresh
   * - ``top_freq_switch_second_apply``
     - ``TSET_CTRL`` writes with ``APPLY`` at every step of a switch (``pclk`` of 1 ns), each answered with PSLVERR and without effect, one aimed at the load cycle
   * - ``top_freq_switch_during_init``
     - an ``APPLY`` while the group runs its clock handshake after reset, and one while every channel initializes after a core reset. The switch waits and runs once initialization has ended at set A's clock
   * - ``top_freq_switch_random_1``, ``_2``
     - eight applies at random points of a mixed run, between the four codes: updates, switches, one refused by a PHY in about one switch in five, and a late PHY in about one in five, with the PHY and source knobs drawn for each. The second run adds 40 % backpressure and ``+gap_max=1``
   * - ``top_freq_switch_perf``
     - a switch from set A to set B and back on idle channels, and the streaming trace at set B. It prints the apply-to-done times against their bounds and the read utilization at set B

The unit testbench ``dv/unit/tset_switch`` runs ``lbn_maint`` with a stand-in for the bank engine and the scheduler that is idle except for refresh and the maintenance commands. A model of the debt written from this specification follows every tick and refresh. In every cycle it checks that nothing but SRX is presented in self-refresh, that no mode-register write comes in self-refresh, before the REFab after it or without the hold, the state report, that no tick falls in self-refresh and that SRE follows a quiet cycle. For each switch it checks that the acknowledge rises in the cycle after SRE is on the DFI, that SRX is presented at the later of the cycle after the request falls and floor(tXS / 2) + 3 cycles after the load (or after SRE when nothing was loaded), that the REFab and then the writes of the registers that differ follow, that the acknowledge falls in the cycle after the last write or within three cycles of the REFab, and that a tick falls in the cycle after SRX is on the DFI and the next one an interval later.

.. list-table::
   :header-rows: 1

   * - case
     - stimulus
   * - ``clock``
     - three initializations with ``grp_chn_clk_ready`` raised 50 to 400 cycles after reset, one with the PHY completing after that. ``dfi_init_start`` must fall in the cycle after, step 1 takes ``dfi_init_complete`` only from the second cycle after the fall, the device reset is released 451 cycles later, and the clock input is ignored once initialization has ended
   * - ``switch``
     - a load to set B in self-refresh with training and power-state requests ignored while the acknowledge is high, and a switch back to set A, each round followed by a held self-refresh request that must be served after the switch
   * - ``partial``
     - loads that change one latency or none, with random tXS and tREFIpb
   * - ``refused``
     - the request falling without a load, with the old set kept
   * - ``low_power``
     - a switch that finds the channel in power-down, and one that finds it in self-refresh
   * - ``debt``
     - debt built up with refresh held off, paid before SRE, with a training request going first

``tset_switch_verilator`` runs every case with seed 1, ``tset_switch_random_verilator`` six rounds of ``switch`` with seed 7, and ``tset_switch_fourstate`` every case in the four-state simulator.

Proof of the apply sequencer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/formal/grp_tset`` proves ``lbn_grp_tset`` alone with its synchronizers (see Apply sequencer under Formal proofs).

Model of the handshakes
~~~~~~~~~~~~~~~~~~~~~~~

``model/lbn_freq_switch.m`` is the Murphi model of the handshakes described under Model checking of the frequency switch in the specification. ``make model`` builds it with rumur on two threads, compiles the verifier and runs it with a limit of 300 s (``MODEL_SECONDS``), like the two ordering models. It passes when the verifier reports no error and exits with status zero. ``scripts/model_variants`` then runs each row of ``model/lbn_freq_switch.variants``, ``MODEL_JOBS`` at a time. A row sets one constant to the value that restores an earlier rule or drops an assumption, and the verifier must then report the row's error with a trace that shows the row's rules in order. The model is run outside CI.

.. list-table::
   :header-rows: 1

   * - run
     - states
     - result
     - time
   * - ``lbn_freq_switch``
     - 362,846
     - no error
     - 11 s
   * - the ten variants
     - 1,163 to 419,909
     - each reports its listed error with its rules in order
     - 0 to 8 s each

Results
~~~~~~~

.. list-table::
   :header-rows: 1

   * - tests
     - result
   * - ``make test TESTS='top_freq_*'``
     - 15 of 16 pass in ``.ci/run`` on this tree. ``top_freq_switch_temp4x_postpone`` fails and is listed in ``doc/known_issues.rst`` with its reason
   * - ``top_harness_selftest_*``, ``top_device_selftest``
     - all passed in the same run
   * - ``tset_switch_*``
     - all three passed in the same run

Formal proofs
-------------

The queue logic of the transaction queues (``lbn_txq_core`` with ``lbn_txq_entries`` and ``lbn_txq_scan``) is proved with SymbiYosys at four read entries, four write entries and two banks. The proof wrapper ``dv/formal/txq/lbn_txq_formal.sv`` instantiates the core with the sizes below and drives every input freely within the environment rules. The wrapper keeps shadow state for each entry as the ingress inserted it (address, payload, dependency, fill and full-mask state) and a small model of the bank engine that counts each bank queue and keeps the tail rows. Every property is an immediate assertion in the wrapper and is written again as a concurrent assertion for simulation.

.. list-table::
   :header-rows: 1

   * - parameter
     - value
   * - ``RQ_DEPTH``, ``WQ_DEPTH``
     - 4, 4
   * - ``NUM_BANKS``
     - 2
   * - ``ROW_W``, ``COL_W``
     - 2, 1
   * - ``PAYLOAD_W``
     - 2, in flops (``PAYLOAD_MACRO`` = 0)
   * - bank queue depth of the model
     - 2

Two row bits are enough to give every bank a hit and a miss against its tail row. Uninitialized flops start at any value, which stands for the four-state start of the design.

Environment
~~~~~~~~~~~

The inputs follow the ingress and bank-engine contracts of the channel microarchitecture. The settings, the lookup address, ``bke_txq_bank_block`` and ``mnt_txq_stop`` are free in every cycle, and so is ``rst_n`` after the first cycle, which is always in reset.

.. list-table::
   :header-rows: 1

   * - input
     - rule
   * - read insert
     - only while ``txq_ing_rd_space`` is set
   * - write insert
     - only into a write entry that is free (never inserted, or pushed in an earlier cycle)
   * - ``ing_txq_ins_dep_*``
     - names an occupied write entry
   * - ``ing_txq_fill_set_*``
     - names an occupied write entry that is not being pushed in that cycle
   * - ``ing_txq_fill_done_*``
     - names a write entry whose fill is outstanding since its insert or its last fill set
   * - ``bke_txq_bank_empty``, ``bke_txq_bank_full``
     - from the model, empty at zero entries and full at two
   * - bank queue pop
     - free, from a non-empty bank queue only
   * - ``bke_txq_tail_clear``
     - free, only while the model's bank queue is empty

The model counts the pushes of the queues only. A maintenance admission (``mnt_bke_adm``) can enter an empty bank queue in the cycle in which a miss to that bank is granted, and the miss is then pushed behind it. That case is outside the proof.

Properties
~~~~~~~~~~

The wrapper assertion names are listed with their counterparts in simulation. Names in ``lbn_txn_queue_chk`` are the existing checker's, and all others are in ``rtl/chk/lbn_txq_core_formal_chk.sv``, which is bound to ``lbn_txq_core``.

.. list-table::
   :header-rows: 1

   * - property
     - wrapper assertions
     - simulation assertions
   * - An entry is valid exactly while it is inserted and not yet pushed, and the counts match.
     - ``*_valid_owned_a``, ``*_count_a``
     - ``*_valid_tracks_inserts_a``, ``*_count_a`` (``lbn_txn_queue_chk``)
   * - A read is inserted into a free entry.
     - ``read_insert_free_a``
     - ``read_insert_free_a``
   * - Every push is of an occupied entry, one entry per push, and frees it.
     - ``*_push_owned_a``, ``grant_register_a``, ``rd_free_a``
     - ``*_push_once_a`` (``lbn_txn_queue_chk``), ``grant_register_a``, ``rd_free_a``
   * - A push carries the row, bank and column inserted, a read its payload, and a write its own index and the full-mask bit of its fills.
     - ``read_push_*_a``, ``write_push_*_a``
     - ``read_push_fields_a``, ``write_push_fields_a``
   * - The line compare matches exactly the occupied entries with the lookup address, the one being pushed included, and for writes only the newest for the line. The granted flag is set exactly when the matching write is in its push cycle.
     - ``read_match_a``, ``write_match_a``, ``write_match_granted_a``
     - ``read_match_a``, ``write_match_a``, ``write_match_granted_a``
   * - No entry is pushed before the write it depends on, and no write before its fill is done.
     - ``*_push_dep_a``, ``write_push_filled_a``
     - ``*_push_dep_a``, ``write_push_filled_a``
   * - The dependency and fill-pending bits of an entry equal the shadow, so no entry is held by a stale bit.
     - ``*_dep_exact_a``, ``write_fill_exact_a``
     - ``*_dep_exact_a``, ``write_fill_exact_a``
   * - At most one entry is granted per cycle, only an eligible one, never one being pushed, and none while stopped.
     - ``one_grant_a``, ``*_grant_eligible_a``, ``*_grant_not_pushing_a``, ``stop_a``
     - ``one_grant_a``, ``*_grant_eligible_a`` (``lbn_txn_queue_chk``), ``*_grant_not_pushing_a``, ``stop_a``
   * - A grant goes to a bank that is not full, was not blocked in the previous cycle and was not granted in the previous cycle, so a bank queue never holds more than two entries.
     - ``*_grant_bank_a``, ``bank_count_a``
     - ``*_grant_bank_a``, ``*_not_regranted_bank_a``, ``*_grant_not_full_a`` (``lbn_txn_queue_chk``)
   * - Some entry is granted in every cycle without stop in which an entry is eligible.
     - ``work_conserving_a``
     - ``work_conserving_a``
   * - Every row-hit bit equals the compare with its bank's tail row.
     - ``*_hit_a``
     - ``*_hit_current_a`` (``lbn_txn_queue_chk``)
   * - With the guard, a miss is granted only when its bank queue was empty and not pushed in the previous cycle, and a row miss is pushed only into an empty bank queue.
     - ``*_miss_grant_empty_a``, ``miss_push_empty_a``
     - ``*_miss_to_empty_a`` (``lbn_txn_queue_chk``), ``miss_push_empty_a``
   * - With the guard, an entry granted with its hit bit set is pushed only on a row hit, into an empty bank queue as well.
     - ``hit_push_true_a``
     - ``hit_push_true_a`` (``lbn_txn_queue_chk``)
   * - A write that is eligible at every grant of its queue is passed over at most ``DEPTH`` - 1 times.
     - ``write_passes_a``
     - ``write_passes_a``
   * - Every read is scanned in the class that its insert and the hold boost give it, and each read pointer moves only on a grant of its own scan, to the granted entry.
     - ``read_scan_class_a``, ``read_critical_pointer_a``, ``read_ordinary_pointer_a``
     - the same names, and ``critical_pointer_a``, ``ordinary_pointer_a`` (``lbn_txn_queue_chk``)
   * - A read that is eligible at every grant of its own scan is passed over by at most ``DEPTH`` - 1 grants of that scan, and each such pass brings the pointer closer to it.
     - ``read_critical_passes_a``, ``read_ordinary_passes_a``, ``read_*_approach_a``
     - the same names
   * - While an ordinary read is eligible, at most the run limit (0 counting as 1) of critical reads are granted in a row, and while a critical read is eligible at most one ordinary read comes between two critical grants.
     - ``read_run_a``, ``read_ordinary_once_a``, ``read_run_count_a``, ``read_run_limit_a``
     - the same names, and ``critical_run_limit_a`` (``lbn_txn_queue_chk``)
   * - A critical read that is eligible at every read grant is granted within 2 ``DEPTH`` read grants, an ordinary one within ``DEPTH`` (run limit + 1).
     - ``read_critical_grants_a`` (the ordinary count follows from the passes, approach and run properties)
     - ``read_critical_grants_a``, ``read_ordinary_grants_a``
   * - At two banks, an entry of either queue and either read class that stays eligible is granted within two cycles.
     - ``*_wait_a``, ``read_critical_wait_a``, ``read_ordinary_wait_a``
     - ``*_wait_two_banks_a``
   * - With a read eligible, at most ``drain_max`` writes are granted in a row.
     - ``write_run_a``
     - ``write_run_a``
   * - A read that stays eligible is granted within ``RQ_DEPTH`` (``drain_max`` + 1) cycles while no critical read has been queued, a critical read within 2 ``RQ_DEPTH`` (``drain_max`` + 1) and an ordinary read within ``RQ_DEPTH`` (run limit + 1) (``drain_max`` + 1) cycles.
     - follows from the passes, ``work_conserving_a`` and ``write_run_a``
     - ``read_wait_a``, ``read_critical_wait_a``, ``read_ordinary_wait_a``

Progress bounds
~~~~~~~~~~~~~~~

The scan picks the first eligible entry at or above its pointer, wrapping, and moves the pointer past the pick. While an entry is eligible, every other pick of its queue lies between the pointer and the entry, so each one shortens that distance by at least one. The distance starts below the queue depth, so an entry that is eligible at every grant of its queue is granted at the latest on the queue's ``DEPTH``-th grant. This holds at every bank count and every setting.

The cycle bound is counted over cycles without ``mnt_txq_stop``, because a stop holds every grant. In a cycle in which an entry is eligible some entry is granted. If that is another entry of the same bank, the bank is masked in the next cycle and the entry is no longer eligible. If it is an entry of the other bank, that bank is masked in the next cycle, so the next grant goes to the entry's own bank. An entry that stays eligible is therefore granted in its first or second eligible cycle, and N = 2 at two banks. The bound comes from the mask of the bank granted in the previous cycle and does not hold at more banks.

The read classes keep this argument for each read scan. Each scan has its own pointer and searches only the eligible reads of its class, so a read that is eligible at every grant of its own scan is passed at most ``DEPTH`` - 1 times by that scan, and ``read_*_approach_a`` states that each pass brings the pointer closer. The other scan adds at most the run limit of critical grants between two ordinary grants, and at most one ordinary grant between two critical grants, because an ordinary grant clears the run counter and the limit is at least 1. The class inputs, ``ing_txq_lookup_write_s1``, ``qos_en`` and ``qos_run_max`` are free in every cycle, and the full range of the run limit is proved. A read's class counts change from the cycle in which its scanned class changes, which the hold boost can do. On a copy of the tree with one pointer for both read scans, ``read_ordinary_passes_a`` failed after 19 cycles with free inputs and after 21 in the shape of review row DR43, and ``read_ordinary_pointer_a`` after 5. The ordinary read's count of read grants, ``DEPTH`` (run limit + 1), was not decided within 15 minutes, so it is asserted in simulation only, and in the proof it follows from the passes, approach and run properties.

For reads there is a bound at every bank count. While a read is eligible, a write is granted only on a write turn, and each such write raises the drain count, so at most ``drain_max`` writes follow one another before a read is granted. Each read grant is a pass or the grant of the entry itself. A read that stays eligible with fixed settings is granted within N = ``RQ_DEPTH`` (``drain_max`` + 1) cycles, which is 544 cycles at the reset settings. Writes have no such bound at more than two banks, because outside a drain the reads keep priority until the write count reaches ``wq_high_mark`` or the write queue is urgent (see the wait bound of the transaction queues).

Apply sequencer
~~~~~~~~~~~~~~~

The apply sequencer of the group (``lbn_grp_tset`` with its two synchronizers) is proved against free channels, free PHYs and a clock source that keeps the rules of Clock source in the interface specification. The wrapper ``dv/formal/grp_tset/lbn_grp_tset_formal.sv`` stands in for the group registers. Each timing set is a 3-bit seed repeated over every field of ``timing_t`` with a free 5-bit code, and ``ACCEPT_MAX`` and ``LOCK_MAX`` take the values 0 to 3, so that the refusal and the late lock are reached within the cover depth. The sets and limits change only while no apply runs and never in the cycle of the apply, and an apply comes only while ``BUSY`` is low.

.. list-table::
   :header-rows: 1

   * - input
     - rule
   * - ``rst_n``
     - low in the first cycle, free after it
   * - ``chn_grp_tset_ack``, ``dfi_init_complete``
     - free in every cycle, each bit on its own
   * - ``clk_ack``
     - low in the first cycle, rises only after the source has seen ``clk_req`` high with ``clk_ack`` low, and falls only after it has seen ``clk_req`` low
   * - ``clk_freq``
     - changes only from the cycle after the source took a request up to the cycle in which ``clk_ack`` rises

The clock source is not reset with the group, so a change it took before a reset can still be acknowledged after it. The properties are those of ``rtl/chk/lbn_grp_tset_chk.sv``, which is bound to ``lbn_grp_tset`` in simulation, written as immediate assertions with the same names. The wrapper adds ``clk_req_after_raw_ack_low_a`` and proves the second half of ``dfi_frequency_returns_first_a`` as ``init_start_falls_after_return_a``. Only ``control_known_a``, which checks for unknown values, is left to simulation. Eight cover statements reach a switch with its clock change, an update, a refusal, a late lock, a retry after a wrong code both after a reset and in a switch, and an acknowledge whose code is still settling.

Proof runs
~~~~~~~~~~

``make formal`` runs every task of every ``.sby`` file under ``dv/formal/`` into ``build/formal/<job>_<task>/`` with the log beside it. The tasks run side by side, one core each and at most ``JOBS`` at a time, and each prints its result line when it ends. The target fails unless every task ends in PASS, so a counterexample, an unknown result and a timeout all fail it. The timeout is 1,800 s for the queues and 900 s for the apply sequencer, set in each ``.sby`` file, and ``make formal`` stops a task after 2,100 s. The run times below are wall-clock times of ``make formal`` alone on the shared eight-core build machine. They change by a factor of two or more with the load. In the clean CI run of this tree, beside the coverage runs and the mutants, ``txq_prove_guard`` took 659 s and ``txq_prove_no_guard`` 620 s, which is why the queues' timeout was raised from 900 s with the read classes.

.. list-table::
   :header-rows: 1

   * - run
     - build
     - engine
     - result
     - time
   * - ``txq_prove_guard``
     - ``GUARD_EN`` = 1, settings free
     - ``abc pdr``
     - unbounded, every property except the drain run
     - 307 s beside a harness build, 328 s in ``.ci/run``
   * - ``txq_prove_no_guard``
     - ``GUARD_EN`` = 0, settings free
     - ``abc pdr``
     - unbounded, as above without the guard properties
     - 170 s
   * - ``txq_prove_drain``
     - ``GUARD_EN`` = 1, settings fixed after reset
     - ``smtbmc yices``, k-induction of depth 4
     - unbounded, ``write_run_a`` with three invariants of the drain counter
     - 2 s
   * - ``txq_cover``
     - ``GUARD_EN`` = 1, settings fixed after reset
     - ``smtbmc yices``, 24 cycles
     - all 49 cover statements reached
     - 72 s
   * - ``grp_tset_prove``
     - sets of 3-bit seeds, limits 0 to 3
     - ``abc pdr``
     - unbounded, every property
     - 17 s
   * - ``grp_tset_cover``
     - as above
     - ``smtbmc yices``, 72 cycles
     - all 8 cover statements reached
     - 17 s

The drain run is proved on its own by k-induction, because ``abc pdr`` did not decide it within ten minutes with free or with fixed settings. The cover statements of the queues show that the properties are exercised and that the environment rules leave the cases of interest reachable:

* full read and write queues, pushes of both kinds and a cancelled grant
* a miss push, and a hit push to a bank queue that is not empty
* a dependency cleared by a push, and one already met in the insert cycle
* a drain ended at its limit, and an urgent write queue
* a run of exactly ``drain_max`` writes, and for every entry a grant after ``DEPTH`` - 1 passes and one after a cycle of waiting
* a critical read granted over an eligible ordinary read, an ordinary grant forced by the run limit, a read of ordinary class granted by the critical scan because it holds a write, and each read pointer wrapping
* for the reads of each class, a grant after ``DEPTH`` - 1 passes of its own scan, a run of exactly the limit, and a grant after a cycle of waiting

The last two items reach each progress bound exactly, so none of the bounds can be tightened.

Simulation
~~~~~~~~~~

``lbn_txq_core_formal_chk`` runs in every testbench that reads ``rtl/lbn_chk.f``, among them the unit tests of the transaction queues in both simulators. At the channel's eight banks the two-bank cycle bounds are not built, and ``read_wait_a`` and ``write_run_a`` check the bounds that hold at every size. Both reset their counters for a cycle in which ``drain_max`` changes.

Mutants
-------

A mutant is a one-line fault placed in the RTL on purpose to show that a unit test can fail. The mutants are deliberate test bugs. The table holds the 30 rows of release 1.0, four rows drawn from the lines added for frequency switching, three drawn from the lines of the turnaround limit and four drawn from the lines of the read classes. Each mutant is applied to a copy of the tree in ``build/mutants/<id>/``, never to the design itself, and is run against the one test that is meant to catch it. Mutants are drawn and run per unit, so they do not wait for the top level.

Table
~~~~~

All rows are kept in ``dv/mutants/table.tsv``, one tab-separated row per mutant under a header line. Lines starting with ``#`` are notes.

.. list-table::
   :header-rows: 1

   * - column
     - content
   * - ``id``
     - ``m`` and a three-digit number, never reused
   * - ``file``, ``line``
     - the RTL file and the line number in the current tree
   * - ``old``
     - the line as drawn, without its indentation
   * - ``new``
     - the faulty line that replaces it
   * - ``test``
     - the name of the test in ``dv/tests.list`` that must catch it

The table is committed before any run. Later draws only add rows. A row leaves the table only when its mutant does not build or its line is gone, and a note ``# dropped <id> <file>:<line>`` with the reason takes its place, so that its id and line are not drawn again. When a line moves without changing, the number in its row is corrected, which is not a new draw. A moved line is still found before that correction, because the runner follows the file's history from the commit that last set the row's line number.

Drawing
~~~~~~~

``scripts/mutants_draw`` draws the lines of one unit and appends its rows:

.. code-block:: sh

   python3 scripts/mutants_draw rtl/lbn_ingress.sv rtl/lbn_hazard.sv -n 5 \
       --test rtl/lbn_ingress.sv=ingress_fourstate --test rtl/lbn_hazard.sv=ingress_fourstate

Candidate lines are the statements inside ``always`` blocks and the single-line continuous assignments to which at least one operator applies. A line is data logic when it names data, a beat, an atom, a mask, a syndrome, a check, ECC, poison or a payload, and control logic otherwise. Half of each share, rounded up, is drawn from the control lines and the rest from the data lines. A unit short of data lines takes the rest from its control lines. The lines are shuffled by ``shuf`` with a random source made from ``dv/mutants/seed``, so a draw can be repeated exactly. The fault comes from a fixed list of operators, starting at the row number modulo 8 and taking the first operator that changes the line. ``--added-since <revision>`` limits the candidates to the lines that differ from that revision in more than white space, so that a release can draw from its own lines.

.. list-table::
   :header-rows: 1

   * - operator
     - fault
   * - ``flip_equality``
     - ``==`` and ``!=`` swapped
   * - ``flip_relation``
     - ``<`` and ``<=``, or ``>`` and ``>=``, swapped
   * - ``flip_logic``
     - ``&&`` and ``||`` swapped
   * - ``invert_condition``
     - ``if (c)`` becomes ``if (!(c))``
   * - ``swap_constant``
     - ``1'b0`` and ``1'b1``, or ``'0`` and ``'1``, swapped
   * - ``off_by_one`` (twice)
     - ``+ 1'b1`` or ``- 1'b1`` added to a comparison's right operand or to the assigned value
   * - ``drop_enable_term``
     - one operand of ``&&`` dropped

A share is drawn once ``make test`` passes on the tests of its unit.

.. list-table::
   :header-rows: 1

   * - unit
     - files
     - share
     - test
   * - transaction queues
     - ``lbn_txn_queue``, ``lbn_txq_core``, ``lbn_txq_entries``, ``lbn_txq_scan``
     - 7
     - ``txq_fourstate``
   * - ingress
     - ``lbn_ingress``, ``lbn_hazard``
     - 5
     - ``ingress_fourstate``
   * - bank engine
     - ``lbn_bank_engine``, ``lbn_cmd_sched``, ``lbn_timing``
     - 6
     - ``sched_fourstate``
   * - datapath
     - ``lbn_wbuf``, ``lbn_read_return``, ``lbn_read_capture``, ``lbn_read_output``, ``lbn_ecc_enc``, ``lbn_ecc_dec``, ``lbn_dfi_data``, ``lbn_scrub``
     - 6
     - ``ecc_fourstate``, ``rr_fourstate``
   * - maintenance
     - ``lbn_maint``, ``lbn_refresh``, ``lbn_power``, ``lbn_init_seq``
     - 3
     - ``refresh_fourstate``
   * - registers
     - ``lbn_group``, ``lbn_apb_bridge``, ``lbn_grp_regs``, ``lbn_chan_regs``
     - 3
     - ``apb_fourstate``
   * - frequency switch
     - ``lbn_grp_tset``, and the lines of ``lbn_maint``, ``lbn_refresh``, ``lbn_init_seq`` and ``lbn_grp_regs`` added since release 1.0
     - 4
     - ``apb_fourstate``, ``tset_switch_fourstate``
   * - turnaround limit
     - the lines of ``lbn_cmd_sched`` added since release 1.1
     - 3
     - ``sched_fourstate``
   * - read classes
     - the lines of ``lbn_txq_core``, ``lbn_grp_regs`` and ``lbn_ingress`` added since release 1.2
     - 4
     - ``txq_fourstate``
   * - idle count
     - the lines of ``lbn_power`` that differ from the tree before patrol reads stopped restarting the idle count (``6c0cb75``)
     - 4
     - ``refresh_fourstate``

The maintenance files had no data lines in release 1.0, so that share is all control. The frequency-switch share was drawn from the tree in which both of its tests first passed:

.. code-block:: sh

   python3 scripts/mutants_draw rtl/lbn_grp_tset.sv rtl/lbn_maint.sv rtl/lbn_refresh.sv \
       rtl/lbn_init_seq.sv rtl/lbn_grp_regs.sv -n 4 --added-since main \
       --test rtl/lbn_grp_tset.sv=apb_fourstate --test rtl/lbn_grp_regs.sv=apb_fourstate \
       --test rtl/lbn_maint.sv=tset_switch_fourstate --test rtl/lbn_refresh.sv=tset_switch_fourstate \
       --test rtl/lbn_init_seq.sv=tset_switch_fourstate

The register testbench is the fastest test that runs the apply sequencer of ``lbn_grp_tset``. Both timing sets carry the same frequency code there, because no PHY stand-in answers a switch, so a fault that only acts during a switch needs a ``top_freq_*`` test.

The turnaround share was drawn from the lines of ``lbn_cmd_sched.sv`` that differ from the release 1.1 tree (``0bd3d57``). None of them is a data line, so that share is all control too:

.. code-block:: sh

   python3 scripts/mutants_draw rtl/lbn_cmd_sched.sv -n 3 --added-since 0bd3d57 \
       --test rtl/lbn_cmd_sched.sv=sched_fourstate

The read-class share was drawn from the lines that differ from the release 1.2 tree (``4be13cd``) in the three files that the classes changed. All four rows fell in ``lbn_txq_core.sv``, and none on a data line:

.. code-block:: sh

   python3 scripts/mutants_draw -n 4 --added-since 4be13cd rtl/lbn_txq_core.sv rtl/lbn_grp_regs.sv \
       rtl/lbn_ingress.sv --test rtl/lbn_txq_core.sv=txq_fourstate --test rtl/lbn_grp_regs.sv=apb_fourstate

The idle-count share has no data line either:

.. code-block:: sh

   python3 scripts/mutants_draw rtl/lbn_power.sv -n 4 --added-since 6c0cb75 \
       --test rtl/lbn_power.sv=refresh_fourstate

Running
~~~~~~~

``make mutants`` runs ``scripts/mutants_run``. It first runs every named test on the unchanged tree and stops a row whose test fails there. Each mutant then gets a fresh copy of the tree (all but ``build/``, ``doc/`` and ``.git``) with its line replaced, and its test runs in that copy with ``MUTANT=1``, which lets Verilator build with warnings. A run that has not ended after 900 s is a time-out and fails the target. The limit was 300 s until m040, which stops an apply, took 339 s on a quiet machine to reach the cycle watchdog of the register testbench, so it timed out in CI while the proofs shared the machine. The four-state simulator is used for every share because it builds a unit testbench much faster than Verilator. ``IDS=m005,m012`` runs a subset.

.. list-table::
   :header-rows: 1

   * - outcome
     - meaning
   * - killed
     - the test built and failed, including a stop by the testbench's cycle watchdog or by a bound checker
   * - equivalent
     - the test passed, and the copy was proved equal to the tree
   * - waived
     - the test passed, and ``dv/mutants/waived.tsv`` gives the reason
   * - survived
     - the test passed
   * - not built
     - the copy did not build, so the row must be dropped
   * - timed out
     - the run passed the wall-clock limit (300 s by default)
   * - line gone, no test, baseline fails
     - the line cannot be found, the test is not listed, or the test fails on the unchanged tree

A build error or a wall-clock time-out is never a kill. The register testbench (``dv/unit/apb``) stops once it has counted ten errors (``error_limit.sv``), because a broken bridge times out every later transfer one at a time and would reach the watchdog only after minutes. The target passes only when every row is killed or equivalent, with at most two rows waived.

Survivors
~~~~~~~~~

A survivor gets a new test that kills it, or is proved equivalent, or is waived with a reason. New tests go into testbenches of their own (``dv/unit/sched_mut``) so that the unit testbenches stay as they are. An equivalent mutant is listed in ``dv/mutants/equivalent.tsv`` with the module that the proof runs on, and ``make mutant-equiv TOP=<module> COPY=build/mutants/<id>`` synthesizes that module from the copy and checks the netlist against the unchanged RTL with the equivalence checker, in both directions from reset. ``make mutants`` repeats the proof for every listed survivor, so a change to the RTL that makes it false fails the target. ``tools/README.rst`` names the tools.

``dv/unit/sched_mut`` drives ``lbn_bank_engine`` with an all-bank refresh requested during hold, for holds of one to 33 cycles, then with a bank left open so that PREA comes first, and then with a per-bank refresh and an activate waiting for hold to fall. It checks that no command but those of the command port is decided while hold is high or in the cycle after it falls, because hold reaches the scheduler both directly and through its flop, like the other requests of the maintenance unit. It also checks that each request is served once after hold falls.

Results
~~~~~~~

.. list-table::
   :header-rows: 1

   * - id
     - line
     - operator
     - logic
     - test
     - outcome
   * - m001
     - ``lbn_txq_entries.sv:157``
     - ``invert_condition``
     - control
     - ``txq_fourstate``
     - killed
   * - m004
     - ``lbn_txq_core.sv:732``
     - ``off_by_one``
     - control
     - ``txq_fourstate``
     - killed
   * - m005
     - ``lbn_txn_queue.sv:151``
     - ``off_by_one``
     - data
     - ``txq_fourstate``
     - killed
   * - m006
     - ``lbn_txn_queue.sv:153``
     - ``off_by_one``
     - data
     - ``txq_fourstate``
     - killed
   * - m007
     - ``lbn_txn_queue.sv:154``
     - ``off_by_one``
     - data
     - ``txq_fourstate``
     - killed
   * - m008
     - ``lbn_ingress.sv:139``
     - ``off_by_one``
     - control
     - ``ingress_fourstate``
     - killed
   * - m009
     - ``lbn_ingress.sv:267``
     - ``off_by_one``
     - control
     - ``ingress_fourstate``
     - killed
   * - m010
     - ``lbn_ingress.sv:145``
     - ``off_by_one``
     - control
     - ``ingress_fourstate``
     - killed
   * - m011
     - ``lbn_ingress.sv:295``
     - ``off_by_one``
     - data
     - ``ingress_fourstate``
     - killed
   * - m012
     - ``lbn_ingress.sv:305``
     - ``off_by_one``
     - data
     - ``ingress_fourstate``
     - killed
   * - m013
     - ``lbn_bank_engine.sv:571``
     - ``off_by_one``
     - control
     - ``sched_fourstate``
     - killed
   * - m015
     - ``lbn_bank_engine.sv:303``
     - ``drop_enable_term``
     - control
     - ``sched_mut_fourstate``
     - killed (survived ``sched_fourstate``)
   * - m016
     - ``lbn_cmd_sched.sv:533``
     - ``swap_constant``
     - data
     - ``sched_fourstate``
     - equivalent
   * - m017
     - ``lbn_cmd_sched.sv:525``
     - ``off_by_one``
     - data
     - ``sched_fourstate``
     - killed
   * - m018
     - ``lbn_cmd_sched.sv:529``
     - ``swap_constant``
     - data
     - ``sched_fourstate``
     - equivalent
   * - m020
     - ``lbn_txq_entries.sv:158``
     - ``swap_constant``
     - control
     - ``txq_fourstate``
     - killed
   * - m022
     - ``lbn_init_seq.sv:124``
     - ``off_by_one``
     - control
     - ``refresh_fourstate``
     - killed
   * - m023
     - ``lbn_apb_bridge.sv:204``
     - ``swap_constant``
     - control
     - ``apb_fourstate``
     - killed in release 1.0
   * - m024
     - ``lbn_apb_bridge.sv:180``
     - ``invert_condition``
     - control
     - ``apb_fourstate``
     - killed in release 1.0
   * - m025
     - ``lbn_grp_regs.sv:533``
     - ``off_by_one``
     - data
     - ``apb_fourstate``
     - killed
   * - m026
     - ``lbn_init_seq.sv:284``
     - ``invert_condition``
     - control
     - ``refresh_fourstate``
     - killed
   * - m027
     - ``lbn_maint.sv:213``
     - ``swap_constant``
     - control
     - ``refresh_fourstate``
     - waived
   * - m029
     - ``lbn_scrub.sv:76``
     - ``invert_condition``
     - control
     - ``rr_fourstate``
     - killed
   * - m030
     - ``lbn_read_capture.sv:519``
     - ``off_by_one``
     - control
     - ``rr_fourstate``
     - killed
   * - m031
     - ``lbn_read_capture.sv:200``
     - ``drop_enable_term``
     - data
     - ``rr_fourstate``
     - killed
   * - m034
     - ``lbn_timing.sv:116``
     - ``off_by_one``
     - control
     - ``sched_fourstate``
     - killed by ``sched_fourstate``
   * - m035
     - ``lbn_timing.sv:201``
     - ``flip_logic``
     - control
     - ``sched_fourstate``
     - killed by ``sched_fourstate``
   * - m036
     - ``lbn_read_capture.sv:442``
     - ``off_by_one``
     - data
     - ``rr_fourstate``
     - killed
   * - m037
     - ``lbn_dfi_data.sv:74``
     - ``off_by_one``
     - data
     - ``rr_fourstate``
     - killed by ``rr_fourstate``
   * - m038
     - ``lbn_txq_entries.sv:186``
     - ``off_by_one``
     - control
     - ``txq_fourstate``
     - killed in release 1.0
   * - m039
     - ``lbn_grp_tset.sv:159``
     - ``invert_condition``
     - control
     - ``apb_fourstate``
     - killed
   * - m040
     - ``lbn_grp_regs.sv:387``
     - ``off_by_one``
     - control
     - ``apb_fourstate``
     - killed
   * - m041
     - ``lbn_grp_regs.sv:405``
     - ``off_by_one``
     - data
     - ``apb_fourstate``
     - killed
   * - m042
     - ``lbn_init_seq.sv:90``
     - ``flip_logic``
     - data
     - ``tset_switch_fourstate``
     - killed
   * - m043
     - ``lbn_cmd_sched.sv:604``
     - ``off_by_one``
     - control
     - ``sched_fourstate``
     - killed by ``sched_fourstate``
   * - m044
     - ``lbn_cmd_sched.sv:628``
     - ``swap_constant``
     - control
     - ``sched_fourstate``
     - survived, waived
   * - m045
     - ``lbn_cmd_sched.sv:423``
     - ``off_by_one``
     - control
     - ``sched_fourstate``
     - killed by ``sched_fourstate``
   * - m046
     - ``lbn_txq_core.sv:620``
     - ``off_by_one``
     - control
     - ``txq_fourstate``
     - killed by ``txq_fourstate``
   * - m047
     - ``lbn_txq_core.sv:566``
     - ``off_by_one``
     - control
     - ``txq_fourstate``
     - killed by ``txq_fourstate``
   * - m048
     - ``lbn_txq_core.sv:585``
     - ``off_by_one``
     - control
     - ``txq_fourstate``
     - killed by ``txq_fourstate``
   * - m049
     - ``lbn_txq_core.sv:625``
     - ``invert_condition``
     - control
     - ``txq_fourstate``
     - killed by ``txq_fourstate``
   * - m050
     - ``lbn_sched_class.sv:92``
     - ``off_by_one``
     - control
     - ``sched_fourstate``
     - killed by ``sched_fourstate``
   * - m051
     - ``lbn_sched_class.sv:47``
     - ``off_by_one``
     - control
     - ``sched_fourstate``
     - killed by ``sched_fourstate``
   * - m052
     - ``lbn_sched_class.sv:51``
     - ``off_by_one``
     - control
     - ``sched_fourstate``
     - killed by ``sched_fourstate``
   * - m053
     - ``lbn_sched_class.sv:60``
     - ``off_by_one``
     - control
     - ``sched_fourstate``
     - killed by ``sched_fourstate``
   * - m054
     - ``lbn_power.sv:102``
     - ``off_by_one``
     - control
     - ``refresh_fourstate``
     - killed by ``refresh_fourstate``
   * - m055
     - ``lbn_power.sv:81``
     - ``drop_enable_term``
     - control
     - ``refresh_fourstate``
     - killed by ``refresh_fourstate``
   * - m056
     - ``lbn_power.sv:108``
     - ``flip_equality``
     - control
     - ``refresh_fourstate``
     - killed by ``refresh_fourstate``
   * - m057
     - ``lbn_power.sv:82``
     - ``flip_logic``
     - control
     - ``refresh_fourstate``
     - killed by ``refresh_fourstate``

The outcomes that name no release are those of the release 1.1 tree. There the rows were last run with ``make mutants IDS=... JOBS=3``, naming the four new rows of that release and every row whose line had moved (m001, m004 to m013, m015 to m018, m020, m022, m025 to m027, m029 to m031, m036 and m039 to m042). Each of these 28 rows was killed but m016 and m018, which were proved equivalent again, and m027, which is waived. The run took 367 s with three jobs while a build of the harness shared the machine. m023, m024, m034, m035, m037 and m038 were not run in that tree. Their lines had not changed since release 1.0, where m023, m024 and m038 were killed, and no run of m034, m035 and m037 is recorded.

In release 1.3 the whole table (41 rows) was run by ``make mutants`` in a clean CI run: 37 killed, m016 and m018 equivalent, m027 and m044 waived, none survived. In release 1.4 the table had 45 rows. m050 to m053 were drawn from the new lines of the class at the line start (``--added-since df7c221``), and all four fell in ``lbn_sched_class``. The class at the line start moved the lines of m005 to m007, m013, m015 to m018 and m043 to m045, and the table gives their current lines. In a ``.ci/run`` of that tree on a loaded machine, 38 rows were killed, m016 and m018 equivalent, m027 and m044 waived, and m045, m051 and m053 reached the 900 s limit of a mutant run, because the four-state scheduler testbench then waited out a drain timeout of 40,000 cycles in every phase after the hang that the fault caused. The testbench now ends a run at its own watchdog once no line has started for 20,000 cycles while lines are queued, and ``make mutants IDS=m045,m051,m053`` then killed all three by ``sched_fourstate``.

m054 to m057 bring the table to 49 rows. They were drawn from the lines of the idle count in ``lbn_power``, and no other row lies in that file, so no row moved. ``make mutants IDS=m054,m055,m056,m057`` killed all four by ``refresh_fourstate`` in 28 s. m054 tests the count against all ones instead of zero, m055 leaves the bank engine out of the empty channel, and m056 counts outside normal operation instead of in it. Each fails ``idle_count_request_a`` of ``lbn_power_chk``. m057 lets the channel enter power-down while it is not empty whenever no patrol read waits, which the testbench's own checks report first (power-down entry with work queued).

m016 and m018 set the auto-precharge flag on the first and second atom of a line, and the flag is read only on the fourth, so the netlists are equal. m027 fills the unused fields of a scrub admission (tag, write-buffer line and link) with ones. The bank engine is the only reader of ``mnt_bke_adm`` and keeps only the kind and the address of a scrub line, so no output of the channel shows the change, and a proof over the whole channel did not finish within 10 minutes.

Eight rows were dropped. m002 and m003 lost their lines when the queue entries were moved into the slot memory and the scan was changed to start above its pointer, and m019 and m020 replaced them. m019 lost its line in turn when the lookup stopped leaving out the entry being pushed, and m038 replaced it. m021 (an enum state plus one) does not build, and m027 replaced it. m026 completed the maintenance share after the first draw found no data line in those files. m014, m028, m032 and m033 lost their lines when the timing engine stopped keeping a copy of tXS, the read window started to keep the measured lateness of the stream, RMW merges were written in the arrival cycle and the DFI write lanes lost their register. m034 to m037 were drawn in the same units to replace them. No line was lost with frequency switching, but the lines of m022 and m026 (``lbn_init_seq``) and m027 (``lbn_maint``) moved, and their numbers were corrected together with those of the rows that had moved during release 1.0.

m039 inverts the reset of the registered agreement of channels and PHYs in the apply sequencer, so the acknowledge of the channels is never taken and the apply of the register testbench never finishes. m040 raises the reset value of the frequency code of each timing set by one, which the register testbench finds when it checks the reset values against the register header. Its apply then never finishes. The slow apply of the testbench polls ``BUSY`` at most 1,000 times (34 in a clean run), so the run ends at the error limit within 25 s, where an unbounded poll waited for the testbench's watchdog at 20 ms of simulated time, 479 s on a quiet machine and over the 900 s limit in a loaded ``.ci/run``. m041 adds one to a written ``ACCEPT_MAX``, which it finds when it reads ``FREQ_CTRL`` back. m042 lets the mode-register writes of an update start whenever initialization is done, and the switch testbench finds an MRW presented without the hold of the power unit. m042 counts as a data line because it names the update mask.

m015 survived ``sched_fourstate``, whose random hold windows never end while an all-bank refresh waits with every bank closed, and is killed by ``sched_mut_fourstate``. m038 sets the hit bit of an entry whose push the guard refuses, where it must be cleared. It survived the first run of ``txq_fourstate``, whose traffic seldom makes the guard refuse a false hit, and is killed by the ``refused`` case of the queue testbench. There a push of row 1 marks a queued read of row 5 (same signature) as a hit, and its push is refused while the bank queue is held. The testbench's model then shows a miss for the bank, so the case went into that testbench rather than one of its own.

Coverage
--------

Every Verilator build of the tests counts line and branch points and the ``cover property`` statements (``--coverage-line --coverage-user``), so each run of ``make test`` leaves ``coverage.dat`` in its folder under ``build/tests/``. The C++ harness is built once per build in ``build/harness/<build>/``, before the tests that use it, and the runs of a unit testbench with the same defines share one build in ``build/sim/verilator/``. Test-only builds are read from ``dv/builds/`` when ``rtl/builds/`` has no file of that name. ``make coverage`` runs a test again only when it did not pass on the current inputs (the files under ``rtl/``, ``dv/``, ``include/``, ``scripts/``, ``tools/`` and ``syn/``, and the ``Makefile``), then runs ``scripts/coverage_report``. ``TESTS`` selects tests as for ``make test``.

The report merges the points of the files in ``rtl/lbn.f`` over every test and build, so a branch that only one build elaborates counts once. Bound checkers, testbenches and the macro models are outside it. A file of continuous assignments and instances has no points, and it is listed as such when a Verilator build has read it. The target fails when lines or branches are below 90% (``COVERAGE_MIN``), when a listed file was read by no build, when an exclusion is out of date, or when a required cover point is zero or has no data.

An exclusion in ``dv/coverage_waivers.list`` gives a file with a line or a range of lines, the text found on the first line, and the reason. It is only for code that no build under test can reach, or for checker code. The text is compared with the source, so an exclusion fails once its line moves instead of hiding other code.

Cover points
~~~~~~~~~~~~

The report lists every ``cov_*`` cover property of ``rtl/chk/`` (summed over instances and builds) and every point that the harness counts, each with its count. ``dv/cover_points.list`` names the required points with their reasons, each marked ``rtl`` or ``harness``. A required ``rtl`` point that no checker declares fails the report like one that was never hit. The harness points are counted at the ports of the group by ``dv/harness/cover_points.cpp``, which every harness test attaches, and written to ``cover_points.txt`` beside the coverage data.

.. list-table::
   :header-rows: 1

   * - point
     - counted when
   * - ``order_forward``
     - a read returns with no device read of its line since its request, and the newest earlier write to the line had a full mask and had not reached the device when the read was accepted
   * - ``order_link``
     - a read returns after a device read of its line, and the newest earlier write to the line had a partial mask and had not reached the device when the read was accepted
   * - ``order_coalesce``
     - a write is accepted while an earlier write to its line has not reached the device, and the line takes fewer device writes than upstream writes before every write credit is home
   * - ``order_waw_dependency``
     - as above, with two or more device writes of the line
   * - ``order_war_hold``
     - a write is accepted while an earlier plain read of its line has neither been read from the device nor returned
   * - ``read_error_line``
     - a line is returned with the error flag
   * - ``read_fault_line``
     - a line is returned with the error flag while no word with an uncorrectable error has crossed the DFI since its request (any error flag in a build without ECC)
   * - ``power_down_entry``, ``self_refresh_entry``, ``active_after_low_power``
     - ``pwr_state`` changes to that state
   * - ``low_power_ack``
     - ``pwr_ack`` rises while ``pwr_state`` is not active
   * - ``training_window``, ``training_window_low_power``
     - ``dfi_phymstr_ack`` is granted, and in the second point while ``pwr_state`` is not active
   * - ``core_reset_alone``, ``apb_reset_alone``, ``both_resets``
     - a reset is released that was asserted with the other domain running, or both together

The ordering points are seen from the ports and do not tell every internal outcome apart. A read that meets a partial write already granted to its bank queue counts as ``order_link``, and two writes to a line that both reach the device count as ``order_waw_dependency`` whether or not the second one held a dependency. The hazard checker's own cover statements count the decisions themselves.

The harness also counts the events that meet a frequency switch, as ``switch_<step>_<event>``. The step is the one that the switch tracker reports (see Apply record and switch tracker). Only an apply whose set has a frequency code other than the active one is a switch, and a core reset ends it. Each cycle of a switch lies in one of the steps below.

.. list-table::
   :header-rows: 1

   * - step
     - from
     - to
   * - ``quiesce``
     - the rise of ``grp_chn_tset_req``
     - the first ``chn_grp_tset_ack``
   * - ``sr_ack``
     - the first acknowledge
     - ``dfi_init_start`` high on every channel
   * - ``dfi``
     - the rise of ``dfi_init_start``
     - ``grp_chn_tset_load``
   * - ``load``
     - ``grp_chn_tset_load``
     - the rise of ``clk_req``
   * - ``clock``
     - the rise of ``clk_req``
     - ``dfi_init_start`` low on every channel
   * - ``lock``
     - the fall of ``dfi_init_start``
     - ``dfi_init_complete`` high on every channel
   * - ``release``
     - every PHY locked
     - every acknowledge and ``clk_ack`` low after the request fell

A refused switch goes from ``dfi`` straight to ``lock``. Each test below lays its event on every step.

.. list-table::
   :header-rows: 1

   * - event
     - counted when
     - test
   * - ``core_reset``
     - the core reset is asserted
     - ``top_freq_switch_core_reset_early`` (``quiesce`` to ``load``), ``top_freq_switch_core_reset_late`` (``clock`` to ``release``)
   * - ``apb_reset``
     - the APB reset is asserted
     - ``top_freq_switch_apb_reset``
   * - ``training``
     - a PHY raises ``dfi_phymstr_req``
     - ``top_freq_switch_training``
   * - ``power_request``
     - ``pwr_req`` changes or ``PSTATE_REQ`` is written
     - ``top_freq_switch_power_request``
   * - ``second_apply``
     - a write of ``TSET_CTRL`` with ``APPLY`` is answered PSLVERR
     - ``top_freq_switch_second_apply``
   * - ``apply_in_init``
     - a channel holds ``up_init_busy``, once in each step
     - ``top_freq_switch_during_init``

The ``load`` step lasts one cycle, and an event made once the load has been seen falls into ``clock``. ``top_freq_switch_training`` and ``top_freq_switch_power_request`` therefore make their event of that step in the load cycle itself, as many cycles after every PHY accepted as the load came in the switch before, and fail when the load comes in another cycle. ``top_freq_switch_second_apply`` aims one write of each switch at it.

Every point of the first five events is required at every step but ``second_apply`` at ``load``, and ``apply_in_init`` at ``quiesce`` only. An apply written while the channels initialize raises ``grp_chn_tset_req``, but no channel acknowledges before its initialization has ended, and initialization follows only a core reset, which ends a running switch. The six ``apply_in_init`` points of the later steps therefore cannot be hit. They are reported and not listed. ``second_apply`` at ``load`` is not listed either. The harness counts a second ``APPLY`` in the step in which it sees PSLVERR at the end of the APB transfer, and the load step lasts one cycle, so the end of a transfer could not be placed in it: fifteen switches with the aimed write moved over five cycles around the load ended none there. The register block refuses every write of ``TSET_CTRL`` while ``BUSY`` is high, whatever the step, and the refusals in the steps on either side of the load are counted.

The checkers count the channel's part of a switch and that of the group's apply sequencer with the cover properties below, which are required too. Every switch of the frequency tests reaches ``cov_switch_restart``. A switch that completes reaches ``cov_switch_load``, and ``cov_switch_writes`` and ``cov_switch_write`` as well, because sets A and B of the tests differ in RL, WL and tWR. ``cov_switch_refused`` is reached by ``top_freq_switch_refuse``. ``cov_clock_late`` is reached at the power-up of every harness test, because the PHY model by default completes its initialization before ``dfi_init_start`` falls.

.. list-table::
   :header-rows: 1

   * - point
     - checker
     - counted when
   * - ``cov_switch_load``
     - ``lbn_power_chk``
     - the load comes while the channel is in the self-refresh of a switch
   * - ``cov_switch_refused``
     - ``lbn_power_chk``
     - SRX of a switch that had no load
   * - ``cov_switch_writes``
     - ``lbn_power_chk``
     - the mode-register writes after SRX of a switch are open (each cycle)
   * - ``cov_switch_write``
     - ``lbn_maint_chk``
     - a mode-register write is taken while the channel acknowledges a switch
   * - ``cov_switch_restart``
     - ``lbn_refresh_chk``
     - a refresh tick follows two cycles after the SRX of a switch
   * - ``cov_clock_late``
     - ``lbn_init_seq_chk``
     - ``dfi_init_complete`` is high with ``dfi_init_start`` while ``grp_chn_clk_ready`` is low
   * - ``cov_switch_clock_request``
     - ``lbn_grp_tset_chk``
     - ``clk_req`` rises while ``grp_chn_clk_ready`` is high
   * - ``cov_switch_dfi_refused``
     - ``lbn_grp_tset_chk``
     - ``dfi_init_start`` falls before every PHY has accepted
   * - ``cov_post_reset_clock_retry``
     - ``lbn_grp_tset_chk``
     - ``clk_ack`` is seen with a code other than the requested one while ``grp_chn_clk_ready`` is low

In the group, every switch that all PHYs accept reaches ``cov_switch_clock_request``. ``cov_switch_dfi_refused`` is reached by ``top_freq_switch_refuse`` and by the refused switches of ``top_freq_switch_random_1`` and ``top_freq_switch_random_2``. ``cov_post_reset_clock_retry`` is reached by ``top_freq_switch_core_reset_late``, whose core reset in the clock step leaves the clock source finishing the change it had taken, so the handshake after the reset sees the old code and asks again. The fourth point of ``lbn_grp_tset_chk``, ``cov_switch_clock_retry``, is the same case while ``grp_chn_clk_ready`` is high. It is reported but not required, because ``grp_chn_clk_ready`` rises only after a matching acknowledge has fallen, and a source that keeps the handshake answers every later request with its own code. The proof of the apply sequencer reaches it only with a stand-in source that may acknowledge with a code it was not asked for.

The scheduler checker counts the turnaround limit with the two required points below. A head's count is the one that ``turn_bound_a`` keeps (see Bank engine, scheduler and timing engine), and the limit is ``turn_max`` with 0 counting as 1. Both points are counted in every cycle in which they hold.

.. list-table::
   :header-rows: 1

   * - point
     - checker
     - counted when
   * - ``cov_turn_limit_writes``
     - ``lbn_cmd_sched_chk``
     - a read head waits with a count of write lines at the limit or above
   * - ``cov_turn_limit_reads``
     - ``lbn_cmd_sched_chk``
     - a write head waits with a count of read lines at the limit or above

The directed turnaround cases of the scheduler testbench are written to reach both, with a stream of each direction held at the limit. In the clean CI run of release 1.3 ``cov_turn_limit_writes`` was counted 52,607 times and ``cov_turn_limit_reads`` 49,671 times.

The read classes add five required points of ``lbn_txn_queue_chk`` and three of the harness.

.. list-table::
   :header-rows: 1

   * - point
     - where
     - counted when
   * - ``cov_critical_over_ordinary``
     - ``lbn_txn_queue_chk``
     - a critical read is granted while an ordinary read is eligible
   * - ``cov_run_limit_forced``
     - ``lbn_txn_queue_chk``
     - an ordinary read is granted while a read scanned as critical is eligible
   * - ``cov_hold_boost``
     - ``lbn_txn_queue_chk``
     - the critical scan grants a read of ordinary class, because it holds a write
   * - ``cov_critical_pointer_wrap``, ``cov_ordinary_pointer_wrap``
     - ``lbn_txn_queue_chk``
     - a scan grants an entry at or below its pointer
   * - ``critical_read``, ``critical_write``
     - harness
     - a request with the class bit set is accepted
   * - ``both_classes_outstanding``
     - harness
     - reads of both classes are outstanding on one channel

In the clean CI run of this tree they were counted 78,847, 4,434, 6,928, 116,189 and 692,731 times, and the harness points 452,846, 48,865 and 492,517 times.

Results
~~~~~~~

On this release ``make coverage`` over every test of ``dv/tests.list``, in a clean CI run, gave lines 97.9% (700 of 715 points) and branches 99.9% (853 of 854), with seven points excluded and no problem, and every line and branch of ``lbn_txq_core``, ``lbn_txq_scan``, ``lbn_ingress``, ``lbn_cmd_sched``, ``lbn_grp_regs``, ``lbn_grp_tset``, ``lbn_power``, ``lbn_refresh`` and ``lbn_init_seq`` covered. The points not covered are five in ``lbn_bank_engine`` (one branch and four lines of one case) and eleven lines in ``lbn_chan_regs``. The per-file table below is from release 1.0. There ``make coverage`` on a clean clone after ``make test``, with every test of ``dv/tests.list`` but ``top_cov_long_idle``, gave the figures below. A point is a Verilator block or branch, merged over the default, no-ECC and no-guard builds of the harness and over the unit testbenches. The six exclusions are the default arms of two state machines and of four register-index decoders, which no index or state can reach. Every file not listed is at 100% in both.

.. list-table::
   :header-rows: 1

   * - file
     - lines
     - branches
   * - ``lbn_chan_regs.sv``
     - 40 of 41 (97.6%)
     - 56 of 58 (96.6%)
   * - ``lbn_power.sv``
     - 37 of 37 (100%)
     - 29 of 30 (96.7%)
   * - all files of ``rtl/lbn.f``
     - 582 of 583 (99.8%)
     - 687 of 690 (99.6%)

The points left open are the protocol-error log of ``lbn_chan_regs`` (no harness test sends a read on a busy tag, because the upstream driver picks only free tags), the carries into the upper halves of the 48-bit cycle and occupancy counters (2^32 cycles, or 2^32 queue entries summed), and the saturation of the idle count in ``lbn_power``. ``top_cov_long_idle`` was added after that run and covers the saturation in a run of its own, with 70,000 idle cycles and refresh off. With it 688 of the 690 branches are covered, and only the two counter carries stay open. Every harness point of the list was hit: the ordering points thousands of times, ``read_fault_line`` 12 times, ``self_refresh_entry`` 5 times, ``core_reset_alone`` 4 times and ``apb_reset_alone`` 3 times.

One branch added with frequency switching cannot be reached while the clock source keeps its handshake. At the load of a switch, ``lbn_grp_tset`` sends its clock handshake to ``CLOCK_LOW`` instead of raising ``clk_req`` when ``clk_ack`` was seen high within the last three cycles. Every apply ends and the handshake after a reset closes only with ``clk_ack`` low, and the source raises it only for a request, so the load always finds it low. The branch shares its line with the condition of its arm, which is covered, so it is left open instead of excluded.

Gate level and equivalence
--------------------------

Every netlist that layout writes must be proved equal to the RTL of its top, and the synthesized group must pass a reset from X and a top-level test at gate level in the four-state simulator. Both steps are part of ``make pnr`` and run outside CI.

Equivalence of the routed netlists
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make pnr-equiv`` reads ``<top>/6_final.v`` from ``PNR_DIR`` (``build/pnr`` by default) for each unit of ``PNR_TOPS`` (``lbn_reset_sync``, ``lbn_apb_bridge``, ``lbn_grp_regs``, ``lbn_grp_tset`` and ``lbn_channel``). Each unit is checked in two steps. The routed netlist is first compared with the netlist that synthesis wrote for layout (``<top>/synth/<top>.v`` in the same folder), register by register, so that a fault of layout is told apart from a proof that is hard. It is then proved equal to the unit's RTL of the default build, read from ``rtl/lbn.f``. That proof starts from the reset, runs in both directions and leaves registers free, so that synthesis may merge, copy or drop them, and the inner stages of the synthesis guide its search. Buffers, resized cells and clock-tree buffers need no setting, and the fill, tap and decap cells have no pins and are dropped. The macros are compared at their pins. When the synthesized netlist is missing, only the second step runs.

The channel is too large for the second step as one proof, which ended with no answer after 3,600 s on the flat netlist. Its direct submodules (``lbn_ingress``, ``lbn_txn_queue``, ``lbn_bank_engine``, ``lbn_datapath``, ``lbn_maint`` and ``lbn_chan_regs``) are therefore kept as modules with the ports of the RTL through synthesis and layout. The second step then proves each of these modules of the synthesized netlist equal to its RTL, and the channel top of the synthesized netlist, with the six units as black boxes compared at their pins, equal to the RTL of the top with the same black boxes. The routed netlist keeps the six modules too, but the buffers of layout move some drivers across their borders and add ports, so the routed modules are tied to the RTL through the first step only. For the channel the synthesized netlist is required.

.. list-table:: Proofs of the routed channel (``make pnr-equiv``, eqcheck time of each step)
   :header-rows: 1

   * - step
     - mode
     - time
   * - routed channel against its synthesized netlist
     - strict, 29 macros at their pins
     - 7 s
   * - ``lbn_ingress`` against RTL
     - twoway from reset
     - 2 s
   * - ``lbn_txn_queue`` against RTL
     - twoway from reset, 1 macro at its pins
     - 8 s
   * - ``lbn_bank_engine`` against RTL
     - twoway from reset
     - 6 s
   * - ``lbn_datapath`` against RTL
     - twoway from reset, 28 macros at their pins
     - 45 s
   * - ``lbn_maint`` against RTL
     - twoway from reset
     - 2 s
   * - ``lbn_chan_regs`` against RTL
     - twoway from reset
     - 2 s
   * - channel top, six units as black boxes, against RTL
     - twoway from reset
     - 2 s

Every step ended in a proof, and the whole of ``make pnr-equiv`` for the five units took 93 s in a clean run of ``make pnr``. Under a load average of about 40 the same steps took up to 86 s each (``lbn_datapath``), and ``make pnr-equiv`` 1,267 s, most of it outside eqcheck in the ten runs that write a reference from the RTL.

A unit passes only when both steps end in a proof. A missing netlist, a refused input, a difference and a run that ends undecided or past ``EQUIV_BUDGET_S`` (3,600 s) all fail the target. ``lbn_apb_bridge`` has both clocks, so its proof does not look for glitches on clocks and resets, and the crossings rest on the synchronizers. Where the reference holds an unknown value (a constant ``'x``, or a read past the end of an array), any value of the netlist is taken there.

Gate-level simulation
~~~~~~~~~~~~~~~~~~~~~

``make gls`` synthesizes ``lbn_group`` from the default build, unless ``GLS_NETLIST`` names a netlist, and runs the whole group netlist with the platform's RVT cell models and the macro models of ``rtl/macro/``. The cells have no delays and no timing checks.

``dv/gls/reset_tb.sv`` starts every net at X, holds both resets for 16 cycles of ``clk`` and releases them, with idle inputs. The PHY answers the initialization 20 cycles after the release, so the 3,000 cycles that follow take every channel through the device reset, the mode-register writes and the writes of the ECC fill. From the fourth cycle on, the testbench checks at every falling edge of ``clk`` that the outputs below are known, and it fails if any check has shown an X.

.. list-table::
   :header-rows: 1

   * - outputs
     - known
   * - ``up_req_ready``, ``up_wdata_ready``, ``up_rdata_valid``, ``up_wrsp_valid``, ``up_rd_credit``, ``up_wr_credit``, ``up_init_busy``
     - in every cycle
   * - ``dfi_wrdata_en``, ``dfi_rddata_en``, ``dfi_reset_n``, ``dfi_init_start``, ``dfi_phymstr_ack``, ``dfi_frequency``
     - in every cycle
   * - ``clk_req``, ``clk_req_freq``
     - in every cycle
   * - ``pready``, ``pslverr``, ``irq``, ``pwr_state``, ``pwr_ack``
     - in every cycle
   * - the operation of ``dfi_row_cmd_p0/p1`` and ``dfi_col_cmd_p0/p1``
     - in every cycle, with the bank, row and column when it is not a NOP
   * - ``dfi_wrdata``, ``dfi_wrdata_ecc``, ``dfi_wrdata_mask``
     - while ``dfi_wrdata_en`` is high
   * - ``up_rdata``, ``up_wrsp_tag``
     - while their valid is high

The testbench also serves the clock-source handshake. It raises ``clk_ack`` two cycles after ``clk_req`` rises and lowers it two cycles after ``clk_req`` falls, and it takes ``clk_req_freq`` as ``clk_freq``. The run fails unless the group makes exactly one clock request after the reset and ``clk_req`` is low at the end.

The top-level test ``GLS_TEST`` (``smoke`` by default) then runs in the C++ harness, built by the four-state simulator around the group netlist in place of the RTL. The bound checkers are left out because their modules no longer exist in the netlist. The harness is built with ``LBN_TB_NETLIST`` defined, which ties off the testbench top's view of the timing-set handshake (``grp_chn_tset_load``, ``grp_chn_tset_req`` and ``chn_grp_tset_ack``), because the flat netlist has no nets inside the group. A gate-level test must therefore apply no timing set. Only the default build is run, because the netlist has no build parameters. Each run passes only when it prints its ``PASS`` line.

Results
~~~~~~~

The figures below come from a clean run of ``make pnr JOBS=4`` on the shared eight-core build machine, with two threads for each proof, on the routed netlists written by its layout step. The cells of a routed netlist are counted without fill and tap cells, as in the layout results of ``channel.rst``.

.. list-table::
   :header-rows: 1

   * - make target
     - netlist
     - result
     - time
   * - ``make pnr-equiv``
     - ``lbn_reset_sync``, routed, 10 cells
     - equal to its synthesis and to the RTL
     - 2 s, then 1 s
   * - ``make pnr-equiv``
     - ``lbn_apb_bridge``, routed, 753 cells
     - equal to its synthesis and to the RTL
     - under 1 s, then 1 s
   * - ``make pnr-equiv``
     - ``lbn_grp_regs``, routed, 4,089 cells
     - equal to its synthesis and to the RTL
     - 2 s, then 4 s
   * - ``make pnr-equiv``
     - ``lbn_grp_tset``, routed, 1,838 cells
     - equal to its synthesis and to the RTL
     - 1 s, then 2 s
   * - ``make pnr-equiv``
     - ``lbn_channel``, routed, 34,658 cells and 29 macros
     - equal to its synthesis, and unit by unit to the RTL
     - 7 s, then 67 s
   * - ``make gls``
     - ``lbn_group``, synthesized, 239,919 cells and 232 macros
     - reset from X passed, 228,988 checks over 3,016 cycles with 2,792 row commands, 21,864 column commands, 10,904 write beats and one clock request, none unknown
     - about 18 s, after about 141 s of synthesis
   * - ``make gls``
     - the same netlist
     - ``smoke`` passed in 2,878 cycles
     - about 114 s for the harness build and run

The reference written for ``lbn_grp_tset`` holds a constant ``'x`` in the multiplexer that loads ``dfi_freq_q``, so its proof against the RTL takes any value of the netlist there, as the proofs of ``lbn_apb_bridge``, ``lbn_datapath`` and ``lbn_chan_regs`` do.

``make pnr`` took 772 s in all and passed, with 407 s for ``make pnr-layout``, 93 s for ``make pnr-equiv`` and 272 s for ``make gls``. After the group's synthesis aim was set to 0.85, ``make gls`` was run again on the new group netlist and passed in 339 s, with the same reset results and ``smoke`` in 2,878 cycles.

Both checks were shown to fail on planted faults. An OR3 cell put in place of an AND3 in the routed ``lbn_apb_bridge`` was found unequal at ``pready``, both against the synthesized netlist and against the RTL. Tying off the reset of one state flop of the initialization sequencer of channel 0 in the group netlist gave 53,870 unknown outputs, the first in cycle 20, and ``dv/gls/reset_tb.sv`` failed.

Seed and setting sweep
----------------------

The random top-level tests were also run with seeds and settings that ``dv/tests.list`` does not hold, in every harness build, each run with ``make -f dv/harness/harness.mk harness-run`` and a fixed seed. Besides the plusargs that the tests read themselves (``+ops``, ``+backpressure``, ``+reuse_percent``, ``+read_percent``, ``+partial_percent``, ``+gap_max``, ``+rows``, ``+fill_rows``, ``+interval``, ``+resets``, ``+train_every``, ``+train_window``), every test that brings the group up through the harness takes the settings below after initialization.

.. list-table::
   :header-rows: 1

   * - plusarg
     - effect
   * - ``+tim_<field>=N``
     - loads a timing set with that ``timing_t`` field changed (``+tim_t_faw=40``), through the inactive set and an apply
   * - ``+random_timing``
     - draws every interval but RL, WL, tWR and tCCD from the seed, no shorter than the default table, with tREFIpb up to 60 tCK shorter
   * - ``+cfg_<field>=N``
     - writes that ``ctrl_cfg_t`` field (``+cfg_ref_pb_en=0``)
   * - ``+random_ctrl``
     - draws ``page_idle_close``, ``streak_max``, ``drain_max``, both drain marks, ``wq_age_max`` and ``turn_max`` (0 to 31) from the seed
   * - ``+temp=R``
     - sets the temperature rate of every PHY model (0 to 3)

An apply through these settings switches the device models as given under Timing-set updates. ``rand_maint`` writes its sets itself and holds the device models to the looser of the two sets until ``BUSY`` falls. It lays PHY training windows, applies of longer timing sets and power-down or self-refresh requests (on the port or in ``PSTATE_REQ``) over random traffic on every channel, and ``+events`` selects the kinds (1 training, 2 apply, 4 power request).

The sweep made 325 runs, and about 30 more runs reduced the failures. It was run before the turnaround limit existed, so ``+random_ctrl`` drew no ``turn_max`` in it. The other fields are drawn as before, so ``top_queue_rand_mixed_four_rows_narrow_sig``, ``top_sweep_rand_mixed_random_settings`` and ``top_sweep_rand_mixed_two_rows_narrow_sig`` keep their other settings and now also run at a drawn ``turn_max``. The builds without ECC, the guard, RFM or the counters and ``narrow_sig`` ran the tests that they support, with the settings above.

.. list-table::
   :header-rows: 1

   * - build
     - runs
     - passed
     - design or specification
     - testbench
     - not run to the end
   * - default
     - 208
     - 175
     - 13
     - 14
     - 6
   * - ``no_ecc``
     - 32
     - 31
     - 0
     - 0
     - 1
   * - ``no_guard``
     - 35
     - 29
     - 2
     - 4
     - 0
   * - ``no_rfm``
     - 22
     - 21
     - 0
     - 1
     - 0
   * - ``no_counters``
     - 16
     - 16
     - 0
     - 0
     - 0
   * - ``narrow_sig``
     - 12
     - 12
     - 0
     - 0
     - 0

By test the runs were ``rand_mixed`` 111, ``stress`` 55, ``rand_maint`` 45, ``rand_errors`` 39, ``rand_core_reset`` 16, ``trace_particle`` 11, ``rand_apb_reset`` 10, ``queue_sig_collision`` 9 and 29 of the queue, ordering and corner tests. The runs not taken to the end are four ``trace_particle`` runs started outside the repository root, which found no trace file, two ``order_directed`` runs of every case in one run, stopped after 521 s and 121 s, and one run stopped when its sweep was moved. The tests of the sweep in ``dv/tests.list`` are the runs named ``top_sweep_*``, each with the seed and plusargs that passed.

A run counted under testbench failed because of the harness or a check of the test, not of the design. Four runs with a timing set shorter than the default reported tRREFD while the apply ran, before the device model checked the looser set during an apply. Eight ``rand_maint`` runs with one kind of event failed its check for every kind, which now covers only the kinds selected, and one run at a longer first default of ``+event_gap`` ended before every kind had occurred. With ``rfm_threshold`` 3 and ``rfm_ref_decrement`` 2, ``dr10_rfm_no_guard`` finds the refresh that the decrement pulls in before its head miss and not between the two misses, and ``queue_sig_collision`` expects the guard, so it fails in the build without it. ``stress`` checks the credits 200 cycles after the last completion, which is too early when RFMpb follows every fourth activation or when all-bank refresh runs at a short tREFI, so it now takes ``+settle``. With a scrub read every cycle and bits flipped in flight, ``rand_errors`` also flips bits in patrol-scrub reads, which the transaction model expects on upstream lines, and never sees the channels quiet.

The failures in the design or the specification have three causes. Each is kept as a test of ``dv/tests.list``. Two were settled in the specification and the checkers: a lowered postpone limit leaves the debts above it to urgent refreshes and bounds the debt by the highest limit since reset, and a scrub read offered on the admission port is withdrawn when the maintenance hold rises, which keeps scrub lines out of the bank queues during a quiesce. The third was settled by the mode-register writes of a timing-set update, and ``top_rl_set_after_init`` now passes. ``top_rl_wl_wr_set_after_init`` applies RL 16, WL 11 and tWR 20 after initialization under the same traffic, so that the update writes all three mode registers (cover point ``cov_update_three``).

.. list-table::
   :header-rows: 1

   * - test
     - seen
   * - ``top_ref_postpone_lowered``
     - ``REF_CTRL.POSTPONE_MAX`` written as 1 on the idle channels right after initialization with a fill of 64 rows fails ``debt_not_above_postpone_a`` in ``lbn_refresh_chk`` for banks 0 to 4 of every channel at once (cycle 6181), like the listed ``PULLIN_MAX`` case on the other side of the debt
   * - ``top_rl_set_after_init``
     - a set with RL 16 applied after initialization, with the device still at RL 15, turns the first read that starts in slot 1 into a read fault (cycle 6878), while the specification says that such a set takes effect at the next initialization, and a core reset makes set A active again
   * - ``top_scrub_admission_apply``
     - an apply that starts while a patrol-scrub line is offered on ``mnt_bke_adm`` fails ``adm_stable_a`` in ``lbn_bank_engine_chk`` (cycle 7298, channels 1, 3 and 6)
   * - ``top_scrub_admission_training``
     - a PHY training request does the same two cycles after it is raised (cycle 7602, channel 7), so a quiesce for training or for an apply withdraws an offered scrub line

Continuous integration
----------------------

``.ci/run`` installs what the distribution lacks, checks that the tools are present, and runs ``make lint elab test`` on a clean clone with an empty home directory, then ``make coverage``, ``make formal`` and ``make mutants`` side by side, each into its own log under ``build/ci/``. Every step must pass. The scripts take the number of cores they find (``nproc``).

The lint and elaboration runs of the five builds go side by side. ``scripts/run_tests`` first compiles the harness, model and test objects that no build's model header reaches, with Verilator's runtime, once for every Verilator build (``build/harness/shared_coverage``), then starts the seven harness builds side by side, each with its share of the cores, while no test runs ahead of a build that waits for cores. Tests start longest first, by the time each took when it last passed in the build folder, and a test with no record counts as the longest. The unit testbenches compile at ``-O0``, because their test sequences become single coroutines that GCC takes minutes to compile at ``-O1``. ``make mutants`` takes the tests that ``make test`` passed on the same inputs as its baseline, and ``make formal`` runs its tasks side by side, one core each.

.. list-table:: Clean clone on the eight-core build machine (``.ci/run``)
   :header-rows: 1

   * - step
     - time
   * - compile of the shared harness objects
     - 29.5 s
   * - seven harness builds side by side
     - 662 s to 838 s
   * - ``make lint elab test``, builds included
     - 1,307 s for ``make test`` (its own wall time), builds included
   * - ``make coverage``, ``make formal`` and ``make mutants`` side by side
     - 323 s, the mutants being the longest (the proofs 197 s)
   * - whole of ``.ci/run``
     - 1,677 s

In that run m040 timed out at the limit of 300 s that a mutant run had then, and the time-out was raised to 900 s (see Running under Mutants). A run of ``make mutants`` alone on the same clone then took 422 s (33 killed, 2 equivalent, 2 waived). On release 1.1 the whole of ``.ci/run`` took 3,626 s, with the harness builds at two compile jobs each and every later step one after another.
