# Leoben-MC

Leoben-MC is an eight-channel DRAM memory-controller group for fine-grained 3D-stacked DRAM, written in SystemVerilog. Each channel drives one DRAM channel of 32 DQ plus ECC, eight banks and 512 B rows at 28.8 GB/s through a DFI-style PHY interface at a 1:2 clock ratio. The channel follows the minimally sorting controller of *PARE: A Power and Area-Efficient Memory Controller for High-Bandwidth DRAM* (sections V and VI): 32-entry read and write queues whose entries hold only the bank ID and status bits, a round-robin scan that advances on a grant, eight two-entry bank queues and a row-hit guard decided exactly at the push into a bank queue.

This is release 1.4 of the block. It carries the class of a read into its bank queue, so that the line start of the bank engine starts critical reads ahead of ordinary ones, up to a run limit, and holds younger write lines while a critical read waits. Release 1.3 added the two read classes to the read queue, release 1.2 bounded the wait of a head line behind a stream of lines of the other direction with a turnaround limit at the line start, and release 1.1 added frequency switching to release 1.0. Every feature below is built in, the measured results were taken on this tree, and the three missed targets are given with their figures and reasons. The known-issues list (`doc/known_issues.rst`) holds no data corruption or hang, and every item on it has its reason. Two tests fail and are listed there: `top_qos_particle`, the missed latency and utilization targets of the read classes on the particle mix, and `top_freq_switch_temp4x_postpone`, whose wait before each switch assumes a refresh timing that its traffic does not give and the specification does not promise.

```
            APB (pclk)                     pwr_req, pwr_state, irq     clk_req, clk_ack
                |                                   |                       (clock source)
+---------------v-----------------------------------v-----------------------v-----------+
| lbn_group   lbn_apb_bridge --> lbn_grp_regs (control, timing sets A/B)                |
|                                      |   lbn_grp_tset (apply, frequency switch,      |
|                                      |   clock and DFI frequency handshakes)         |
|                                      | settings, register windows                    |
|  +-----------------------------------v-------------------------------+                |
|  | lbn_channel (x8)                                                  |                |
|  |                                                                   |                |
|  |  up_req, up_wdata --> lbn_ingress (decode, hazard, credits)       |                |
|  |                           |                                       |                |
|  |                       lbn_txn_queue (32 read + 32 write entries,  |                |
|  |                           |          scan, guard, drain)          |                |
|  |                       lbn_bank_engine (8 x 2 bank queues,         |                |
|  |                           |  lbn_cmd_sched, lbn_timing)           |                |
|  |                           +--> DFI row and column commands        |                |
|  |  lbn_maint (init, refresh, RFM, power, quiesce)                   |                |
|  |  lbn_datapath (write buffer, ECC, read return, scrubber)          |                |
|  |        <--> DFI write and read data,  --> up_rdata                |                |
|  |  lbn_chan_regs (status, error log, counters)                      |                |
|  +-------------------------------------------------------------------+                |
+---------------------------------------------------------------------------------------+
```

## Features

- Eight channels with shared, broadcast control and two shadowed timing sets applied through a quiesce. An update writes the mode registers whose latencies change (RL, WL, tWR), and the DFI latencies switch with the set.
- Frequency switching between the two timing sets. Each set carries a frequency code. An apply of a set with another code takes every channel into self-refresh, runs the DFI frequency handshake with the eight PHYs within a programmed time, loads the set, asks the clock source for the new clock through a four-phase handshake, waits for the PHYs to lock, and leaves self-refresh with the new set's timings and mode registers. A PHY that refuses leaves the old set and clock in force, and a late lock is reported while the switch waits. After a core reset the group brings the clock back to the reset code before initialization. The handshakes were model-checked in Murphi before the RTL was written.
- Upstream port per channel: valid-ready requests with credits (32 read, 31 write), 128 B lines, 6-bit tags, 512-bit write beats with byte masks, out-of-order read return by tag, write responses.
- Two read classes. The `critical` bit of a request marks a latency-critical read. With `QOS_CTRL.PRIO_EN` set, as it is at reset, the read queue grants its eligible critical reads first, round robin among themselves with a pointer of their own, and reads that hold a write at the ingress are scanned as critical while a critical read is queued. The class travels with the read into its bank queue. At the line start a waiting critical read head holds the write heads younger than itself (never those of a bank whose refresh or RFM is urgent), and while a critical read head is free the ordinary read heads are left out of the age pick. Once `QOS_CTRL.RUN_MAX` critical reads (4 at reset) have been granted past an eligible ordinary read, or critical lines started while an ordinary read head was left out, an ordinary read goes next. Bank admission, the guard, the drain, the order within a bank queue, the row commands and the read return treat both classes alike, credits are one pool, and with priority off or no critical read the channel schedules exactly as without classes. A write's class is ignored.
- Read-after-write forwarding and merge under the byte mask, write coalescing, write-after-write and write-after-read ordering (model-checked in Murphi).
- Grant-advanced round-robin scan, predicted row-hit bits from a short row signature, row-hit guard decided by one row compare at the push, a streak limit, write drain between watermarks with an age timer and a drain-length limit.
- Bank engine with open-page policy, idle-close timer and auto-precharge, lines split into four column commands, two command slots per cycle on each bus. The line start takes the oldest ready head, and once a programmed number of lines of one direction (`SCHED_CTRL.TURN_MAX`, 8 at reset) have started past an older head of the other direction that waits at its open row, it holds that direction until the head has started, so no read waits out a stream of writes and no write a stream of reads. The read classes act on this pick as described above.
- Per-bank refresh with postpone and pull-in, all-bank fallback, temperature rate, refresh management (RFM).
- Hsiao (72,64) SEC-DED with read-modify-write for partial writes, poison, patrol scrubber with a software-set patrol address, read-fault recovery with an exact read-data window. The first read line after reset, a recovery, a training window or a timing-set update returns alone and measures the PHY's read latency again.
- Power-down, self-refresh, PHY training windows and timing-set updates through one quiesce sequence.
- Initialization sequencer with mode-register writes and an ECC fill of the array.
- Build options `ECC_EN`, `GUARD_EN`, `RFM_EN`, `COUNTERS_EN` (parameters of `lbn_group`), and `ROW_SIG_W`, the width of the queues' row signature (default 2).

## Layout

| folder | contents |
| --- | --- |
| `rtl/` | the design, file lists (`lbn.f`, `lbn_chk.f`, `builds/*.f`), bound checkers in `rtl/chk/`, macro simulation models in `rtl/macro/` |
| `include/` | `lbn_regs.h`, the C register header |
| `doc/` | `interface.rst` (the specification), `channel.rst` (microarchitecture), `verification.rst`, `design_review.rst`, `known_issues.rst` |
| `dv/` | unit testbenches (`dv/unit/`), the C++ harness and models (`dv/harness/`, `dv/model/`), top-level tests (`dv/tests/`), formal proofs (`dv/formal/`), mutants (`dv/mutants/`) |
| `model/` | Murphi models of the ordering rules and of the frequency-switch handshakes |
| `syn/` | constraints, platform settings and the layout's scripts |
| `tools/` | the tool include, synthesis script and the notes on which tool runs each step (`tools/README.rst`) |

## Build and test

The test command:

```
make lint elab test
```

`make lint` runs Verilator `-Wall` and slang on the five builds, `make elab` runs the synthesis tool's elaboration check on them, and `make test` runs every test in `dv/tests.list` and ends with a line `N passed, N failed`. Tests listed in `dv/known_fail.list` are reported but do not fail the target. CI (`.ci/run`) runs the test command, then `make coverage`, `make formal` and `make mutants` side by side, on the cores it finds. Further targets: `make coverage` (line and branch coverage of the test runs and the test plan's cover points), `make formal` (SymbiYosys), `make model` (Murphi, outside CI), `make synth TOP=<module>`, `make mutants`, `make pnr` (outside CI). The tools and their versions are listed in `tools/README.rst`.

## Measured results

Measured in this tree with refresh on at the default rate and the default timing set. Each figure names the test or make target that measured it.

| target | required | measured | measured by |
| --- | --- | --- | --- |
| data-bus utilization, full-row streaming reads over all banks | at least 88% | 98.4%, the lowest of the eight channels, each over the whole trace | `top_perf_streaming` |
| data-bus utilization, uniform random 128 B reads over the whole array | at least 60% | 62.2%, mean of the eight channels over 28,032 cycles after a warm-up of 14,016 cycles, single channels 60.1% to 63.3% | `top_perf_gups` |
| SPMV-like bytes per activate against full-window FR-FCFS | at least 95% | 99.3%, the lowest of the eight channels, each over the whole trace | `top_perf_spmv` |
| unloaded closed-bank read, first data beat after tRCD + RL | at most 10 cycles | 10 cycles (25 from the request) | `top_perf_latency` |
| cells per channel, every feature built in, macros excluded | at most 20,000 | 30,553 (missed, see below) | `make synth TOP=lbn_channel` |
| controller clock on ASAP7, slow corner, one channel, each of the five builds | 450 MHz | worst setup slack +259.7 ps in the default build, +184.7 ps (no ECC) to +235.1 ps (no counters) in the others | `make synth TOP=lbn_channel BUILD_NAME=<build>` |
| controller clock on ASAP7, slow corner, whole group | 450 MHz | worst setup slack +100.6 ps (251,682 cells) | `make synth TOP=lbn_group` |
| cells that frequency switching adds to a channel | at most 150 | 239 (missed, see below), from 29,538 at release 1.0 to 29,777, with `lbn_maint` +22 and `lbn_bank_engine` +14 synthesized alone | `make synth TOP=lbn_channel`, `make synth TOP=<unit>` |
| lone read to one bank among full-rate whole-row writes to the other seven, longest request-to-first-beat latency over 256 reads on eight channels | within the wait bound of the specification (377 cycles at `TURN_MAX` 8) | 155 cycles (4,648 without the limit) | `top_turn_read_in_writes` |
| the same with a new row for every write | within the bound (377 cycles) | 169 cycles (1,941 without the limit) | `top_turn_read_in_writes_random_rows` |
| lone write among full-rate whole-row reads, longest request-to-WR time over 256 writes, each read back | within the bound (849 cycles, which includes the write-age drain) | 153 cycles (4,366 without the limit) | `top_turn_write_in_reads` |
| lone read among writes at `TURN_MAX` 0 (acts as 1) and 31 | within the bound (363 and 423 cycles) | 123 and 215 cycles | `top_turn_read_in_writes_limit0`, `top_turn_read_in_writes_limit31` |
| data-bus utilization of the 44%-write particle mix, slice always ready | no figure set | 41.8% with the turnaround limit at 8, 41.8% without the limit, the lowest of the eight channels, each over the whole trace | `top_perf_particle` |
| cells that the turnaround limit adds to a channel | no figure set | 93, from 29,777 at release 1.1 to 29,870 (`lbn_cmd_sched` alone from 3,208 to 3,397) | `make synth TOP=lbn_channel`, `make synth TOP=lbn_cmd_sched` |
| cells that the read classes add to a channel | at most 600 | 541, from 29,870 at release 1.2 (commit 4be13cd) to 30,411: 294 for the read queue (release 1.3) and 247 for the line start, with the transaction queues alone +400 and the bank engine alone +143. The other builds grew by 312 (no guard) to 758 (no counters), see below | `make synth TOP=lbn_channel`, `make synth TOP=<unit>`, `make synth TOP=lbn_channel BUILD_NAME=<build>` |
| frequency switch from set A (code 0, 450 MHz) to set B (code 1, 225 MHz) and back, idle channels, APPLY write to BUSY low | no figure set | 2,210 ns and 1,880 ns | `top_freq_switch_perf` |
| data-bus utilization, full-row streaming reads at set B after a switch | no figure set | 99.3%, the lowest of the eight channels, each over the whole trace | `top_freq_switch_perf` |
| line and branch coverage of the RTL over the test runs | at least 90% each | lines 97.9% (711 of 726 points), branches 99.9% (867 of 868), every required cover point hit, the idle count running through a patrol read (`cov_idle_count_patrol`) included | `make coverage` |
| time of `.ci/run` on a clean clone, eight cores | aim of 30 minutes | 3,105 s (52 minutes, over the aim) on an otherwise quiet machine, of which `make test` 1,809 s (321 tests passed and the two known failures); coverage, the six proofs (the guard proof 1,244 s, the longest) and the 49 mutant rows (45 killed, 2 equivalent, 2 waived, 364 s) beside it | `.ci/run` |
| layout on ASAP7 at the slow and fast corners, channel and group-level units | every net routed, no router violation, no negative setup, hold, recovery or removal slack | met by every unit, the apply sequencer included, the channel (35,698 cells, 273 hold buffers) with setup slack +367.3 ps at WC and +660.3 ps at BC, hold slack +56.0 ps and +25.2 ps, recovery slack +902.3 ps and +1,246.1 ps and removal slack +137.5 ps and +114.1 ps. Every unit was laid out again from this RTL. No ECO or metal change has been made to any layout, so the tree holds no such script or patch. `pclk` is timed at 1 GHz, the reset inputs of every unit as inputs of their clocks, and every path between `clk` and `pclk` within one period of the capturing clock (see the layout section of `doc/channel.rst`) | `make pnr-layout` |

Synthesis aims at 0.9 of the clock period and reports against the full period (see `tools/synth.tcl` and the synthesis timing section of `doc/channel.rst`).

The channel misses the 20,000-cell target by about half. Every unit but the ingress is over its budget line: the 64 queue entries need about 3,300 cells of flops for the state that the exact lookup and the scan read, the datapath carries eight encoders and eight decoders, and the read buffer's 64x64 macros add a 512-bit row multiplexer. Two area passes were made on each unit, and the savings not taken are listed in `doc/channel.rst`.

Frequency switching misses its allowance of 150 cells. Synthesized alone, `lbn_maint`, which holds the channel's part of the switch, grew by 22 cells since release 1.0, and the bank engine by 14 for its PREA timing check. The other 203 cells come from the flat synthesis of the channel, which came out 193 cells below the sum of its units synthesized alone at release 1.0 and 10 cells above it in this release. A second run on each tree gave the same counts. The figures of each unit are in `doc/channel.rst`.

Synthesis of the whole group aims at 0.85 of the period, because its wires are estimated over the whole die and at 0.9 its worst path, inside the timing engine of one channel, moved by some 50 ps between small changes of the RTL and fell 34.6 ps short. At 0.85 it met the clock with +165.8 ps in release 1.1. In release 1.2 the turnaround hold first read the heads' requests of the same cycle, and the group fell 102.4 ps short on the path from a bank queue's head pointer through the head decode and the hold into the line pick, while the channel alone had +218.2 ps. The hold then took the waiting heads from the previous cycle, and the group met the clock with +127.9 ps. With the read classes in the read queue the group met it with +43.6 ps, on a path in the ingress, and with the classes also at the line start it met it with +185.9 ps. This tree, whose constraints time `pclk` at 1 GHz and every path between `clk` and `pclk`, meets it with +100.6 ps, while the channel alone has +259.7 ps.

The read classes add 541 cells to the default channel, within their allowance of 600: 294 for the read queue in release 1.3 and 247 for the line start. Synthesized alone, the transaction queues grew by 400 cells, of which 78 flops (32 class bits, the second pointer, the run counter and the queued-critical flag), and the bank engine by 143 (16 class flops in the bank queues, eight registered head classes, the class hold, the mask of the pick and the run count). A first version of the class order, with a second age pick over the critical heads, came to 726 cells and was replaced. The other four builds grew by 511 (no ECC), 312 (no guard), 517 (no RFM) and 758 (no counters) cells over commit 4be13cd, so the flat synthesis of the channel places the same change anywhere from 312 to 758 cells, and the build without counters is over the allowance.

### Read classes

Measured on every channel at once with refresh on, at the reset settings (`PRIO_EN` 1, `RUN_MAX` 4). Latency runs from the request handshake to the first data beat. The GUPS and particle runs send one read in eight as critical, with priority off and then on. The particle runs send the same trace to every channel, and every channel gave the same figures. The GUPS runs measure a window of each setting in one stream per channel, and give the latencies over all channels and the mean utilization of the eight. The figures of the priority-on run are given.

| measure | required | critical reads | ordinary reads | measured by |
| --- | --- | --- | --- | --- |
| uniform random reads at full rate, mean latency | critical at most half of ordinary | 50.9 cycles (0.35 of ordinary) | 147.1 cycles | `top_qos_gups` |
| the same, 99th percentile | critical at most three quarters of ordinary | 168 cycles (0.21) | 810 cycles | `top_qos_gups` |
| the same, data-bus utilization | at most 2 points below priority off, and at least 60% | 61.9% against 62.3% with priority off, means of the eight channels over a window of 28,032 cycles each | | `top_qos_gups` |
| 44%-write particle mix, mean latency | critical at most half of ordinary | 57.1 cycles (0.96, missed, see below) | 59.3 cycles | `top_qos_particle` |
| the same, 99th percentile | critical at most three quarters of ordinary | 169 cycles (1.04, missed) | 163 cycles | `top_qos_particle` |
| the same, data-bus utilization | at most 2 points below priority off | 40.5% against 42.5% with priority off, means of the eight channels over the whole trace, just over 2 points (missed) | | `top_qos_particle` |
| GUPS, one read in 32 / 8 / 2 / all critical, mean and 99th percentile | no figure set | 49.2 and 151 / 50.5 and 165 / 59.3 and 207 / 134.8 and 752 cycles | 137.3 and 759 / 147.2 and 797 / 213.6 and 986 / none | `top_qos_sweep_gups_32_8`, `top_qos_sweep_gups_2_1` |
| particle mix, the same shares | no figure set | 53.6 and 190 / 57.1 and 169 / 58.4 and 164 / 58.9 and 164 cycles | 59.0 and 161 / 59.3 and 163 / 58.9 and 159 / none | `top_qos_sweep_particle_32_8`, `top_qos_sweep_particle_2_1` |
| ordinary reads under a saturating critical stream at `RUN_MAX` 0 (acts as 1), 4 and 15: longest latency and most lines of the bank started ahead | within the specification's bound, and at most `RUN_MAX` + 1 critical lines between ordinary ones | | 22, 28 and 50 cycles, 3, 6 and 17 lines (bounds 372, 381 and 414 cycles, 4, 7 and 18 lines) | `top_qos_run_limit0`, `top_qos_run_limit4`, `top_qos_run_limit15` |
| the same at `RUN_MAX` 4 over 768 ordinary reads | as above | | 171 cycles, 6 lines (bounds 381, 7) | `top_qos_run_limit4_long` |
| ordinary read at the third read-queue entry behind a critical read reusing entry 0 (the pointer pattern of review row DR43) | within one round | | 171 cycles, 4 lines ahead (bounds 411, 17) | `top_qos_dr43_pointer` |
| ordinary miss behind a critical stream of hits to its bank (DR44) | within the streak bound | | 44 cycles, 5 lines ahead (bounds 381, 7) | `top_qos_dr44_streak` |
| writes under a saturating all-critical read stream (DR46), longest response and request to WR | within the wait bound | 294 and 1,330 cycles over 7,094 writes (bounds 973,574 and 1,460,689) | | `top_qos_dr46_writes` |
| write held for an ordinary read under a saturating critical stream, request to response | within one round of the held write's reads | 196 cycles (bound 431) | | `top_qos_war_hold` |
| a critical read stream to two banks with write hits queued on the other six and every bank postponing to urgent at the 4X refresh rate (DR49), at `TURN_MAX` 8 and 16 | every refresh within the postpone limit, every request within the wait bound | reads at most 36 cycles and 10 lines at the line start (bounds 90 and 10 or 22 lines), writes at most 985 and 1,292 cycles; longest time of a bank at the postpone limit 190 of 436 cycles | | `top_qos_dr49_turn8`, `top_qos_dr49_turn16` |
| ordinary read, younger write and two younger critical reads at open rows (DR50), `TURN_MAX` 0, 1, 8 and `RUN_MAX` 4, 15 | no hang, every request within its bound | waits of 26 to 32 cycles and 7 to 9 lines at the line start (bound 90 cycles), writes 128 to 135 cycles | | `top_qos_dr50_*` (six runs) |
| lone critical read among full-rate whole-row writes to the other seven banks | within the specification's bound (291 cycles) | 139 cycles, 31 from its ACT to its line | | `top_qos_pick_read_in_writes` |
| lone ordinary read under saturating critical reads to the other banks at `RUN_MAX` 0, 4 and 15 | within the bound (354, 597 and 1,488 cycles) | | 144, 158 and 174 cycles | `top_qos_pick_ordinary_run0`, `_run4`, `_run15` |
| the same trace with priority off and 25% critical reads, and with priority on and no critical read | the same command stream on the DFI | one digest over 182,331 DFI commands and 35,840 read beats | | `top_qos_pick_schedule_off` |
| the four performance figures of the first release with priority on and no critical traffic | each met | streaming 98.4%, GUPS 62.2%, SPMV 99.3%, latency 10 cycles, as in the table above | | `top_perf_*` (priority is on at reset) |

`RUN_MAX` resets to 4. The value was chosen in release 1.3 on a GUPS trace whose reads were confined to rows 0 to 63 of each bank. At one read in eight, every value from 2 to 15 gave the same figures on both mixes. At one read in two on that trace, a value of 1 brought the critical mean to 0.44 to 0.46 of the ordinary mean, close to its limit, and 4 and 8 gave figures within the spread that the start time of the run alone causes (ordinary 99th percentile 890 to 926 cycles at 4 and 842 to 888 at 8). The lower value keeps the bound on ordinary reads tighter, so 4 was kept. `PRIO_EN` resets to 1, because with no critical read queued it changes nothing, as the runs that compare the command schedule with and without classes show (`top_rand_mixed_*_schedule`).

The particle mix misses both latency targets of the critical class. Release 1.3 missed them with the classes in the read queue, at the reset settings and with the shorter drains that software is meant to use (`DRAIN_MAX` 2 and 4, `HIGH_MARK` 16). This release carries the class to the line start, first with a second age pick over the critical heads and then with the ordinary heads left out of one age pick, and the critical reads still take 0.96 of the ordinary mean and 1.04 of its 99th percentile. `top_qos_particle` now prints where a read's time goes. A critical read spends 22.9 cycles before it enters its bank queue, 15.4 of them while that bank queue holds a line (under the guard a row miss enters only an empty bank queue) and 7.7 while it is full, then 4.6 cycles behind lines in its own bank queue, 16.1 cycles as head, of which 8.0 from its own ACT to its line (tRCD is 8), and 15.3 cycles to its data. The line pick holds almost none of it, and the admission to the bank queue and the row commands treat both classes alike by design (review rows DR44 and DR45). The utilization of this run falls just over 2 points below priority off (40.5% against 42.5%), so that target is missed as well. The sweep runs of the same trace give 40.5% with priority off and on at one read in eight, and moving the start of the run moves the priority-off figure between 39.2% and 42.5%, so the start time of a run alone moves this figure by as much. At the settings tried (`RUN_MAX` 1 and 15, `TURN_MAX` 1 and 31, shorter drains and lower watermarks, `AGE_MAX` 16, `STREAK_MAX` 0) the mean ratio stayed between 0.90 and 0.98 and the 99th-percentile ratio between 0.94 and 1.12.

Formal proofs of the transaction queues at four entries and two banks and of the group's apply sequencer pass unbounded (`make formal`), the Murphi models of the ordering rules and of the frequency-switch handshakes finish without error and each earlier rule of the switch model gives its counterexample (`make model`), and the mutants of `dv/mutants/table.tsv` are killed, proved equivalent or waived with a reason (`make mutants`). `make pnr` lays out the channel and the group-level units and checks every layout (results in `doc/channel.rst`), proves each routed netlist equal to its RTL (`make pnr-equiv`, the channel unit by unit through its synthesized netlist), and runs the synthesized group from X through reset and the smoke test in the four-state simulator (`make gls`). On this tree, at four cores with the group synthesized beforehand (`GLS_NETLIST`) and other simulations running beside it, `make pnr` passed: the layout and its checks took 432 s (`make pnr-layout`), the five proofs 92 s (`make pnr-equiv`) and the gate-level runs 74 s (`make gls`). The tool that runs each step is named in `tools/README.rst`.

Known issues, missed targets and features not yet complete are listed in `doc/known_issues.rst`.
