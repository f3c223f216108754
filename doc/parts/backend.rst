Bank engine, scheduler and timing engine
========================================

The bank engine (``lbn_bank_engine``) turns transactions from the transaction queues and the maintenance unit into commands on the DFI row and column buses. It holds eight two-entry bank queues, the state of each bank and the page policy. Its scheduler (``lbn_cmd_sched``) picks the commands of each cycle, and the scheduler's timing engine (``lbn_timing``, built of ``lbn_slot_timer`` counters) tracks every device timing at slot resolution. The channel sees only ``lbn_bank_engine``. Signal names below are those of the channel microarchitecture.

A decision made in cycle d is registered into the DFI command registers and is on the bus in cycle d + 1. Every report (``bke_mnt_act``, ``bke_mnt_refpb_done``, ``bke_mnt_rfm_done``, ``bke_mnt_refab_done``, ``bke_crg_act``, ``bke_crg_rd_line``, ``bke_crg_wr_line``, ``bke_txq_tail_clear``) and every datapath start (``bke_dp_rd_start_valid``, ``bke_dp_wr_start_valid``) is registered with it and appears in the cycle that carries its command.

Bank queues
-----------

Each bank queue holds two lines in push order. A push from the transaction queues (``txq_bke_push_valid``) is always taken. The maintenance admission port (``mnt_bke_adm_valid``, ``bke_mnt_adm_ready``) takes a line only when its bank queue is empty as the cycle starts and no push arrives from the transaction queues in the same cycle, because a grant made by the queues in that cycle may still push the same bank one cycle later. ``bke_mnt_adm_ready`` is low during reset and in the first cycle after it.

``bke_txq_bank_empty`` and ``bke_txq_bank_full`` are registered and include every push and every line start up to the previous cycle. ``bke_txq_bank_block[b]`` is the OR of ``mnt_bke_ref_urgent[b]``, ``mnt_bke_rfm_req[b]`` (RFM builds) and ``mnt_bke_refab_req``, without a register. ``bke_txq_tail_clear[b]`` is high in the cycle that carries a PRE, REFpb or RFMpb of bank b, a PREA while bank b is open, or a REFab, when the bank queue is empty after the pushes of the deciding cycle. For an auto-precharge it is high one cycle after the line's first column command.

A queue entry keeps the kind, row and line column of its line and one field that depends on the kind.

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
---------------------------

Each bank is idle, activating, active, precharging or refreshing. A bank is open while activating or active. The bank engine decides ACT or PRE from its own state, never from the row-hit bits of the transaction queues. The head line of a bank hits when the bank is open on its row. The engine records this as a bit: set by the head's own ACT, and for a new head taken from the line behind it (which records at its push whether it shares the row of the line ahead) or from a push into an empty queue (compared with the row of the last line issued, which stays in its slot).

.. list-table::
   :header-rows: 1

   * - state
     - enters on
     - leaves on
   * - idle
     - tRP or the refresh interval has passed
     - ACT, refresh
   * - activating
     - ACT
     - the shorter tRCD has passed (active), close
   * - active
     - tRCD has passed
     - PRE, PREA, auto-precharge
   * - precharging
     - PRE, PREA, auto-precharge
     - tRP has passed (idle), ACT
   * - refreshing
     - REFpb, RFMpb, REFab
     - the refresh interval has passed (idle), ACT

A closed bank with a queued line asks for an ACT of its head's row. An open bank asks for a PRE when its head misses, or when its queue is empty and one of these holds: the queue has been empty for ``grp_chn_cfg.page_idle_close`` cycles, a refresh or RFM of the bank is requested, or ``mnt_bke_close_all`` is high. The page is therefore open with an idle-close timer, and a value of 0 closes it as soon as its queue empties.

Lines
-----

A line is four column commands with atom columns 4 c + 0 to 4 c + 3 in four consecutive slots, starting in p0 or p1. Lines never interleave. A new line starts in the first free column slot of a cycle: p0 when no atom of the previous line is left, p1 when one is left. The line of the oldest ready head is started, by the order in which the heads reached the front of their queues. A line is ready when its bank is open on its row and its first command meets its timing in that slot, so the rest of the line meets it as well. A head line starts its RD or WR phase as its kind gives, and an RMW line's write phase waits for ``dp_bke_rmw_done_valid`` with its bank. The line leaves its queue when it starts, except for the read phase of an RMW, which stays at the head.

In the cycle that carries the first column command of a line, ``bke_dp_rd_start_valid`` with ``bke_dp_rd_start`` is high for every read phase (``TXN_READ``, the read phase of ``TXN_RMW``, ``TXN_SCRUB``), and ``bke_dp_wr_start_valid`` with ``bke_dp_wr_start_line`` and ``bke_dp_wr_start_zero`` is high for every write phase (``TXN_WRITE``, the write phase of ``TXN_RMW``, ``TXN_FILL``). ``bke_dp_rd_start`` carries the kind and line address, the tag and link of a read, and the write-buffer line of an RMW. The fields a kind does not use are 0, and so is the line of a fill. ``dp_bke_rd_block`` stops new read phases in the cycle it rises.

Auto-precharge
~~~~~~~~~~~~~~

The last command of a line carries auto-precharge (``COL_RDA``, ``COL_WRA``) when both of these hold in the cycle after the line starts:

* the bank queue holds no further line to the open row, ``txq_bke_pend_miss[b]`` is set and ``txq_bke_pend_hit[b]`` is clear;
* the implied precharge, tRTP after the last RD or write recovery after the last WR, meets tRAS and the recovery of every earlier line of the row.

The second condition lets a device that does not hold an auto-precharge back for tRAS accept every RDA and WRA. The read phase of an RMW never carries auto-precharge, because its head still hits. A bank counts as closed once its auto-precharge is decided, and PREA waits for the implied precharge.

Command scheduling
------------------

Each cycle the scheduler fills the two row slots and the column bus.

* Maintenance first: a command-port command, then PREA or REFab, then REFpb or RFMpb of a bank whose refresh is urgent, then of any bank. It takes the first slot in which it meets its timing.
* Then one ACT, of the oldest ready head, in the first slot in which it meets its timing. At most one ACT goes per cycle. No ACT goes in a cycle with a maintenance command.
* Then one PRE in a slot left free. A command-port command, PREA or REFab takes the row bus alone.
* One line start when the column bus is free.

The ACT of a bank that is closed and empty can come straight from the pushed line in the push cycle, so an unloaded read pushed in cycle t has its ACT in slot p0 of cycle t + 1 on the bus, and its first RD tRCD (read) later. With the request handshake in cycle 0 and the push in cycle 3, the ACT is on the bus in cycle 4.

``mnt_bke_hold`` stops every command but those of the command port, and lines already started finish. Hold, ``dp_bke_rd_block``, the activate stops (``mnt_bke_ref_urgent``, ``mnt_bke_rfm_req`` in RFM builds, ``mnt_bke_refab_req``) and the command port act in the cycle they rise. The other requests from the maintenance unit are registered first and steer the scheduler from the next cycle.

Maintenance
-----------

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

After PDE only PDX is taken, and after SRE only SRX. A refresh request falls no later than the cycle after its report, so tRFCpb, tRFMpb and tRFCab must be at least 6 tCK. ``bke_mnt_idle`` is registered. It is high when every bank queue is empty, no push or admission arrives, every bank is closed and no column command is left to place. ``bke_mnt_bank_qempty`` and ``bke_mnt_bank_open`` give each bank's queue and state.

Timing engine
-------------

The engine counts slots. Each timer holds the slots left, from p0 of the current cycle, until its command may go, and a registered pair of ready flags (slot p0, slot p1) for the next cycle, so the scheduler's pick reads flags only. A command in slot s with a constraint of n slots loads n + s - 2; a line loads from its last atom, three slots after its first. No timer ever needs a maximum: a command loads a timer only when the timer has run out, or, for the precharge timer, when the line's own recovery ends later.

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
     - ACT, REFpb, RFMpb, REFab, command port, same bank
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

Read and write data take one slot after RL or WL. tCCD must be 1, because a line's four commands go in consecutive slots. tRC is met by holding PRE until tRC - tRP after ACT when that is later than tRAS, and tRREFD is applied to the same bank as well. Both are stricter than the device needs.

A command decided in cycle d is timed with the set taken from ``grp_chn_timing`` at the last ``grp_chn_tset_load`` before d, or in the first cycle after reset. No command is decided in the cycle after a load or after reset.

Timing-set load
~~~~~~~~~~~~~~~

A load in cycle L restarts every interval still running at p0 of cycle L + 2 on the bus, and it then ends no earlier than its new length after that slot (DR11). The engine meets this with one hold timer: from cycle L + 2 on, no command is decided until the OR of every new length (which is at least the longest) has passed. The channel is quiesced at a load, so the wait costs no bandwidth.

Verification
------------

The unit testbench (``dv/unit/sched``) drives ``lbn_bank_engine`` with a model of the transaction queues that grants a bank only when it is not full, not blocked and was not granted in the previous cycle, and pushes one cycle after the grant. It adds random scrub and fill admissions, merge completions after random delays, read-fault blocks, random hold windows and random per-bank, urgent, RFM and all-bank refresh requests withdrawn in the cycle after their report. An independent checker times every DFI command against every rule of the table above at its programmed value, with the DR11 restart, and checks bank states, the line split, power states and PREA during a pending auto-precharge. A scoreboard keeps each bank queue in push order and checks every line start against its head (kind, column, open row, datapath start and payload), the queue flags, tail clears, reports, idle and stops in the cycle they rise. Each run also checks the unloaded ACT path, loads a random legal timing set with tRC above tRAS + tRP, performs two loads to larger sets right after a PRE and a REFpb with lines waiting for both banks, resets in mid-traffic with a push right after, and drains. It fails when any rule never binds at its minimum, when no interval is restarted, or when no RMW or auto-precharge line ran.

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

The bound checkers (``lbn_bank_engine_chk``, ``lbn_cmd_sched_chk``) assert bank-queue overflow and underflow, at most one ACT per cycle, no two column commands in one slot, NOP in every slot without a command, commands only in legal bank states, and the admission and command-port handshakes.
