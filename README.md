# Leoben-MC

Leoben-MC is an eight-channel DRAM memory-controller group for fine-grained 3D-stacked DRAM, written in SystemVerilog. Each channel drives one DRAM channel of 32 DQ plus ECC, eight banks and 512 B rows at 28.8 GB/s through a DFI-style PHY interface at a 1:2 clock ratio. The channel follows the minimally sorting controller of *PARE: A Power and Area-Efficient Memory Controller for High-Bandwidth DRAM* (sections V and VI): 32-entry read and write queues whose entries hold only the bank ID and status bits, a round-robin scan that advances on a grant, eight two-entry bank queues and a row-hit guard decided exactly at the push into a bank queue.

This is release 1.2 of the block. It bounds the wait of a head line behind a stream of lines of the other direction with a turnaround limit at the line start, on top of release 1.1, which added frequency switching to release 1.0. Every feature below is built in, the measured results were taken on this tree, and the two missed targets are given with their figures and reasons. The known-issues list (`doc/known_issues.rst`) holds no data corruption, hang or failing test, and every item on it has its reason.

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
- Read-after-write forwarding and merge under the byte mask, write coalescing, write-after-write and write-after-read ordering (model-checked in Murphi).
- Grant-advanced round-robin scan, predicted row-hit bits from a short row signature, row-hit guard decided by one row compare at the push, a streak limit, write drain between watermarks with an age timer and a drain-length limit.
- Bank engine with open-page policy, idle-close timer and auto-precharge, lines split into four column commands, two command slots per cycle on each bus. The line start takes the oldest ready head, and once a programmed number of lines of one direction (`SCHED_CTRL.TURN_MAX`, 8 at reset) have started past an older head of the other direction that waits at its open row, it holds that direction until the head has started, so no read waits out a stream of writes and no write a stream of reads.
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
| data-bus utilization, full-row streaming reads over all banks | at least 88% | 98.4% | `top_perf_streaming` |
| data-bus utilization, uniform random 128 B reads | at least 60% | 67.4% | `top_perf_gups` |
| SPMV-like bytes per activate against full-window FR-FCFS | at least 95% | 100.2% | `top_perf_spmv` |
| unloaded closed-bank read, first data beat after tRCD + RL | at most 10 cycles | 10 cycles (25 from the request) | `top_perf_latency` |
| cells per channel, every feature built in, macros excluded | at most 20,000 | 29,870 (missed, see below) | `make synth TOP=lbn_channel` |
| controller clock on ASAP7, slow corner, one channel, each of the five builds | 450 MHz | worst setup slack +159.5 ps in the default build, +179.1 ps (no ECC) to +283.4 ps (no RFM) in the others | `make synth TOP=lbn_channel BUILD_NAME=<build>` |
| controller clock on ASAP7, slow corner, whole group | 450 MHz | worst setup slack +127.9 ps (240,483 cells) | `make synth TOP=lbn_group` |
| cells that frequency switching adds to a channel | at most 150 | 239 (missed, see below), from 29,538 at release 1.0 to 29,777, with `lbn_maint` +22 and `lbn_bank_engine` +14 synthesized alone | `make synth TOP=lbn_channel`, `make synth TOP=<unit>` |
| lone read to one bank among full-rate whole-row writes to the other seven, longest request-to-first-beat latency over 256 reads on eight channels | within the wait bound of the specification (377 cycles at `TURN_MAX` 8) | 155 cycles (4,648 without the limit) | `top_turn_read_in_writes` |
| the same with a new row for every write | within the bound (377 cycles) | 169 cycles (1,941 without the limit) | `top_turn_read_in_writes_random_rows` |
| lone write among full-rate whole-row reads, longest request-to-WR time over 256 writes, each read back | within the bound (849 cycles, which includes the write-age drain) | 153 cycles (4,366 without the limit) | `top_turn_write_in_reads` |
| lone read among writes at `TURN_MAX` 0 (acts as 1) and 31 | within the bound (363 and 423 cycles) | 135 and 215 cycles | `top_turn_read_in_writes_limit0`, `top_turn_read_in_writes_limit31` |
| data-bus utilization of the 44%-write particle mix, slice always ready | no figure set | 41.8% with the turnaround limit at 8, 41.8% without the limit | `top_perf_particle` |
| cells that the turnaround limit adds to a channel | no figure set | 93, from 29,777 at release 1.1 to 29,870 (`lbn_cmd_sched` alone from 3,208 to 3,397) | `make synth TOP=lbn_channel`, `make synth TOP=lbn_cmd_sched` |
| frequency switch from set A (code 0, 450 MHz) to set B (code 1, 225 MHz) and back, idle channels, APPLY write to BUSY low | no figure set | 2,210 ns and 1,880 ns | `top_freq_switch_perf` |
| data-bus utilization, full-row streaming reads at set B after a switch | no figure set | 99.3% | `top_freq_switch_perf` |
| line and branch coverage of the RTL over the test runs | at least 90% each | lines 97.9%, branches 99.9% | `make coverage` |
| time of `.ci/run` on a clean clone, eight cores | aim of 30 minutes | 1,677 s (28 minutes), of which `make test` 1,307 s; release 1.1 took 3,626 s. In that run mutant m040 timed out at the limit of 300 s, which is now 900 s, and `make mutants` alone then passed in 422 s (33 killed, 2 equivalent, 2 waived) | `.ci/run` |
| layout on ASAP7 at the slow and fast corners, channel and group-level units | every net routed, no router violation, no negative setup or hold slack | met by every unit, the apply sequencer included, the channel (35,065 cells, 248 hold buffers) with setup slack +327.9 ps at WC and +679.6 ps at BC, hold slack +62.5 ps at WC and +27.8 ps at BC | `make pnr-layout` |

Synthesis aims at 0.9 of the clock period and reports against the full period (see `tools/synth.tcl` and the synthesis timing section of `doc/channel.rst`).

The channel misses the 20,000-cell target by about half. Every unit but the ingress is over its budget line: the 64 queue entries need about 3,300 cells of flops for the state that the exact lookup and the scan read, the datapath carries eight encoders and eight decoders, and the read buffer's 64x64 macros add a 512-bit row multiplexer. Two area passes were made on each unit, and the savings not taken are listed in `doc/channel.rst`.

Frequency switching misses its allowance of 150 cells. Synthesized alone, `lbn_maint`, which holds the channel's part of the switch, grew by 22 cells since release 1.0, and the bank engine by 14 for its PREA timing check. The other 203 cells come from the flat synthesis of the channel, which came out 193 cells below the sum of its units synthesized alone at release 1.0 and 10 cells above it in this release. A second run on each tree gave the same counts. The figures of each unit are in `doc/channel.rst`.

Synthesis of the whole group aims at 0.85 of the period, because its wires are estimated over the whole die and at 0.9 its worst path, inside the timing engine of one channel, moved by some 50 ps between small changes of the RTL and fell 34.6 ps short. At 0.85 it met the clock with +165.8 ps in release 1.1. In this tree the turnaround hold first read the heads' requests of the same cycle, and the group fell 102.4 ps short on the path from a bank queue's head pointer through the head decode and the hold into the line pick, while the channel alone had +218.2 ps. The hold now takes the waiting heads from the previous cycle, and the group meets the clock with +127.9 ps.

Formal proofs of the transaction queues at four entries and two banks and of the group's apply sequencer pass unbounded (`make formal`), the Murphi models of the ordering rules and of the frequency-switch handshakes finish without error and each earlier rule of the switch model gives its counterexample (`make model`), and the mutants of `dv/mutants/table.tsv` are killed, proved equivalent or waived with a reason (`make mutants`). `make pnr` lays out the channel and the group-level units and checks every layout (results in `doc/channel.rst`), proves each routed netlist equal to its RTL (`make pnr-equiv`, the channel unit by unit through its synthesized netlist), and runs the synthesized group from X through reset and the smoke test in the four-state simulator (`make gls`). From a clean build on this tree, at four cores with synthesis runs beside it, `make pnr` passed in 572 s, of which the layout and its checks took 330 s (`make pnr-layout`), the five proofs 51 s (`make pnr-equiv`) and the gate-level runs with the synthesis of the group 191 s (`make gls`). The tool that runs each step is named in `tools/README.rst`.

Known issues, missed targets and features not yet complete are listed in `doc/known_issues.rst`.
