Leoben-MC interface specification
=================================

Leoben-MC is one channel group of a stacked-DRAM base die. The group (``lbn_group``) contains eight independent channel controllers (``lbn_channel``), an APB register port with two timing sets, an error interrupt and a power-state port. Each channel serves one DRAM channel of 32 DQ plus 4 ECC DQ, eight banks and 512 B rows at 28.8 GB/s. The channel follows the minimally sorting controller of *PARE: A Power and Area-Efficient Memory Controller for High-Bandwidth DRAM* (sections V and VI). Its read and write queues hold 32 entries each and compare only bank and line addresses, a round-robin scan advances only on a grant, eight two-entry bank queues carry the commands, and a guard admits a row miss only to an empty bank queue.

This specification states what is seen at the ports and registers. The internal structure is described in ``channel.rst``.

Clocks and resets
-----------------

.. list-table::
   :header-rows: 1

   * - clock
     - frequency
     - reset
     - logic
   * - ``clk``
     - 450 MHz at the reset frequency code, lower after a frequency switch
     - ``rst_n``
     - eight channels, group registers, timing sets, power-state control, interrupt
   * - ``pclk``
     - up to 1 GHz, unrelated to ``clk``
     - ``presetn``
     - APB half of the register bridge

Both resets are asserted asynchronously and released synchronously to their own clock inside the group. The DRAM command clock (tCK = 1.111 ns, 900 MHz at the reset frequency code) lives in the PHY. The DFI-style interface runs on ``clk`` at a 1:2 ratio, so every controller cycle carries two command slots, p0 at DRAM clock 2c and p1 at DRAM clock 2c + 1 for controller cycle c.

``clk`` comes from a clock source outside the group, which the group asks for a frequency through the clock handshake (see Clock source). The controller clock and the DRAM clock change together and keep the 1:2 ratio, so every field that counts DRAM clocks or controller cycles keeps its meaning at any frequency. The frequency is named by a 5-bit code whose meaning is agreed between software, the clock source and the PHYs. The controller only compares codes.

Ports
-----

Every channel port of ``lbn_group`` is a packed array with one element per channel (index 0 to 7). Types are defined in ``lbn_pkg``.

.. list-table:: Group ports
   :header-rows: 1

   * - port
     - direction
     - width or type
     - description
   * - ``clk``, ``rst_n``
     - in
     - 1
     - controller clock and its active-low reset
   * - ``pclk``, ``presetn``
     - in
     - 1
     - APB clock and its active-low reset
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1
     - APB control
   * - ``paddr``
     - in
     - 16
     - APB byte address; bits 1:0 are ignored
   * - ``pwdata``, ``prdata``
     - in, out
     - 32
     - APB data
   * - ``pready``, ``pslverr``
     - out
     - 1
     - APB response
   * - ``irq``
     - out
     - 1
     - error interrupt, level, synchronous to ``clk``
   * - ``pwr_req``
     - in
     - ``pwr_state_e``
     - requested power state (active, power-down, self-refresh)
   * - ``pwr_state``, ``pwr_ack``
     - out
     - ``pwr_state_e``, 1
     - state common to all channels, and acknowledge of ``pwr_req``
   * - ``clk_req``
     - out
     - 1
     - clock-change request, level, from a flip-flop on ``clk``
   * - ``clk_req_freq``
     - out
     - ``freq_t`` (5)
     - frequency code requested, stable while ``clk_req`` is high
   * - ``clk_ack``
     - in
     - 1
     - acknowledge of the clock source, asynchronous, synchronized to ``clk`` by two flip-flops
   * - ``clk_freq``
     - in
     - ``freq_t`` (5)
     - frequency code in force, sampled while the synchronized ``clk_ack`` is high

.. list-table:: Per-channel upstream ports
   :header-rows: 1

   * - port
     - direction
     - type
     - description
   * - ``up_req_valid``, ``up_req_ready``
     - in, out
     - 1
     - request handshake
   * - ``up_req``
     - in
     - ``up_req_t``
     - ``write``, class ``critical`` (1 for a latency-critical read), line address ``addr`` (21 bits), ``tag`` (6 bits)
   * - ``up_wdata_valid``, ``up_wdata_ready``
     - in, out
     - 1
     - write-data handshake
   * - ``up_wdata``
     - in
     - ``up_wdata_t``
     - ``data`` (512 bits) and byte ``mask`` (64 bits, 1 writes the byte)
   * - ``up_rdata_valid``, ``up_rdata_ready``
     - out, in
     - 1
     - read-data handshake
   * - ``up_rdata``
     - out
     - ``up_rdata_t``
     - ``data`` (512 bits), ``tag``, ``beat`` index, ``error`` flag
   * - ``up_wrsp_valid``, ``up_wrsp_ready``
     - out, in
     - 1
     - write-response handshake
   * - ``up_wrsp_tag``
     - out
     - 6
     - tag of the write
   * - ``up_rd_credit``
     - out
     - 2
     - read-queue credits returned this cycle (0 to 2)
   * - ``up_wr_credit``
     - out
     - 2
     - write-buffer credits returned this cycle (0 to 3)
   * - ``up_init_busy``
     - out
     - 1
     - high from a core reset until initialization ends

.. list-table:: Per-channel DFI ports
   :header-rows: 1

   * - port
     - direction
     - type
     - description
   * - ``dfi_row_cmd_p0``, ``dfi_row_cmd_p1``
     - out
     - ``row_cmd_t``
     - row-bus command of slot p0 and p1
   * - ``dfi_col_cmd_p0``, ``dfi_col_cmd_p1``
     - out
     - ``col_cmd_t``
     - column-bus command of slot p0 and p1
   * - ``dfi_wrdata_en``
     - out
     - 1
     - a write beat is on ``dfi_wrdata`` this cycle
   * - ``dfi_wrdata``, ``dfi_wrdata_ecc``
     - out
     - 512, 64
     - write beat (two atoms) and its check bytes
   * - ``dfi_wrdata_mask``
     - out
     - 64
     - byte mask, 1 masks the byte (builds without ECC only, else 0)
   * - ``dfi_rddata_en``
     - out
     - 1
     - read-data enable, two cycles per line
   * - ``dfi_rddata_valid``
     - in
     - 1
     - a read beat is on ``dfi_rddata`` this cycle
   * - ``dfi_rddata``, ``dfi_rddata_ecc``
     - in
     - 512, 64
     - read beat (two atoms) and its check bytes
   * - ``dfi_reset_n``
     - out
     - 1
     - device reset, active low
   * - ``dfi_init_start``, ``dfi_init_complete``
     - out, in
     - 1
     - PHY initialization and frequency-change handshake
   * - ``dfi_frequency``
     - out
     - ``freq_t`` (5)
     - frequency code for the PHY, the same on every channel
   * - ``dfi_phymstr_req``, ``dfi_phymstr_ack``
     - in, out
     - 1
     - PHY-master (training window) handshake
   * - ``dfi_temp_rate``
     - in
     - ``temp_rate_e``
     - refresh rate demanded by the device temperature, synchronous to ``clk``

Upstream protocol
-----------------

A line is 128 B. The channel sees a 21-bit line address, split as row (bits 20 to 5), bank (bits 4 to 2) and column (bits 1 to 0), so four consecutive lines share one 512 B row and consecutive 512 B blocks fall in consecutive banks. The channel holds 256 MiB.

Requests use valid-ready and credits together. The slice starts with 32 read credits and 31 write credits per channel and sends a read only while it holds a read credit and a write only while it holds a write credit. The channel returns credits as counts on ``up_rd_credit`` and ``up_wr_credit``, in any cycle and without a handshake. A read credit comes back when the read leaves the read queue or is answered from the write buffer. A write credit comes back when the write's buffer line is freed, or at once when the write is merged into a queued write to the same line. At the end of any sequence of requests and completions the slice holds all 32 and 31 credits again.

Every write request is followed by exactly two write-data beats on ``up_wdata`` in request order, beat 0 (bytes 0 to 63 of the line) first. A beat may come with the request or any number of cycles later. The byte mask selects the bytes written. An empty mask is legal and writes nothing. The channel may hold ``up_wdata_ready`` low until the request of the beat has been accepted.

A write response (``up_wrsp``) carries the write's tag. It is sent once both beats of the write are in the write buffer and the write's order against every other request to its line is fixed, and responses come in write request order. Write tags need not be unique.

A read returns its line as two beats, beat 0 first, each with the read's tag, the beat index and an error flag. No beat of another line comes between them. Beat 1 of every line is valid in the cycle after beat 0 is accepted. The drain or a read-modify-write can only delay beat 0. The error flag belongs to the line, so both beats are flagged if either held an uncorrectable word. Lines of different reads may return in any order. Once ``up_rdata_valid`` is high, the beat and its fields stay stable until ``up_rdata_ready`` is high. A read tag stays busy from the read's acceptance until its second beat is accepted. A read whose tag is busy is held at the ingress until the tag is free, and is logged as a protocol error.

The ordering of requests that meet on one line or resource is stated in the section on ordering.

Read classes
~~~~~~~~~~~~

The ``critical`` bit of ``up_req`` gives the class of a read, 1 for a latency-critical read and 0 for an ordinary one. While ``QOS_CTRL.PRIO_EN`` is set, the read queue grants its eligible critical reads ahead of its eligible ordinary ones, and the line start of the bank engine starts critical read lines ahead of ordinary ones and holds younger write lines for them. A run limit keeps the ordinary reads moving in both places (see Scan and grant, and Line start with classes). The class matters for reads only. A write's class is accepted and ignored, and a forwarded read never enters the read queue, so its class has no effect.

Both classes share the 32 read credits. A read credit comes back when the read is pushed into its bank queue, well before its data returns, so under load a critical read waits only a short time for a credit. Which of the slice's requests takes a returned credit is decided by the slice's own arbiter. Lines of reads of different classes return in any order, as lines of any two reads do.

Priority changes the order in which the read queue grants its eligible reads and the order in which head lines start their column commands. It does not change which reads are eligible, bank admission, the row-hit guard, the streak limit, the page-policy hints, the choice between reads and writes in the read queue, the write drain, the epoch age, the order of lines within a bank queue, row commands, the page policy, the read return, the order of requests to one line or the credits. A critical read therefore still waits for a drain in progress, for the hits admitted ahead of a miss, for the lines already in its bank queue and for every older request to its line, and the drain is never interrupted for it. The wait bound of the transaction queues holds for both classes, with the terms that the classes add.

DFI and PHY
-----------

The controller drives two row-bus and two column-bus slots every cycle and has no backpressure from the PHY. Idle slots carry ``ROW_NOP`` and ``COL_NOP``. A constraint of N DRAM clocks between two commands in slots a and b of cycles ca and cb holds when (2 cb + sb) - (2 ca + sa) is at least N.

A line is four 32 B atoms, each one column command of BL8 on 32 DQ, which takes one DRAM clock. A line's four column commands go in four consecutive slots, starting in either slot, with atom columns 4 c + 0 to 4 c + 3 for line column c. Only the fourth may carry auto-precharge (``COL_RDA``, ``COL_WRA``). Data crosses the DFI as whole 512-bit beats aligned to the controller clock: beat 0 holds atoms 0 and 1 (bits 255 to 0 are atom 0) and beat 1 holds atoms 2 and 3, whichever slot the line started in.

.. list-table:: PHY data timing
   :header-rows: 1

   * - transfer
     - cycle, for a line whose first column command is in cycle c, slot s
   * - write beat k taken from ``dfi_wrdata`` with ``dfi_wrdata_en``
     - c + ``dfi_t_wrdata`` + k, with ``dfi_t_wrdata`` at most floor((WL - 1) / 2)
   * - ``dfi_rddata_en`` asserted
     - c + ``dfi_t_rddata_en`` and the next cycle
   * - read beat k delivered with ``dfi_rddata_valid``
     - c + 1 + ceil((RL + s + 2) / 2) + k, which is c + 10 + k at RL = 15

The check byte of 64-bit word w of a beat is ``dfi_wrdata_ecc[8 w + 7 : 8 w]`` (likewise for read data). The PHY model of the testbench keeps exactly these latencies. A PHY with other latencies is supported as long as ``dfi_t_wrdata`` and ``dfi_t_rddata_en`` of the timing set match it. Both are fields of the timing set, so they change together with RL and WL at a timing-set update. Read data must arrive no earlier than the cycle given above and within ``rd_timeout`` cycles after it, or the channel takes a read fault. The extra latency must be a whole number of controller cycles, the same for lines started in either slot, because the channel keeps one return offset for both.

Initialization and frequency handshake
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dfi_init_start``, ``dfi_init_complete`` and ``dfi_frequency`` carry two handshakes with one set
of rules for the PHY. ``dfi_frequency`` is the same on every channel and is stable while
``dfi_init_start`` is high, except after a core reset or a refused change, where it returns to the
code in force while ``dfi_init_start`` is still high.

- While ``dfi_init_start`` is high, the PHY may accept by lowering ``dfi_init_complete``. It must
  do so when ``clk`` changes, in its first cycle at the new clock.
- A PHY that has accepted keeps ``dfi_init_complete`` low until it has seen ``dfi_init_start``
  fall, then locks for the code on ``dfi_frequency`` at that moment and raises
  ``dfi_init_complete`` once it is locked. A new rise of ``dfi_init_start`` before it is locked
  counts as accepted.
- A PHY that has not accepted keeps ``dfi_init_complete`` high and stays at its frequency.
- After initialization ``dfi_init_complete`` does not rise while ``dfi_init_start`` is high. At
  initialization the PHY may raise it before the fall, and the channel takes it only from the
  time given below.

At initialization ``dfi_init_start`` is high from the core reset, with the reset code on
``dfi_frequency``. It falls in the cycle after ``grp_chn_clk_ready`` rises (see Clock source). If
it is low from cycle c, initialization step 1 ends at the first ``dfi_init_complete`` high in cycle
c + 2 or later, so that a completion given before the PHY saw the fall is never taken.

A frequency change starts with ``dfi_init_start`` rising after initialization, with the new code
on ``dfi_frequency``. Every channel's device is in self-refresh by then, and no command is sent
until the handshake has ended and ``dfi_init_complete`` is high again.

.. list-table::
   :header-rows: 1

   * - step
     - controller
     - PHY
   * - request
     - ``dfi_init_start`` and ``dfi_frequency`` change in the same cycle
     - accepts by lowering ``dfi_init_complete`` in cycle r + max(``ACCEPT_MAX``, 3) at the latest, where r is the first cycle with ``dfi_init_start`` high
   * - change
     - changes ``clk`` (see Clock source), then lowers ``dfi_init_start``
     - keeps ``dfi_init_complete`` low
   * - lock
     - waits for ``dfi_init_complete``
     - raises ``dfi_init_complete`` once locked at the new frequency

When the group's ``dfi_init_start`` changes from cycle c, the group takes ``dfi_init_complete``
again only from cycle c + 3, because an answer needs that long for the round trip through the
registers on both sides. With M = max(``ACCEPT_MAX``, 3), the group takes the accept in the first
cycle from r + 3 to r + M in which every PHY shows ``dfi_init_complete`` low, so an ``ACCEPT_MAX``
below 3 acts as 3. A PHY that is still high in cycle r + M has refused, and the switch is refused
in cycle r + M + 1. ``dfi_frequency`` returns to the code in force from cycle r + M + 2,
``dfi_init_start`` is low from cycle r + M + 3, and the clock is not changed. A PHY that accepts
after the limit, even in the cycle of the refusal, relocks at the code in force under the rules
above. After a fall the group waits until every PHY shows ``dfi_init_complete`` high. The PHY keeps
its training per frequency, so no training window is needed after a change. A PHY that wants one
requests it as usual once the change has ended.

Clock source
------------

The group asks the clock source for a frequency through a four-phase handshake. ``clk_ack`` and
``clk_freq`` are asynchronous to ``clk`` and each pass through two flip-flops, so the group sees a
change two or three cycles after it is made.

1. The group raises ``clk_req`` with the code on ``clk_req_freq``. It does so only after it has seen
   ``clk_ack`` low for three cycles in a row, so that no acknowledge is still in its synchronizer.
2. The source takes the request when it sees ``clk_req`` high with ``clk_ack`` low. It changes
   ``clk`` without a glitch (the clock may stop for a while, but no phase is shortened), sets
   ``clk_freq`` to the new code and then raises ``clk_ack``. A request for the code already in
   force is acknowledged without touching the clock.
3. The group takes ``clk_freq`` in the first cycle in which it sees ``clk_ack`` high and has seen
   the same code for two cycles, and lowers ``clk_req`` in the next cycle.
4. The source lowers ``clk_ack``, and only after it has seen ``clk_req`` low.

The source must see each change of ``clk_req`` within 32 cycles of ``clk``. Once it has taken a
request, it finishes that change even if ``clk_req`` falls early, which only a core reset does.
``clk_freq`` changes only between the source taking a request and raising ``clk_ack``. The group
acts on an acknowledge only while it waits for one. An acknowledge that comes at any other time is
a late answer to a request cut short by a core reset, and is ignored.

If the code taken at the acknowledge is not the code requested, the acknowledge belonged to a
change that the source took before a core reset. The group then lowers ``clk_req``, waits until it
has seen ``clk_ack`` low for three cycles and asks again.

After a core reset ``clk_req`` is low for at least 32 cycles, so the source has seen it low before
the group asks again. The group then waits until it has seen ``clk_ack`` low for three cycles and
always runs the handshake for the reset code, which costs only the handshake when the clock is
already there. It does not decide from ``clk_freq`` alone whether a change is needed, because a
source that took a request just before the reset still reports the old code with ``clk_ack`` low
(see Model checking of the frequency switch). When it has seen ``clk_ack`` low again after a
matching acknowledge, the group raises ``grp_chn_clk_ready`` and the channels go on with
initialization, so initialization always runs at the reset frequency and its fixed waits hold.

Device
------

Commands
~~~~~~~~

.. list-table:: Row bus (``row_cmd_t``: op, bank, row)
   :header-rows: 1

   * - op
     - code
     - fields used
     - action
   * - ``ROW_NOP``
     - 0
     - none
     - no command
   * - ``ROW_ACT``
     - 1
     - bank, row
     - activate a row
   * - ``ROW_PRE``
     - 2
     - bank
     - precharge one bank
   * - ``ROW_PREA``
     - 3
     - none
     - precharge every bank
   * - ``ROW_REFPB``
     - 4
     - bank
     - per-bank refresh, bank closed
   * - ``ROW_REFAB``
     - 5
     - none
     - all-bank refresh, every bank closed
   * - ``ROW_RFMPB``
     - 6
     - bank
     - per-bank refresh management, bank closed
   * - ``ROW_MRW``
     - 7
     - row
     - mode-register write, address in row[15:8], value in row[7:0]
   * - ``ROW_PDE``, ``ROW_PDX``
     - 8, 9
     - none
     - power-down entry and exit, every bank closed
   * - ``ROW_SRE``, ``ROW_SRX``
     - 10, 11
     - none
     - self-refresh entry and exit, every bank closed

.. list-table:: Column bus (``col_cmd_t``: op, bank, col)
   :header-rows: 1

   * - op
     - code
     - action
   * - ``COL_NOP``
     - 0
     - no command
   * - ``COL_RD``, ``COL_RDA``
     - 1, 2
     - read one atom of the open row; RDA precharges after it
   * - ``COL_WR``, ``COL_WRA``
     - 3, 4
     - write one atom of the open row; WRA precharges after it

Mode registers
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - address
     - name
     - value
   * - 0x01
     - ``MR_RL``
     - read latency in tCK
   * - 0x02
     - ``MR_WL``
     - write latency in tCK
   * - 0x03
     - ``MR_WR``
     - write recovery in tCK
   * - 0x04
     - ``MR_DATA``
     - bit 0 enables the data mask, bit 1 enables the ECC lanes
   * - 0x05
     - ``MR_REF``
     - refresh options, written 0

The device uses the latencies of its mode registers. Initialization writes them from the active timing set, and the channel keeps the values it wrote to ``MR_RL``, ``MR_WL`` and ``MR_WR``. A timing-set update writes again each of the three whose value in the new set differs from the kept one (see Timing-set update).

Timing
~~~~~~

Timing registers count DRAM clocks. Reset values come from the device's table in ns, with minimum intervals rounded up and maximum intervals (tREFIpb, tREFI) rounded down, because a refresh interval rounded up falls one refresh behind every 1,755 intervals.

The controller meets every interval below at DRAM-clock resolution. A timing set must keep these rules, and the group refuses an apply of a set that breaks one of them (see Timing sets and apply).

- ``T_CCD`` must be 1, because the four column commands of a line go in consecutive DRAM clocks.
- ``T_RFC_PB``, ``T_RFM_PB`` and ``T_RFC_AB`` must be at least 6, because a refresh request is withdrawn only in the cycle after its command is reported.
- ``T_RFC_AB`` must be below 8 x floor(``T_REFI_PB`` / 4), which is 8 x tREFIpb_eff at ``TEMP_RATE_4X`` (872 at the default), and below floor(``T_REFI`` / 4), which is tREFI_eff at ``TEMP_RATE_4X``. Otherwise each REFab of quiesce step 3 lets a new tick reach every bank, and step 3 cannot end.
- ``T_WRDATA`` must be 3 to 17 and at most floor((``T_WL`` - 1) / 2), and ``T_RDDATA_EN`` must be at least 1 (see DFI and PHY and Datapath).

A timing set also holds the three DFI latencies of the channel, ``dfi_t_rddata_en``, ``dfi_t_wrdata`` and ``dfi_t_rdlat_max``, in controller cycles.

.. list-table::
   :header-rows: 1

   * - parameter
     - ns
     - tCK
     - constrains
   * - tRC
     - 45
     - 41
     - ACT to ACT, same bank
   * - tRAS
     - 29
     - 27
     - ACT to PRE, same bank
   * - tRP
     - 16
     - 15
     - PRE to ACT or refresh, same bank
   * - tRCD (read), tRCD (write)
     - 16, 6
     - 15, 6
     - ACT to RD, ACT to WR, same bank
   * - RL, WL
     - 16, 10
     - 15, 9
     - RD to read data, WR to write data
   * - tRRD
     - 2
     - 2
     - ACT to ACT, different banks
   * - tFAW
     - 16
     - 15
     - window holding at most four ACTs
   * - tCCD
     - 1.11
     - 1
     - column command to column command
   * - tWTR
     - 3
     - 3
     - end of write data to RD
   * - tRTP
     - 3.5
     - 4
     - RD to PRE, same bank
   * - tWR
     - 20
     - 18
     - end of write data to PRE, same bank
   * - tRTRS
     - 1
     - 1
     - bus turnaround between read and write data
   * - tRREFD
     - 8
     - 8
     - REFpb to ACT or REFpb of another bank
   * - tRFCpb
     - 280
     - 252
     - REFpb to any command to that bank, PREA, PDE and SRE included
   * - tRFCab
     - 380
     - 342
     - REFab to any command
   * - tRFMpb
     - 200
     - 180
     - RFMpb to any command to that bank, PREA, PDE and SRE included
   * - tMRD
     - 10
     - 9
     - MRW to any command
   * - tXP
     - 7.5
     - 7
     - PDX to any command
   * - tXS
     - 390
     - 351
     - SRX to any command
   * - tREFIpb
     - 487.5
     - 438
     - average interval between per-bank refreshes of the channel
   * - tREFI
     - 3,900
     - 3,510
     - average interval between all-bank refreshes

The device also requires these fixed values, which are not programmable.

.. list-table::
   :header-rows: 1

   * - parameter
     - value
   * - reset low after the PHY initialization completes
     - 900 tCK
   * - reset high to the first command
     - 1,800 tCK
   * - activation limit per bank (RFM)
     - 192 counted activations; each ACT counts +1, each refresh of the bank -80, each RFMpb -96, never below 0
   * - self-refresh minimum residency
     - tXS

Build options
-------------

``ECC_EN``, ``GUARD_EN``, ``RFM_EN`` and ``COUNTERS_EN`` are parameters of ``lbn_group``, all 1 by default. The build-option register reports them. ``ROW_SIG_W``, also a parameter of ``lbn_group``, sets the width of the row signature of the transaction queues (2 by default, 1 to 16). The signature of a request is the low ``ROW_SIG_W`` bits of its row. The width changes which requests take a false hit and have a push refused, and which writes are held behind a read of another row, which neither a port, a counter nor the build-option register shows. It never changes the data returned or the order of requests to one line.

.. list-table::
   :header-rows: 1

   * - option at 0
     - removed
     - visible change
   * - ``ECC_EN``
     - Hsiao codec, read-modify-write, patrol scrubber, poison bits, initialization fill
     - ECC lanes driven 0, partial writes use ``dfi_wrdata_mask``, ``MR_DATA`` enables the data mask, ECC status reads 0
   * - ``GUARD_EN``
     - row-hit guard and streak limit
     - any bank queue with space admits a row miss
   * - ``RFM_EN``
     - activation counters and RFMpb
     - no RFMpb is issued
   * - ``COUNTERS_EN``
     - performance counters
     - counter registers read 0

Ordering
--------

A channel keeps the order of reads and writes to one line with a single
line-address compare per request against both transaction queues. The compare
takes place in the hazard decision (pipeline stage 1), and that decision is the
order point of the request. Requests reach their order point at most one per
cycle, in the order in which the request port accepted them. A read returns, for every
byte, the data of the newest write to that byte whose order point precedes the
read's own, whether that write still sits in the write buffer, waits in a bank
queue or has reached the device. Two requests to different lines are never
ordered against each other.

The compare against the write queue uses the full 21-bit line address (row,
bank and the two column bits), which every write entry keeps in flops, because
four lines share one row and bank and a row and bank compare alone would
forward data between them. The compare against the read queue uses the bank,
the two column bits and the row signature (see the transaction queues). A read
of another row with the same signature holds a write as a read of the line
would, so it can delay the write and never reorders it.

Hazard decision
~~~~~~~~~~~~~~~

A read is compared against the write queue. A write, and a scrub correction,
is compared against both queues. Every compare against the write queue is
qualified by the newest-for-line bit, so at most one write entry per line can
match. A write entry is *granting* in the cycle in which the scan grants it
(stage 2) and *granted* in the following cycle (stage 3), whether its push
goes ahead or the queues cancel it (see the transaction queues). The entry
leaves the write queue at the end of a push that goes ahead and stays queued
after a cancelled one. An unpinned write that coalesces into a granting entry
cancels its push.

The compare sees the queues as they stand at the start of the cycle, so a
granted entry still matches in its push cycle. A request that finds a granted
write W is held in stage 1 for exactly that cycle. In the next cycle it is
decided without W if the push went ahead, or with W as a queued entry if it
was cancelled. Likewise a read in its push cycle still holds a write to its
line for that cycle.

.. list-table:: Outcome of the hazard decision
   :header-rows: 1
   :widths: 12 30 58

   * - request
     - finds
     - outcome
   * - read
     - no write to the line in the write queue
     - Normal read. It is ordered behind every write to the line already in
       the bank queue, because bank queues are FIFO.
   * - read
     - write W whose full-mask bit is set
     - Forwarded from the buffer line of W with no device access. W is pinned
       until the read's line is returned, and the read-queue credit is
       returned at once.
   * - read
     - write W whose full-mask bit is clear
     - Device read linked to W. At the output, the bytes under the mask of W
       are taken from W's buffer line. W is pinned until the read's line is
       returned, and the read takes over W's dependency.
   * - read
     - write W with three pins
     - Held in stage 1 until one of the pins is released.
   * - write
     - a read in the read queue with the same bank, column and row signature
     - Held in stage 1 until no such read is left in the read queue.
   * - any
     - a granted write W
     - Held in stage 1 for one cycle.
   * - write
     - W unpinned
     - Coalesced into W under its own mask. The write-buffer credit is
       returned at once. A granting W has its push cancelled.
   * - write
     - W pinned
     - New entry that depends on W. A dependency on a granting W is cleared
       only by a push of W that goes ahead.
   * - write
     - no write to the line
     - New entry with no dependency.
   * - scrub correction
     - W unpinned
     - Dropped, because W rewrites the line with fresh check bits.
   * - scrub correction
     - any other case
     - As a write with an empty mask, on the reserved write-buffer line.

The hold of a read and the hold of a write apply before the match is used, so
a held request is decided again, against the tables of that later cycle, when
its hold ends.

Write-queue entry state
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table:: Per-entry ordering state, all in flops
   :header-rows: 1
   :widths: 22 39 39

   * - field
     - set
     - cleared
   * - newest-for-line
     - when a write or a scrub correction takes a new entry
     - on the matched older entry in the same cycle, whether or not the new
       entry depends on it
   * - full-mask
     - when both beats of a write with an all-ones mask are written into the
       entry
     - when the entry is freed
   * - fill-pending
     - at the hazard decision, on the new entry or on the entry that the write
       coalesces into
     - when both data beats and both mask words of that write are written
   * - dependency index and valid
     - at insert, as given by the decision table
     - when the named entry is pushed (stage 3), never on a cancelled push
   * - pin count (0 to 3)
     - incremented by a read that is forwarded from or linked to the entry
     - decremented when that read's line has been returned

The full-mask bit is conservative. Two partial writes whose masks together
cover the line leave it clear, so a later read is linked rather than forwarded
and the entry runs as a read-modify-write. Both outcomes return correct data.

An entry with fill-pending set is not eligible for the scan. Without this, a
write granted and drained before the beats of a write coalesced into it loses
those bytes, and the late beats land in a line that may already belong to
another write.

A dependency on a write that is granting is written into the entry flops in
that cycle and is cleared in the next cycle only if the write's push goes
ahead, so it stays when the guard cancels the push. This holds for the
dependency that a linked read takes over as well. No request is decided
against a granted write, because the ingress holds it for that cycle, so no
dependency is written on an entry in the cycle that stage 3 clears it.

A write has a dependency only on the entry it matched. The queued entries of
one line form a chain in which each depends on the one before it. A
linked read takes over the dependency of its write and is therefore granted
after the write that its own write waits for, so its device read follows that
write in the bank queue.

Ingress holds
~~~~~~~~~~~~~

Four conditions stop a request at the ingress. Stage 0 keeps the next request
while stage 1 is held.

.. list-table:: Ingress holds
   :header-rows: 1
   :widths: 30 70

   * - condition
     - the request waits until
   * - any request behind a write or a scrub correction
     - both data beats and both mask words of that write are written. The
       next request moves to stage 1 at the end of the following cycle.
   * - a read whose matching write has three pins
     - one of those pins is released
   * - a write or scrub correction that finds a read in the read queue with
       its bank, column and row signature
     - no such read remains in the read queue
   * - a request that finds a granted write (stage 3)
     - the next cycle

The first hold means that no hazard decision ever meets an entry whose data is
outstanding, so the full-mask bit is always final when a read is decided. Data
beats of a write are accepted from the cycle after its hazard decision. The
second hold can always end, because linked and forwarded reads release their
pins without passing the ingress. The third hold keeps a later write from
reaching the device, or the buffer line of a linked read, before an older read
of the line. Every request behind the held write waits with it, critical reads
included, so the reads that hold a write are scanned as critical while a
critical read is queued (see Scan and grant). The fourth hold lasts one cycle, because the scan never grants
an entry of the bank whose entry is in stage 3, so the same entry cannot be in
stage 3 again in the next cycle.

Bank queue order and read-modify-write
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Once granted, a transaction keeps its place in the FIFO of its bank, and only
the head of a bank queue issues. With ECC built in, a write whose full-mask
bit is clear runs as a read-modify-write at the head: the device read, the
merge of the decoded data into its buffer line under the inverse of the mask
read from the mask RAM, and the write of the whole line. Every later
transaction to the line sits behind it in the same bank queue, so the line is
held against later accesses without further logic. A read linked to the write
may sit ahead of it or behind it in the bank queue, and both orders return the
same bytes because the merge at the output takes the write's bytes from the
buffer line in either case.

A buffer line is freed when its write has been written to the device and its
pin count is zero, whichever comes last.

Scrub correction
~~~~~~~~~~~~~~~~

The patrol scrubber issues a correction as a read-modify-write with an empty
mask through the same hazard decision as a write. A correction that is not
dropped takes write-buffer line 31, which is reserved for it. Both mask words
of that line are written with zeros as its fill, and the entry is fill-pending
until they are written. The read-modify-write then reads the mask RAM like any
partial write. A later write to the line may coalesce into the correction,
which then carries that write's bytes, and a later read may link to it. The
scrubber issues the next correction only when line 31 is free, and the free of
line 31 returns no upstream credit.

A correction rewrites what the device holds when its read-modify-write runs,
so it never writes back old data.

Uncorrectable words
~~~~~~~~~~~~~~~~~~~

In a read-modify-write, a word that the mask does not fully cover and that
decodes as uncorrectable is written back with a poison check byte. Every later
read of the word returns its line with the error flag on both beats, until a
write covers the whole word. A read linked to a write returns its line with
the error flag when a word that the merge does not fully supply decoded as
uncorrectable.

Write responses
~~~~~~~~~~~~~~~

A write is answered once its order is fixed (its hazard decision) and both of
its data beats and both mask words are written. A coalesced write is answered
like any other. Responses leave in write request order, exactly one per write.
A scrub correction has no response.

At the port this means that ``up_wrsp_valid`` for a write rises no earlier than
the cycle after the handshake of the write's second data beat on ``up_wdata``.
Whatever the level of ``up_wrsp_ready``, the response is valid in exactly that cycle,
or in the cycle after the previous response's handshake if that is later.
No data beat is taken before the hazard decision, so the rule holds for a write
that is held at its decision, coalesced or given a new entry.

Credits and tags
~~~~~~~~~~~~~~~~

.. list-table:: Credit returns
   :header-rows: 1
   :widths: 20 50 30

   * - credit
     - returned
     - count per cycle
   * - read queue
     - at the hazard decision of a forwarded read, otherwise when the read is
       pushed into its bank queue (stage 3, a push that goes ahead)
     - 0 to 2
   * - write buffer
     - at the hazard decision of a coalesced write, otherwise when the line is
       freed
     - 0 to 3

Three write credits can return in one cycle: a write coalescing in stage 1, a
line whose drain completes with no pins, and a line whose last pin is released
by the output.

A tag is busy from the acceptance of its read until the read's second beat has
been returned. A read whose tag is busy is held at the ingress and logged as a
protocol error. The read buffer is indexed by tag, so no two outstanding reads
share a slot.

Meeting points
~~~~~~~~~~~~~~

.. list-table:: Requests meeting on one address or resource
   :header-rows: 1
   :widths: 25 75

   * - resource
     - outcome
   * - same line, read after write
     - The read returns the newest write before it, by forwarding, a linked
       merge or bank queue order.
   * - same line, write after read
     - The write waits at the ingress while the read is in the read queue.
       After that the read is ahead of it in the bank queue, or forwarded from
       a pinned line that the write cannot change.
   * - same line, write after write
     - Coalesced, or a new entry granted after the older one. The device
       receives the bytes in request order.
   * - same line, read after read
     - Both return the data as of their own order points. Their return order
       is free.
   * - same row and bank, different column
     - No hazard. Order free.
   * - same bank, different rows
     - Bank queue order follows the grant order, which is free.
   * - same write-buffer line
     - Later writes coalesce while the line is unpinned, and a coalesce into a
       granting write cancels its push. Pinned lines are never written by the
       upstream.
   * - same tag
     - Second read held at the ingress until the first one's second beat has
       been returned.
   * - credits
     - Returned as a count per cycle, as in the credit table.
   * - read-buffer slot
     - One slot per tag. Reuse follows the tag rule.
   * - read data and write responses
     - Free relative to each other. Read data returns in any line order, and
       write responses in request order.

Model checking
~~~~~~~~~~~~~~

The rules above were checked with two Murphi models before the hazard RTL was
written. ``model/lbn_order_msg.m`` models the units as messages (request,
decision with coalesce, link, forward and pin, write data, grant, bank queue
issue, drain, read-modify-write with a double-bit error variant, scrub
correction, return, pin release and the free of tags, lines and credits). A
message that the receiving state does not expect is an error.
``model/lbn_order_pipe.m`` models the hazard pipeline cycle by cycle: the
ingress register (stage 0), decision and insert (stage 1), scan with a
registered grant (stage 2) and entry read, bank queue write and dependency
clear (stage 3), with data beats that may arrive any number of cycles late.
There the bank queue head and the output of forwarded lines act between clock
edges, each at most once per cycle.

The pipeline model follows the queues with row signatures. The guard may
refuse the push of a granted write whether or not the bank queue holds a line,
because its hit may have been predicted from a signature only. The entry then
stays queued, and the dependency clear, the granting test of the insert path
and the newest-for-line update act only on an accepted push. A write that coalesces
into the entry picked in the same cycle makes it fill-pending, which refuses
its push. As in the queues, a request whose compare finds the write in stage 3
is held for that cycle, and a read in stage 3 still holds a write to its
line. Each read is given at its request a signature that either differs
from the other line's or equals it. A read whose signature equals the other
line's holds writes to both lines, as a false WAR match does.

Both models run a read-modify-write, and a device read together with the
return of its line, as one step. Nothing else can touch the line between those
phases, because later accesses to it wait in the bank queue and the bytes of a
pinned buffer line cannot change.

Both models check:

* every read returns, for each byte, the newest write before its order point
  (a ghost copy of the expected contents, taken at the order point)
* after quiescence the device contents equal the ghost copy, so every write
  reached the device in request order
* every request completes exactly once and write responses leave in order
* credits and pins are conserved, every dependency names a queued write of the
  same line, and a queued line has exactly one newest entry
* no buffer data or mask word is read before it was written (the models leave
  free entries undefined, and the checker stops on a read of an undefined
  value)
* no deadlock

The message model has no cycle apart from the restart of the workload after
quiescence. The pipeline model also cycles through a refused push and a new
grant of the same entry, which the guard can repeat only while another row
holds the bank queue or after the bank's tail row has changed. In both models
a deadlock shows as a state with no enabled rule, which the checker reports.
Quiescence was also shown reachable from every state, as a liveness property:
in the message model at a reduced size (three reads and two writes), and in
the pipeline model at the size in the table below, with refused pushes and
signature matches. The property is
checked on a copy of the model with a ``liveness`` rule added, because it
takes the pipeline model's run close to the five-minute limit of
``make model``.

.. list-table:: Model sizes and results
   :header-rows: 1
   :widths: 46 27 27

   * - parameter
     - message model
     - pipeline model
   * - lines (one row and bank, two columns)
     - 2
     - 2
   * - bytes per line
     - 2
     - 2
   * - write-buffer lines (one reserved for scrub)
     - 3
     - 3
   * - read-queue entries
     - 2
     - 2
   * - bank queues
     - 1, depth 2
     - 1, depth 2
   * - tags
     - 3
     - 2
   * - pin limit
     - 2
     - 2
   * - writes, reads, scrub corrections, double-bit errors
     - 3, 3, 1, 1
     - 2, 2, 1, 0
   * - refused pushes, signature WAR matches
     - none
     - any write push, any read
   * - states
     - 5,025,671
     - 3,690,001
   * - run time, two threads
     - 89 s
     - 227 s

``make model`` generates each verifier with rumur, compiles it with
``cc -O2 -mcx16`` and runs it. A model passes when the verifier reports no
error and exits with status zero. The run times above were taken with the
verifier limited to two threads (``rumur --threads 2``), the pipeline model's
on the shared build machine at a load average of about 45.

Each amended rule has a constant at the top of its model. Setting it back
restores the earlier rule, and the checker then reports the
counterexample below. Every counterexample is a directed test, either a case
of ``dv/tests/cases/order_directed.txt`` or a top-level test of its own.

.. list-table:: Earlier rules and their counterexamples
   :header-rows: 1
   :widths: 30 50 20

   * - constant set back
     - counterexample
     - directed test
   * - ``COMPARE_COLUMN``
     - Full write to column 0, then a read of column 1 of the same row and
       bank is forwarded the write's data.
     - column_compare
   * - ``NEWEST_QUALIFIES``
     - Full write W1, forwarded read (pins W1), partial write W2 (new entry),
       read. The read is forwarded from W1 and misses W2's bytes.
     - newest_for_line
   * - ``FILL_PENDING``
     - Partial write decided, then granted and drained before its beats. The
       beats arrive for a line that has left the write queue.
     - fill_pending_coalesce, fill_pending_new_entry
   * - ``INSERT_SEES_GRANT``
     - Second write to a line decided in the cycle the first one's registered
       grant acts. Its dependency never clears and a later linked read
       deadlocks. A read linked to a write whose dependency clears in that
       cycle takes over the same stale dependency.
     - grant_meets_insert, grant_meets_inherited_dependency
   * - ``NEWEST_CLEARED_ON_INSERT``
     - Second write decided in the cycle the first one is granting takes no
       dependency, and both entries keep the newest bit for one cycle. The
       ingress hold keeps any request from being decided in that cycle, so no
       data goes wrong, but the one-newest-entry invariant breaks.
     - grant_meets_newest
   * - ``SCRUB_RULE`` 0 (mask word read, never written)
     - Scrub correction granted at once. Its merge reads mask words left by
       an earlier user of line 31.
     - scrub_after_reset
   * - ``SCRUB_RULE`` 1 (merge mask forced to zero)
     - Write coalesced into a queued scrub correction is overwritten by the
       old device data. A read linked to the correction merges mask words
       never written for it.
     - scrub_coalesce, scrub_linked_read
   * - ``SCRUB_MASK_ZEROED`` (pipeline model)
     - Same as ``SCRUB_RULE`` 1.
     - scrub_linked_read
   * - ``READ_RETURN_MAX`` 1
     - Forwarded read decided in the cycle a read of another line is granted.
       A one-bit return drops a credit.
     - read_credit_pair
   * - ``WRITE_RETURN_MAX`` 2
     - Coalesce, drain of an unpinned line and last pin release in one cycle.
       A count of 0 to 2 drops a credit. Found with one line, five
       write-buffer lines, four writes and one read.
     - write_credit_triple
   * - ``PUSH_FOLLOWS_ACCEPT`` (pipeline model)
     - Full write W1 is picked, and partial write W2 to its line is decided
       in the pick cycle. W2 takes a new entry without a dependency and clears
       W1's newest bit. W1's push is refused and W2 is pushed first, leaving
       W1 queued with no newest entry and its older bytes to follow W2's.
     - ``top_queue_dr16_cancel_narrow_sig``
   * - ``PICK_COALESCE_CANCELS`` (pipeline model)
     - Write W2 coalesces into write W in the cycle the scan picks W, and W
       is pushed anyway. W2's beats arrive for a line that has left the write
       queue.
     - ``top_queue_dr17_pick_coalesce``

Neither model has a scan order. In the message model the rules ``grant read``
(one per tag) and ``grant write`` (one per write-buffer line) are enabled for
every queued entry without a dependency while the bank queue has room. In the
pipeline model each clock edge takes ``clock, read granted`` for any read that
``read_eligible`` admits, ``clock, write granted`` for any write that
``write_eligible`` admits, or ``clock`` with no grant. The read classes, with
their two pointers, run limit and hold boost, only choose among these grants,
so the models need no change for them.

The models leave out:

* refresh, power-down, training and the row-hit guard, because none of them
  reorders the transactions of one bank queue (the scan is free to grant any
  eligible entry, which covers every scan policy)
* more than one bank, because lines in different banks never meet
* byte masks finer than one 64-bit word (a model byte stands for one ECC word),
  so the poisoning of partly covered words is not checked
* the channel read fault, the issued-read FIFO and read-data backpressure
* double-bit errors in the pipeline model (the message model covers them)
* a pin limit of three (both models use two, with a third read held in the
  message model only, because the pipeline model has two reads)
* refused pushes of reads, which only delay the read, and refused pushes and
  signature matches in the message model
* the row-hit prediction itself, because the model has one row, so a refused
  push stands for a line of another row that holds the bank queue
* the three-credit case in the main configuration, which has too few
  write-buffer lines for it (the separate run in the table finds it)
* the exact cycle in which a write's data beats may first be accepted, beyond
  the rule that none is accepted before its hazard decision

Ingress
-------

The ingress (``lbn_ingress``) takes upstream requests and their write data, decides for each request how it meets the requests already queued for its line, and inserts it into the transaction queues. It owns the write-buffer free list, the pin counts of the write-buffer lines, the 64-bit read-tag busy vector, the write-response FIFO and the credit counts. The decision itself is made by ``lbn_hazard``, which is instantiated inside the ingress and holds the pin counts.

A request passes two registers. The request register (stage 1) holds the request being decided. A holding register in front of it takes one further request while stage 1 waits, so ``up_req_ready`` comes from a flop and the port still takes one request per cycle.

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - 0
     - upstream handshake, into the request register or, while it is occupied, the holding register
   * - 1
     - line lookup on ``ing_txq_lookup_s1``, decision, insert or forward, first write beat

Request acceptance
~~~~~~~~~~~~~~~~~~

``up_req_ready`` is high when the holding register is empty, the first cycle after reset has passed, ``mnt_ing_busy`` is low, and no scrub correction is waiting while line 31 is free (see below). The holding register fills only when a request arrives while stage 1 is still occupied. A read leaves stage 1 in its decision cycle. A write leaves it in the cycle its second beat is written, so the next request is decided no earlier than the cycle after that beat. No other decision is taken while a write waits for its beats. A request that is held (action ``HZ_HOLD``) stays in stage 1 and is decided again in every cycle.

``ing_mnt_busy`` is high while stage 1, the holding register or the forwarding register holds a request.

Decisions
~~~~~~~~~

The queue answers the lookup in the same cycle from the entries as they stand at the start of the cycle. ``txq_ing_rd_match_s1`` shows the reads in the read queue with the line's bank, column and row signature, and ``txq_ing_wr_match_s1`` shows the newest write W to the line in the write queue with its full-mask bit and dependency. Entries in their push cycle are included, and ``txq_ing_wr_granted_s1`` is set when W is in its push cycle (stage 3), whether or not the push goes ahead. The decision uses the pin counts, tag vector, free list and response count as they stand at the start of the cycle. The one exception is a tag released on ``dp_ing_tag_free`` in the same cycle, which counts as free.

.. list-table::
   :header-rows: 1

   * - request
     - condition, in order of precedence
     - action
   * - read
     - its tag is busy
     - ``HZ_HOLD``, protocol error
   * - any
     - W is in its push cycle (``txq_ing_wr_granted_s1``)
     - ``HZ_HOLD``
   * - read
     - no W, read queue has space
     - ``HZ_READ_NEW``
   * - read
     - W has three pins
     - ``HZ_HOLD``
   * - read
     - W full-mask, forwarding register free or handing over
     - ``HZ_READ_FWD``
   * - read
     - W partial, read queue has space
     - ``HZ_READ_LINK``
   * - write
     - any read in the read queue with the same bank, column and row signature
     - ``HZ_HOLD``
   * - write
     - four write responses wait (upstream writes only)
     - ``HZ_HOLD``
   * - write
     - W has no pin
     - ``HZ_WRITE_MERGE``
   * - write
     - W pinned, or no W, and a line is free
     - ``HZ_WRITE_NEW``
   * - any
     - none of the above
     - ``HZ_HOLD``

The actions put the following on the ports in the decision cycle.

.. list-table::
   :header-rows: 1

   * - action
     - effect
   * - ``HZ_READ_NEW``
     - insert a read with no link and no dependency
   * - ``HZ_READ_LINK``
     - insert a read with ``link_idx`` = W and W's own dependency, pin W
   * - ``HZ_READ_FWD``
     - load the forwarding register (``from_wbuf`` = 1, ``line`` = W), pin W, return a read credit
   * - ``HZ_WRITE_NEW``
     - take a free line, insert a write on it, with a dependency on W when W exists
   * - ``HZ_WRITE_MERGE``
     - assert ``ing_txq_fill_set_valid`` for W, return a write credit (upstream writes only)

A read that is decided (forwarded or inserted) sets its tag busy. A pinned W takes a new write with a dependency rather than a coalesce, because a linked or forwarded read must see W's bytes as they stood at its decision. W is never fill-pending at a decision, because no decision is taken while a write waits for its beats.

The queue may grant W in the cycle in which a coalesce sets it fill-pending. The queue then cancels that grant (see the transaction queues), so a coalesce never lands in a line that is already on its way to DRAM.

Pins
~~~~

Each write-buffer line has a pin count from 0 to 3. A link or a forward adds one and ``dp_ing_unpin`` removes one when the datapath has returned the read's second beat. A fourth read to a line with three pins is held until a pin goes. A pin added and a pin removed on one line in one cycle leave the count unchanged.

Write beats
~~~~~~~~~~~

A write's two beats go to the write buffer on ``ing_dp_wr_*`` in order, beat 0 first. ``up_wdata_ready`` follows ``dp_ing_wr_ready`` from the decision cycle until the second beat is written, so beat 0 can be written in the decision cycle itself and a write with its data at hand takes two cycles. A write whose data comes later holds stage 1 until it does.

.. list-table::
   :header-rows: 1

   * - field
     - value
   * - ``ing_dp_wr_line``
     - the new line (``HZ_WRITE_NEW``) or W (``HZ_WRITE_MERGE``)
   * - ``ing_dp_wr_beat``
     - 0, then 1
   * - ``ing_dp_wr_data``, ``ing_dp_wr_mask``
     - the upstream beat and its byte mask
   * - ``ing_dp_wr_merge``
     - 0 for a new line, which replaces the mask word, and 1 for a coalesce, which ORs into it

The write's target is fill-pending in the queue from the decision until the second beat is written. A new entry starts fill-pending, and a coalesce sets it with ``ing_txq_fill_set_valid``. ``ing_txq_fill_done_valid`` is asserted in the cycle the second beat is written, and ``ing_txq_fill_done_full`` is set when both of this write's masks are full. The queue ORs it into the entry's full-mask bit, so an entry filled by two partial writes stays partial even if their masks cover the line together.

``mnt_ing_busy`` withdraws a beat that is waiting on the write-buffer port. It is high only from reset until initialization ends, when no write is in the ingress.

Write responses
~~~~~~~~~~~~~~~

A write's tag is pushed into a four-entry response FIFO in the cycle its second beat is written, and ``up_wrsp`` presents the FIFO in write request order. By then the write's beats are in the buffer and its order is fixed, either as a queue entry or as part of W. An upstream write is held at its decision while four responses wait. Scrub corrections send no response.

Credits
~~~~~~~

Credits are returned as counts in the cycle after the event.

.. list-table::
   :header-rows: 1

   * - port
     - counts
     - range
   * - ``up_rd_credit``
     - ``txq_ing_rd_free`` and a forwarded read
     - 0 to 2
   * - ``up_wr_credit``
     - lines 0 to 30 freed, and an upstream coalesce
     - 0 to 3

A write-buffer line is freed when it has drained (``dp_ing_drained``) and its pin count is zero. The drain and the last unpin can come in either order, or in the same cycle, and the line is freed by the later one. A drain of one line and the last unpin of another in one cycle free two lines. A new write takes the lowest free line among 0 to 30. The upstream credit of 31 writes guarantees a free line for every write it sends, and a write finding none is held.

Read tags
~~~~~~~~~

A read tag is busy from the read's decision until ``dp_ing_tag_free`` names it. A read whose tag is busy is held in stage 1 until the tag is free, and ``ing_crg_proto_err`` pulses once for it, with the tag on ``ing_crg_proto_tag``, in the cycle after it is first held. Requests behind it wait.

Scrub corrections
~~~~~~~~~~~~~~~~~

A scrub correction on ``dp_ing_scrub_*`` is taken when write-buffer line 31 is free and stage 1 and the holding register are both empty. While one waits and line 31 is free, ``up_req_ready`` is low, so the ingress empties and lets the correction in. A correction is decided like an upstream write with an empty mask, with line 31 as its new line. It is held while a read with its bank, column and row signature is in the read queue.

.. list-table::
   :header-rows: 1

   * - action
     - result
   * - ``HZ_WRITE_NEW``
     - a write on line 31 with ``scrub`` set, both mask words of line 31 written as zero (two beats, empty mask, ``ing_dp_wr_merge`` = 0), then fill done
   * - ``HZ_WRITE_MERGE``
     - two empty-mask beats into W, whose own write or read-modify-write rewrites the line, and line 31 stays free

Because its mask words are zero, the correction's read-modify-write keeps every byte read from DRAM except those of writes that coalesce into it later, and a read linked to it merges nothing from it. Line 31 returns no credit when it frees, and a correction returns no credit.

Reset
~~~~~

A core reset clears every register of the ingress, the tag vector, the pin counts and the free list, and abandons every request and beat in flight. The upstream, scrub and write-buffer ports accept nothing while the core is in reset, in the first cycle after it, and while ``mnt_ing_busy`` is high.

Transaction queues
------------------

The transaction queues (``lbn_txn_queue``) hold 32 read entries and 32 write entries between the ingress and the bank engine. The scan, the eligibility and the per-bank summaries read only bank IDs and status bits, so no per-entry logic compares a row. Each entry keeps in flops its valid bit, its binary bank, a predicted row-hit bit, an age bit and its dependency (valid bit and write-entry index).

.. list-table:: Entry flops besides those of every entry
   :header-rows: 1

   * - queue
     - fields
     - use
   * - read
     - line column, row signature, class
     - write-after-read check of a new write, class of the read scan
   * - write
     - row and line column, newest-for-line, fill-pending, full-mask
     - exact line compare of every new request, coalesce and write order

The row signature is the low ``ROW_SIG_W`` bits of the row, which are bits ``ROW_SIG_W`` + 4 to 5 of the line address, and a write entry takes it from its own row. Row, column, tag and link of every entry are also written to a 64-slot memory at insert and read for the granted entry, so the pushed fields come from it. A write entry's index is its write-buffer line, and a read entry is allocated by the queue (the lowest free index).

Every request passes three stages.

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - 1
     - lookup (``txq_ing_*_match_s1``) and insert, with the hit bit of the new entry
   * - 2
     - eligibility, three round-robin scans (writes, critical reads, ordinary reads), one grant, registered one-hot with its bank, slot memory read at the pick
   * - 3
     - row-hit guard, then push to the bank engine, tail-row update and signature broadcast, dependency clear, entry freed, or a cancelled push

The grant is registered, so the scan does not wait on the effects of the previous grant. Instead, the bank granted in the previous cycle is masked from the scan, whether or not its push went ahead. Its hit bits and the bank engine's queue state catch up in that cycle.

Settings
~~~~~~~~

The queues read seven fields of the controller settings. The limits are in controller cycles, entries or grants.

.. list-table::
   :header-rows: 1

   * - field
     - reset value
     - use
   * - ``wq_high_mark``
     - 24
     - write count at which a drain starts
   * - ``wq_low_mark``
     - 8
     - write count at which a drain ends
   * - ``wq_age_max``
     - 512
     - age limit of an epoch, for both queues
   * - ``drain_max``
     - 16
     - writes granted in a row while a read waits before a drain ends
   * - ``streak_max``
     - 4
     - hits admitted to a bank while one of its misses waits
   * - ``qos_en``
     - 1
     - read-class priority enabled
   * - ``qos_run_max``
     - 4
     - critical reads granted in a row while an ordinary read is eligible, and critical lines started in place of an ordinary read line, 0 acting as 1

Tail rows and row-hit bits
~~~~~~~~~~~~~~~~~~~~~~~~~~

The queues keep one tail row per bank with a valid bit. It is the row of the last transaction pushed to that bank, and it is dropped when the bank closes (``bke_txq_tail_clear``) or when a maintenance admission enters the bank queue. A push to the same bank in the same cycle wins over both. An admission is seen in the cycle after it, when ``bke_txq_bank_empty`` falls for a bank that the queues did not push. The tail row changes at the end of the push cycle.

An entry's hit bit is a prediction. It is exact when the entry is inserted, because the new row is compared with the tail row that its bank will have after the insert cycle. When a push changes its bank's tail row, the low ``ROW_SIG_W`` bits of the new row are broadcast in the push cycle, and every entry of that bank sets its bit where its signature is equal and clears it elsewhere. A push of the row already at the tail changes nothing and is not broadcast. A dropped tail clears the bits of its bank. The granted bank is masked in the push cycle, so no entry is granted on a bit that is about to change.

The predicted bit is set for every entry whose row equals its bank's tail row, and it is set only when the signatures are equal. An entry of another row with the same signature is a false hit. The guard below finds it at the push.

``txq_bke_pend_hit[b]`` and ``txq_bke_pend_miss[b]`` are set when a ready entry of either queue for bank b, the one in the grant register included, has its hit bit set or clear.

Eligibility and admission
~~~~~~~~~~~~~~~~~~~~~~~~~

An entry is waiting when it is valid, not fill-pending and has no dependency. It is ready when it is waiting and its queue's epoch does not exclude it (see below). A ready entry is eligible when its bank accepts and the admission rule admits it.

Admission reads the bank engine's flags as they stood in the previous cycle, so none of them reaches the scan in the cycle it changes. Bank b accepts when all of these hold:

* ``bke_txq_bank_full[b]`` and ``bke_txq_bank_block[b]`` were low in the previous cycle.
* No push to bank b in the previous cycle found ``bke_txq_bank_empty[b]`` low. Such a push may have filled the bank queue, so the bank is left out for one cycle.
* The grant registered in the previous cycle was not for bank b.

A grant therefore never meets a full bank queue, and a block stops grants one cycle after the flag rises. Nothing is granted while ``mnt_txq_stop`` is high, and the scan pointers then stay where they are.

Without the guard (``GUARD_EN`` = 0), every entry of an accepting bank is admitted. With the guard, the rules below depend on the queue being served, which is the write queue on a write turn and the read queue otherwise (see drain mode). They read the predicted hit bits. A miss waiting and a hit being ready are taken over the queue served in the previous cycle and from the state of that cycle, the entry then in the grant register included.

* A miss waits for bank b when a ready entry of the served queue for bank b has its hit bit clear. A blocked miss does not count, because it could not take the place of the hits that the streak would stop.
* A hit is ready for bank b when a ready entry of the served queue for bank b has its hit bit set.
* The streak of bank b is full when a miss waited for it in the previous cycle and its streak counter has reached ``streak_max``.
* A hit is admitted when its bank accepts and the bank's streak is not full.
* A miss is admitted when its bank accepts, ``bke_txq_bank_empty[b]`` was set in the previous cycle with no push to bank b in that cycle, and no hit was ready for the bank in the previous cycle unless its streak is full.

The last rule keeps an empty bank queue from taking a miss while a hit to the open row is waiting, which would cost an extra activation. Because the rule reads the previous cycle, a hit that becomes ready in the cycle of the grant (by its insert or the end of its fill) is not seen, and a miss granted then goes first at the cost of one activation. This costs performance only. The streak counter of each bank is cleared when no miss waits for the bank in the current cycle or when a miss is pushed to it, and it counts up, saturating at 15, for each hit pushed to it while a miss waits. A waiting miss therefore sees at most ``streak_max`` hits admitted ahead of it before hits to its bank stop. A maintenance admission in the cycle before a miss is granted is not seen by the miss rule, and the guard at the push cancels that miss. In the cycle in which the queues first see an admission (the cycle after it, when ``bke_txq_bank_empty[b]`` falls with no push from the queues), the guard compares the pushed row with a dropped tail row for that bank, so a hit granted in the cycle of the admission is cancelled as well and no line of another row is pushed behind the admitted line.

Scan and grant
~~~~~~~~~~~~~~

The write queue has one round-robin scan and the read queue two, one for each read class. Each scan has its own pointer, which holds the last entry granted from that scan. A scan picks the lowest-index entry above its pointer among the eligible entries it searches, or the lowest-index one when there is none above it. After reset every pointer holds the last entry, so its first scan starts at entry 0.

A read entry is scanned as critical while ``qos_en`` is 1 and either its class is critical or it holds a write (see below), and it is scanned as ordinary otherwise. The critical scan searches the eligible reads scanned as critical and the ordinary scan the other eligible reads. Eligibility and admission take no account of the class. The read pick is the critical pick, unless the run limit is reached and the ordinary scan has a pick, in which case it is the ordinary pick. Without a critical pick it is the ordinary pick.

On a write turn the write pick is granted if there is one and the read pick otherwise. Outside a write turn the read pick is granted if there is one and the write pick otherwise. At most one entry is granted per cycle. Only the scan whose pick is granted moves its pointer, to the granted entry.

The run counter counts the critical reads granted while the ordinary scan has a pick, up to the limit. It is cleared by every grant of an ordinary read and in every cycle in which ``qos_en`` is 0. The limit is ``qos_run_max``, with 0 acting as 1, and it is reached when the count is at least the limit of the current cycle. While an ordinary read is eligible, at most that many critical reads are therefore granted in a row before an ordinary read.

A write or scrub correction that waits for its decision in ingress stage 1 is held while the read queue holds a read with its bank, column and row signature, and every request behind it waits with it, critical reads included. Scanned as ordinary, those reads would wait for the critical reads already queued, and the write, with the critical reads behind it, would wait for them in turn. In every cycle in which a write or correction waits for its decision in stage 1, the reads that its lookup matches (``txq_ing_rd_match_s1``) are therefore scanned as critical while a critical read is queued. Whether a critical read is queued is taken from a flag that is set in a cycle when, in the previous cycle, a valid read entry was critical or a critical read was inserted. The flag is therefore set from the first cycle in which a critical read is valid, and it stays set for one cycle after the cycle in which the last critical read is pushed, so a read that holds a write can still be scanned as critical in that cycle.

While ``qos_en`` is 0 every read is scanned as ordinary, the critical pointer stays where it is and the run counter is cleared. With ``qos_en`` at 1, every read is scanned as ordinary in each cycle in which the flag is clear, which means that no critical read was valid in that cycle or the one before. In both cases the read queue is scanned exactly as it would be without classes, with the ordinary pointer as its one pointer. The entries keep their class while ``qos_en`` is 0. A write of ``QOS_CTRL`` takes effect in the cycle after it is performed, like any other setting.

In stage 3 the granted row is read from the slot memory and compared with its bank's tail row. This is the only row comparator of a grant. The push goes ahead when the row hits. A row miss is pushed only for an entry whose hit bit was clear when it was granted, and only while ``bke_txq_bank_empty`` is set for the bank, which counts maintenance admissions as well. Otherwise the push is cancelled. Without the guard every push goes ahead unless it is cancelled for a coalesce.

A pushed read goes out as ``TXN_READ`` with its tag and link. A pushed write goes out as ``TXN_WRITE`` with its index as ``wr_line``, or as ``TXN_RMW`` in ECC builds when its full-mask bit is clear. The push frees the entry, clears every dependency that names a pushed write, updates the tail row and, for a read, pulses ``txq_ing_rd_free``.

A push is cancelled in two cases, and nothing is pushed, the entry stays queued and only the pointer of the scan that picked it has moved:

* The guard finds a row miss for an entry granted with its hit bit set, or for a bank queue that is not empty. The entry's hit bit is cleared, and it is eligible again under the miss rule. An entry granted with its hit bit set misses on a false hit, and also when its bank's tail row was dropped in the grant cycle.
* A coalescing write set fill-pending on the write entry in the cycle in which it was granted. The entry stays fill-pending.

A cancelled grant clears no dependency and changes no newest-for-line bit, and the lookup of that cycle still matches the entry.

Lookup, insert and dependencies
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The lookup in stage 1 matches the valid entries as they stand at the start of the cycle, so the entry in its push cycle (stage 3) matches whether or not its push goes ahead. This keeps the push decision, which settles late in the cycle, off the lookup. ``txq_ing_wr_granted_s1`` is set when the matching write entry is the granted one, and the ingress then holds the request for that cycle. A write entry matches on its whole line address and only with its newest-for-line bit set. A read entry matches on bank, column and row signature, so ``txq_ing_rd_match_s1`` can show a read of another row, and the ingress then holds the write as it would for a read of the same line. The newest-for-line bit is set when the entry is inserted. A write inserted with a dependency clears the bit of the entry it names.

A new write entry starts fill-pending with its full-mask bit clear. ``ing_txq_fill_set_valid`` sets fill-pending and ``ing_txq_fill_done_valid`` clears it and ORs ``ing_txq_fill_done_full`` into the full-mask bit. A set and a done for the same entry in one cycle leave it fill-pending.

A dependency clears when the write it names is pushed, and a cancelled push clears nothing. An insert in the push cycle that names the pushed write gets no dependency, and entries inserted in the grant cycle are already in the entry flops when the clear happens. Together these cover an insert in the grant cycle and in the cycle after it. Later inserts cannot name the write, because it no longer matches.

Drain mode
~~~~~~~~~~

The queues start in read mode. Read mode becomes write mode when the write count reaches ``wq_high_mark`` or the write queue is urgent, unless a read is owed. Write mode returns to read mode when the write count is at most ``wq_low_mark`` and the write queue is not urgent, or when the drain count has reached ``drain_max``. The drain count is zero in read mode. It is cleared when a read is granted and counts the writes granted on a write turn while a read is ready. A write turn is a cycle in write mode with the drain count below ``drain_max``. Ending a drain at its limit leaves a read owed, and the owed read is cleared when a read is pushed or the read queue is empty. The write count and read count include an entry until its push.

Writes are still granted in read mode when no read is eligible, and reads in write mode when no write is eligible.

Each queue divides time into epochs. When no old entry of the queue is waiting, the entries that are waiting become old (except one being pushed) and the epoch age restarts at zero. Otherwise the age counts up each cycle, saturating at 1023, and an entry loses its age bit when it is pushed. The queue is urgent when an old entry is waiting and the age has reached ``wq_age_max``. While a queue is urgent only its old entries are ready, so new entries cannot overtake them. An urgent write queue also starts a drain. A blocked entry (fill-pending or with a dependency) does not keep an epoch open, and it joins the next epoch once it is unblocked.

Line start with classes
~~~~~~~~~~~~~~~~~~~~~~~

Each bank-queue entry keeps the class of its read. Writes, read-modify-writes, scrub reads and fill lines carry the ordinary class. The bank engine starts at most one line at a time, and in each cycle in which the column bus is free it picks the line of one head (see Wait bound for the turnaround limit). Heads are ordered by the cycle in which they reached the front of their bank queues, and heads that reached it in the same cycle by bank index. A head waits in a cycle when, in the previous cycle, its bank was open on its row and it asked for its line. A read head is critical when, in the previous cycle, it was at the front of its queue with the critical class, so a head in its first cycle at the front counts as ordinary. A head is ready when it asks for its line and meets its timing in the slot, and free when it is ready and held by neither the turnaround limit nor the class hold below.

While ``qos_en`` is 1 the line start follows three rules:

1. A write head (a write, a fill or the write phase of a read-modify-write) does not start while a critical read head older than it waits. A write head older than every critical read head that waits is not held by them. The write heads of a bank whose refresh or RFM is urgent are never held by the class hold, and the bank engine sees the urgency one cycle after it is raised.
2. While a free read head is critical and the run count is below the run limit, the ordinary read heads are left out of the pick, and the oldest free head among the write heads and the critical read heads starts. Otherwise the oldest free head starts. A write therefore keeps its place by age, and the class order never picks or waits for a head that a hold stops.
3. The run count counts the critical read lines that start while rule 2 leaves an ordinary read head out, whether that head is older or younger than the line. Every start of an ordinary read line (an ordinary read, the read phase of a read-modify-write or a scrub read) clears it, and it is held at 0 while ``qos_en`` is 0. The run limit is ``qos_run_max`` with 0 acting as 1. The compare with the limit is registered, so a new ``qos_run_max`` applies one cycle later than other settings.

While ``qos_en`` is 0 neither rule acts, and the command stream on the DFI is exactly the one that the same requests without classes give. With ``qos_en`` at 1 and no critical read in the bank queues the stream is the same as well.

The oldest waiting head is held by neither rule, because both hold a head only for an older waiting head of the other kind, so some line starts whenever the oldest waiting head meets its timing. A critical read head that waits at its open row starts after at most these lines: one line of each other bank whose head is older than it, a second line of each other bank whose refresh or RFM is urgent (the queued hits of such a bank are not held), and one line that may start in its first waiting cycle. Between these lines the column bus idles only while no free head meets its timing, at most the longer of the write-to-read turnaround and tRCD plus two cycles at a time, which is 10 cycles at the default timing. With no urgent bank a critical read head therefore starts within 8 lines and 90 cycles of the cycle in which it first asks for its line. An all-bank refresh request does not lift the class hold, because the critical read heads that hold a write are hits, which finish while the request waits, and no new line enters a bank queue then. The bound assumes that ``mnt_bke_hold`` and ``dp_bke_rd_block`` stay low, so it does not cover the first read line after a restart, which returns alone.

Wait bound
~~~~~~~~~~

The bound counts from the cycle in which an entry is waiting until it is pushed. The queues are assumed to be neither stopped nor in a quiesce window. Let :math:`T` be the longest time a line holds the head of its bank queue. A head line whose bank is open on its row waits for lines of the other direction only a limited time. Once ``turn_max`` lines of one direction (at least one) have started while an older head of the other direction waited at its open row, no further line of that direction starts until the oldest such head has started, unless the line's own head is older still. A head counts as waiting from the cycle after it first asks for its line at its open row, so one more line can start past it in that first cycle. A head therefore waits for at most ``turn_max`` + 1 lines of the other direction (two cycles each) and one turnaround (8 cycles from write to read and 6 from read to write at the default timing) once it is the oldest head of its direction at its open row, and for the heads of either direction that are older than it, at most one for each other bank. With the default timing, one per-bank refresh (126 cycles), one RFM (90), a row cycle, an RMW round trip, ``turn_max`` lines of the other direction and one turnaround bound it by :math:`T_0 = 330` cycles at the default ``turn_max`` of 8.

Read classes lengthen the time at the head in two ways (see Line start with classes). An ordinary read head is passed by at most :math:`L` critical lines, where :math:`L` is the largest ``qos_run_max`` in force while it waits (0 counted as 1), between two starts of ordinary read lines. Only the ordinary read heads older than it, at most seven, and its own line end such a run, so it waits for at most :math:`8 L` critical lines of two cycles each beyond :math:`T_0`. While it is left out, write lines younger than it may also start, and the turnaround limit counts them as lines of the other direction, which :math:`T_0` holds. A write head held by the class hold waits for the critical read heads older than it, which :math:`T_0` already counts, and for at most one write-to-read turnaround before each of them, at most seven of 8 cycles. So

.. math::

   T = T_0 + \max(16 L,\ 56)

which is 394 cycles at the default ``qos_run_max`` of 4. Without a critical read in the bank queues :math:`T = T_0`.

A cancelled push costs its entry one grant. An entry granted with its hit bit set whose row misses (a false hit, or a tail row dropped in the grant cycle) is cancelled once and then waits as a miss, whose grant goes into an empty bank queue and is pushed unless a maintenance admission entered that bank queue in the grant cycle or the cycle before it. Its hit bit is set again only when its bank's tail row changes to a row of the same signature, which takes a miss pushed to the bank. Each setting of its hit bit, at the insert or by a miss pushed to its bank, therefore costs an entry at most one grant, and each admission at most one more. A write loses one more grant to each write that coalesces into it in its grant cycle, and each such write holds the ingress until its data is written.

While an epoch is urgent, its old entries only leave and no new entry is ready, so each push of an old entry comes within

.. math::

   G = (\mathrm{drain\_max} + \mathrm{streak\_max} + 3)\,T

cycles of the last one. This allows for one drain, one streak of hits, two lines already in the bank queue and the line ahead of a grant lost to a false hit. An epoch then ends within :math:`A + N G`, where :math:`A` is ``wq_age_max`` and :math:`N = 32` is the queue depth. An entry that starts waiting just after an epoch began is old in the next epoch, so it is pushed within

.. math::

   W = 2\,(A + N G) + 1 .

At the default values :math:`G = 23 \times 394 = 9062`, :math:`N G = 289984` and :math:`W = 580993` cycles (1.29 ms). Without critical reads :math:`T = 330`, :math:`G = 7590`, :math:`N G = 242880` and :math:`W = 486785` cycles (1.08 ms). A read that depends on a write waits at most the write's bound before it starts waiting, so its total bound is :math:`2W`. The time a write spends fill-pending depends on the upstream write data and is not included, and neither are maintenance admissions, which the patrol scrubber issues once per ``scrub_interval``.

The bound holds for reads of both classes with :math:`T` as above. In the read queue, class priority only chooses among eligible reads, and the run limit never withholds a grant, because when it is reached the ordinary pick is granted in place of the critical one. A read is therefore granted in every cycle in which one would be granted from the same eligible entries without classes. No other step of the argument is lengthened:

* While the read queue is urgent only its old entries are ready, whatever their class, so a critical read granted past an old ordinary read is itself the grant of an old entry, and each push of an old entry still comes within :math:`G`.
* The drain, the streak counter, bank admission and the guard do not depend on the class, so the terms of :math:`G` are unchanged.
* The bank engine's use of the class is counted in :math:`T` above.

The scans also bound the grants that can pass an eligible read of each class. Let :math:`L` be the largest ``qos_run_max`` in force while the read waits, with 0 counted as 1.

* A read that is scanned as critical and is eligible at every critical grant is passed by fewer than :math:`N` critical grants, one round of the critical pointer. At most one ordinary read is granted between two critical reads while it is eligible, because an ordinary grant clears the run counter and the limit is at least 1. A critical read that is eligible at every read grant is therefore granted within :math:`2N` read grants.
* A read that is scanned as ordinary and is eligible at every ordinary grant is passed by fewer than :math:`N` ordinary grants. While it is eligible, at most :math:`L` critical reads are granted in a row between two ordinary reads, so an ordinary read that is eligible at every read grant is granted within :math:`N (L + 1)` read grants.

These bounds count read grants. Writes granted on a write turn come between them, at most ``drain_max`` in a row while a read is eligible.

Build options
~~~~~~~~~~~~~

Without the guard there are no streak counters, no admission rule beyond the bank's acceptance and no cancel for a row miss. The hit bits and ``txq_bke_pend_*`` are kept for the bank engine's page policy. ``ECC_EN`` only selects ``TXN_RMW`` for partial writes. ``ROW_SIG_W`` sets the signature width (2 by default, at least 1 and at most the row width).

Maintenance
-----------

The maintenance unit (``lbn_maint``) runs the device initialization, keeps the refresh and refresh-management accounts of the eight banks, moves the channel between its power states and runs the quiesce sequence shared by PHY training, timing-set updates and self-refresh entry. It contains three modules.

.. list-table::
   :header-rows: 1

   * - module
     - function
   * - ``lbn_init_seq``
     - PHY initialization handshake, device reset and power-up waits, mode-register writes of initialization and of a timing-set update, initialization fill
   * - ``lbn_refresh``
     - refresh interval counter, per-bank debt, refresh and RFM requests, activation counters
   * - ``lbn_power``
     - power states, quiesce, training and timing-set handshakes, idle timer, self-refresh residency

The unit issues no DRAM command itself. Mode-register writes and power commands go to the scheduler on the maintenance command port (``mnt_bke_cmd``), fill and scrub lines go into the bank queues on the admission port (``mnt_bke_adm``), and refresh, RFM and all-bank refresh are requested from the bank engine with level signals. The bank engine reports each REFpb, REFab, RFMpb and ACT in the cycle the command is on the DFI.

Initialization
~~~~~~~~~~~~~~

Initialization runs after every core reset. ``up_init_busy`` and ``mnt_ing_busy`` are high from the reset until the last step ends, so no upstream request is taken meanwhile. ``mnt_bke_hold`` is high until the last mode-register write has been issued.

.. list-table::
   :header-rows: 1

   * - step
     - action
     - ends
   * - 1
     - ``dfi_init_start`` high until the cycle after ``grp_chn_clk_ready`` rises, ``dfi_reset_n`` low
     - in the first cycle with ``dfi_init_complete`` high, from the second cycle after the first with ``dfi_init_start`` low
   * - 2
     - ``dfi_reset_n`` low
     - 451 cycles later (at least 900 tCK)
   * - 3
     - ``dfi_reset_n`` high, wait
     - 900 cycles later (at least 1,800 tCK before the first command)
   * - 4
     - five MRWs presented in order on ``mnt_bke_cmd``, each until the scheduler takes it
     - when MR_REF is issued
   * - 5
     - fill, with ECC built in and a fill of at least one row
     - when the last fill line is admitted and then ``bke_mnt_idle`` is seen, so every fill line has gone out
   * - 6
     - ``up_init_busy`` and ``mnt_ing_busy`` fall
     -

The scheduler spaces the writes by tMRD. They carry the address in row[15:8] and the value in row[7:0]. The values written to ``MR_RL``, ``MR_WL`` and ``MR_WR`` become the channel's kept values, which a timing-set update compares with the new set.

.. list-table::
   :header-rows: 1

   * - order
     - register
     - value
   * - 1
     - ``MR_RL``
     - ``t_rl`` of the active timing set
   * - 2
     - ``MR_WL``
     - ``t_wl``
   * - 3
     - ``MR_WR``
     - ``t_wr``
   * - 4
     - ``MR_DATA``
     - 0x02 with ECC built in (ECC lanes on), 0x01 without (data mask on)
   * - 5
     - ``MR_REF``
     - 0x00

The fill writes zeros with valid check bits to rows 0 to N - 1 of every bank, where N is ``grp_chn_fill_rows`` sampled in the cycle MR_REF is issued (values above 65,536 count as 65,536). It admits one ``TXN_FILL`` line per cycle at most, in the order row, then line column, then bank, with the bank changing fastest, so that the eight banks work in parallel and each keeps its row open for four lines. A line waits until the bank engine takes it, which it does only into an empty bank queue. The fill is 32 x N lines. Refresh runs during the fill.

Refresh
~~~~~~~

Refresh counting starts in the cycle after MR_REF is issued, which is the cycle it is on the DFI. From then on one refresh falls due per interval, and each bank keeps a debt of owed refreshes. A positive debt is postponed work, a negative debt is work done in advance (pulled in).

Interval and ticks
^^^^^^^^^^^^^^^^^^

The interval is ``t_refi_pb`` in per-bank mode (``ref_pb_en`` = 1) and ``t_refi`` in all-bank mode, scaled by ``dfi_temp_rate`` and rounded down.

.. list-table::
   :header-rows: 1

   * - rate
     - interval
     - tREFIpb_eff at the default (tCK)
     - tREFI_eff at the default (tCK)
   * - ``TEMP_RATE_HALF``
     - 2 x base
     - 876
     - 7,020
   * - ``TEMP_RATE_1X``
     - base
     - 438
     - 3,510
   * - ``TEMP_RATE_2X``
     - floor(base / 2)
     - 219
     - 1,755
   * - ``TEMP_RATE_4X``
     - floor(base / 4)
     - 109
     - 877

A counter holds the DRAM clocks left to the next tick. It loses two in every counted cycle, and when it reaches the tick it is reloaded with the interval and keeps the remainder, so a tick falls exactly every interval on average at any rate. ``dfi_temp_rate`` and the base interval are registered at the input, so each cycle is counted at the rate shown in the cycle before. A cycle is counted from the start of refresh counting, except while ``ref_en`` is 0 and while the channel is in self-refresh, which is from the cycle SRE is on the DFI to the cycle before SRX is on the DFI. Tick k (counted from 0 after each core reset) is due to bank k mod 8 in per-bank mode and to every bank in all-bank mode.

When the rate changes, the time left is scaled by the ratio of the two intervals, a power of two, rounded toward the tick. When the rate rises, three more DRAM clocks are taken off, for the rounding of the intervals and for the cycle already counted at the old rate. A rate change therefore never delays a tick. Any other change of the interval (a new timing set, or a change of ``ref_pb_en``) makes a tick in the next cycle and restarts the interval, because the time left cannot be scaled without a divide.

Debt
^^^^

Each bank's debt lies between -``ref_pullin_max`` and +``ref_postpone_max`` while the limits stay unchanged.

.. list-table::
   :header-rows: 1

   * - event in a cycle
     - debt of the bank
   * - a tick due to the bank
     - +1
   * - a REFpb of the bank, or a REFab
     - -1, unless it is at or below -``ref_pullin_max``, where the refresh earns no credit
   * - both
     - unchanged

The debt changes in the cycle after the event. It never exceeds ``ref_postpone_max`` as long as PHY training windows keep the limit stated below, and the bound checker treats any excess as an error. ``ref_postpone_max`` may be lowered below a bank's debt. Every bank at or above the new limit is then urgent at once, and its debt falls with the refreshes that follow. While these are served, ticks can raise a debt above the new limit, but never above the highest limit programmed since reset.

``ref_pullin_max`` may be lowered on an idle channel below the number of refreshes a bank already holds in advance. Nothing is undone. The debt keeps its value, and the bank is not pulled in again, neither on an idle channel nor for its activation count, until ticks have raised its debt above -``ref_pullin_max``. A refresh of the bank before then earns no credit. Because the requests are registered, a refresh requested under the old limit can still be issued after the write has taken effect. The postpone limit and the deadline do not change. A debt therefore falls only from above -``ref_pullin_max``, and it never falls below minus the largest ``ref_pullin_max`` in effect since the core reset.

Deadline
^^^^^^^^

Let D(t) be the number of refreshes due per bank at the end of cycle t: D grows by 2 / P in every counted cycle, with P = 8 x tREFIpb_eff in per-bank mode and P = tREFI_eff in all-bank mode at the rate of that cycle, starting from 0 at the start of refresh counting. At the end of every cycle, every bank b has received at least

    floor(D(t)) - ``ref_postpone_max``

refreshes (a REFpb to b or a REFab) since the start of refresh counting. The controller holds the stronger rule that bank b has received at least ticks_b(t) - ``ref_postpone_max`` refreshes, where ticks_b(t) is the number of ticks due to bank b up to cycle t. At a constant rate bank b's j-th tick falls (8 (j - 1) + b + 1) intervals after the start, no later than D reaches j, and a rate change only brings ticks forward. The one exception is the cycle in which the rate rises, which the controller counts at the old rate and makes up in the next cycle, and in which no bank can reach its deadline unless it has already waited a whole round at the postpone limit. The device model may start its count later, for example tMRD after MR_REF, without changing the rule.

Requests in per-bank mode
^^^^^^^^^^^^^^^^^^^^^^^^^

A bank is loaded while its bank queue holds a line or either transaction queue holds a transaction for it (``txq_bke_pend_hit`` or ``txq_bke_pend_miss``). The channel is idle in normal operation when the transaction queues and the ingress are empty, no request is offered and no read is outstanding.

The four refresh and RFM requests are registered. Each is high in the cycle after its condition below holds, judged on the debt, activation count, settings and inputs of that cycle. A request therefore stays high for one cycle after the refresh or RFMpb that pays it.

.. list-table::
   :header-rows: 1

   * - output
     - high for bank b when
   * - ``mnt_bke_ref_req[b]``
     - debt > 0 and the bank is not loaded, or debt >= ``ref_early_debt`` and no row hit is pending for it, or a quiesce is paying debt; or the channel is idle, the bank is not loaded and closed, and debt > -``ref_pullin_max``
   * - ``mnt_bke_ref_urgent[b]``
     - debt >= ``ref_postpone_max``, or the bank's activation count has reached ``rfm_ref_decrement`` and debt > -``ref_pullin_max``
   * - ``mnt_bke_rfm_req[b]``
     - the bank's activation count has reached ``rfm_threshold`` (RFM built in, ``rfm_en`` = 1, ``rfm_threshold`` > 0)
   * - ``mnt_bke_refab_req``
     - two or more banks at debt >= ``ref_postpone_max``, or a quiesce paying debt with two or more banks owing and every bank queue empty, or the REFab owed after self-refresh exit

The bank engine refreshes a bank on ``mnt_bke_ref_req`` as soon as its bank queue is empty, closing it first if it is open. So an idle bank pays at once, an idle channel pulls refreshes in down to the limit, and a busy bank refreshes at the early mark when it closes anyway because no hit waits for its row. Each round of eight ticks thus gets its refreshes in an order set by load, idle banks first. A bank with row hits always waiting postpones until it is urgent. ``mnt_bke_ref_urgent`` stops admissions and ACTs to the bank, lets its queued row hits finish and then closes and refreshes it. While ``mnt_bke_refab_req`` is high the bank engine issues no per-bank refresh, finishes the row hits of every bank, closes every bank (PREA) and issues REFab.

All-bank mode
^^^^^^^^^^^^^

With ``ref_pb_en`` = 0, tREFI governs, every bank's debt rises at each tick and only REFab is used. ``mnt_bke_ref_req`` and ``mnt_bke_ref_urgent`` stay low. ``mnt_bke_refab_req`` is high when any bank is at the postpone limit, when a bank owes and has reached the early mark, when a bank owes and the channel is idle or quiescing, when the channel is idle with no bank loaded and no bank at the pull-in limit, or when the REFab after self-refresh exit is owed.

``ref_en`` = 0 stops the interval count and every refresh request except the REFab after self-refresh exit, and a quiesce then does not wait for positive debt. It is meant for tests.

Refresh management
~~~~~~~~~~~~~~~~~~

With RFM built in, each bank keeps an 8-bit activation count, updated in every cycle from the reports of the bank engine.

    count = max(0, count - ``rfm_ref_decrement`` x [bank refreshed] - ``rfm_threshold`` x [RFMpb to the bank]) + [ACT to the bank]

The count saturates at 255, the largest ``rfm_threshold``. A count at ``rfm_threshold`` raises ``mnt_bke_rfm_req`` in the next cycle, which the bank engine treats like an urgent refresh: no further ACT to the bank, its row hits finish, and it is closed and given an RFMpb. A count at ``rfm_ref_decrement`` makes the bank urgent for a refresh, pulled in if need be. That refresh is owed anyway, and it keeps a bank that activates often from postponing its refreshes while its count climbs to the RFM threshold. At the defaults (threshold 96, decrement 80) a bank that gets fewer than 80 activations per tREFI is therefore never given an RFMpb.

The device allows 192 activations by its own count (+1 per ACT, -80 per refresh, -96 per RFMpb, never below 0). With ``rfm_threshold`` at most 96 and ``rfm_ref_decrement`` at most 80, the controller's count is never below the device's, and no ACT is issued at a count of ``rfm_threshold``, so the device stays at or below 96. Larger settings, ``rfm_en`` = 0, ``rfm_threshold`` = 0 and builds without RFM do not keep the device within its limit.

Quiesce
~~~~~~~

A PHY training request (``dfi_phymstr_req``), a timing-set update (``grp_chn_tset_req``) and self-refresh entry share one sequence.

.. list-table::
   :header-rows: 1

   * - step
     - action
   * - 1
     - ``mnt_txq_stop`` stops new grants, patrol-scrub reads are held
   * - 2
     - lines already in the bank queues finish, ``mnt_bke_close_all`` closes every bank once its queue is empty
   * - 3
     - every positive debt is paid, by REFpb while lines remain in the bank queues, then by REFab while two or more banks owe, then by REFpb. A REFab waits for the last line, because at ``TEMP_RATE_4X`` a tRFCab can span more than two ticks, and one REFab after another would keep a queued line from its ACT
   * - 4
     - when ``bke_mnt_idle`` is high, ``dp_mnt_busy`` is low and no bank owes a refresh, in the second cycle of the quiesce or later, a timing-set or self-refresh request is taken in the next cycle, and a training request is acknowledged three cycles later

The reason is taken when the channel is quiet, in the order training, timing-set update, self-refresh. The first cycle of the quiesce never counts as quiet, because a line granted in the cycle before it is pushed into its bank queue only then. For training, ``mnt_bke_hold`` rises in the cycle after the channel is quiet, and ``dfi_phymstr_ack`` two cycles later, because the bank engine takes the hold a cycle late and a refresh that it decides meanwhile must be on the bus before the acknowledge. If the request has gone by then, the channel returns to normal operation without an acknowledge. Neither ``dfi_phymstr_ack`` nor ``chn_grp_tset_ack`` is raised before initialization has ended, fill included, and at most one of them is high at a time. A training request that comes while ``chn_grp_tset_ack`` is high waits until that acknowledge has fallen and is then served by a new quiesce.

Ticks keep falling while step 3 runs. Each REFab lowers every debt by one, while tRFCab / (8 x tREFIpb_eff) new ticks reach each bank, so with every bank at the postpone limit step 3 takes about ``ref_postpone_max`` / (1 - tRFCab / (8 x tREFIpb_eff)) REFab after the last line has finished. At the default timing set this is 9 REFab (about 1,370 cycles) at ``TEMP_RATE_1X`` and 13 REFab (about 2,050 cycles) at ``TEMP_RATE_4X``. The ``T_RFC_AB`` rule of Timing keeps the ratio below one, so step 3 always ends.

While ``dfi_phymstr_ack`` is high, ``mnt_bke_hold`` and ``mnt_txq_stop`` are high and no command is issued. Every timer keeps running, so ticks go on falling due, and no refresh is issued until the acknowledge falls. ``dfi_phymstr_ack`` falls in the cycle after ``dfi_phymstr_req`` falls, and normal operation resumes with it. ``chn_grp_tset_ack`` follows the rules of Timing-set update.

Training window
^^^^^^^^^^^^^^^

The PHY must drop ``dfi_phymstr_req`` so that ``dfi_phymstr_ack`` is high for at most

    W = (``ref_postpone_max`` - 2) x 8 x tREFIpb_eff at ``TEMP_RATE_4X``

DRAM clocks, which is 5,232 tCK or 2,616 cycles at the defaults. The limit follows from the refresh debt. No bank owes a refresh at the quiet point, three cycles before the acknowledge, but a tick that falls in those three cycles can still be owed at the acknowledge. A bank's ticks fall 8 x tREFIpb_eff apart, which the ``T_RFC_AB`` rules of Timing keep above three cycles, so at the acknowledge a bank owes at most one refresh. A bank that owes none may take its first tick in the first cycle of the window, so a window of W brings it at most 1 + floor(W / (8 x tREFIpb_eff)) = ``ref_postpone_max`` - 1 ticks. A bank that owes one took that tick at most three cycles before the window, so the window brings it at most floor(W / (8 x tREFIpb_eff)) = ``ref_postpone_max`` - 2 more. No bank therefore owes more than ``ref_postpone_max`` - 1 or is urgent when the window ends. A bank that owes nothing at the acknowledge has at least a full round of 8 x tREFIpb_eff (436 cycles at 4X) after the window before it could reach its deadline, and a bank that owed the tick has that round less up to three cycles (433 cycles at 4X). This leaves room for several urgent banks and the traffic that resumes with them. A pending refresh that reaches its deadline during a window is a violation, which is why the window is bounded. The limit is taken at the highest rate because the PHY cannot know the rate in advance. A PHY whose channel acknowledges a timing-set update must also accept the longer wait for its own acknowledge given under Timing-set update. In all-bank mode the same derivation gives (``ref_postpone_max`` - 2) x tREFI_eff = 5,262 tCK at 4X, so W covers both modes.

Timing-set update
^^^^^^^^^^^^^^^^^

The group raises ``grp_chn_tset_req``, and the channel quiesces and raises ``chn_grp_tset_ack``. While every channel acknowledges, the group switches ``grp_chn_timing`` to the new set and pulses ``grp_chn_tset_load`` in cycle L, then drops the request in cycle L + 1. Every rule of the update is stated relative to cycle L. The ports of the group do not show it, so a testbench of the group observes the switch on ``grp_chn_tset_load`` at the boundary between the group registers and the channels.

Until the load comes, the channel keeps the rules of quiesce step 3. Its banks stay closed, no transaction is granted, no line is admitted and no scrub read is taken, but every tick that falls is paid by REFpb or REFab as in step 3, so the wait for the other channels does not add to the refresh debt. A refresh or RFMpb can still be decided in cycle L. None is decided after it until ``chn_grp_tset_ack`` falls.

.. list-table::
   :header-rows: 1

   * - item
     - rule at a load in cycle L
   * - intervals, latencies and DFI latencies
     - the new set governs every command decided in cycle L or later (on the bus in cycle L + 1 or later) and every pair whose first command is one of these
   * - interval running at the load
     - ends no earlier than the later of its old end and its new length after p0 of cycle L + 2
   * - load hold
     - no command goes on the bus before slot 2(L + 1) + H, where H is the OR of the new lengths plus 4 (at most 1,027 DRAM clocks, 515 at the default set)
   * - refresh interval
     - counted with the new tREFIpb or tREFI from cycle L + 1, and when the interval changed, a tick falls in cycle L + 2 and the interval restarts there
   * - mode-register writes
     - the first when the load hold ends, each further one and the next command tMRD after the previous write
   * - ``chn_grp_tset_ack``
     - falls in cycle L + 2 when no register differs, and otherwise in the cycle after the scheduler has taken the last write

At the load the channel compares its kept values of ``MR_RL``, ``MR_WL`` and ``MR_WR`` with ``t_rl``, ``t_wl`` and ``t_wr`` of the new set. It writes each register that differs, in the order ``MR_RL``, ``MR_WL``, ``MR_WR``, on the maintenance command port, and keeps the value written. The writes go out as in initialization. From cycle L + 2 to the last write no other command goes on the bus, so the scheduler, the read return and the write data path change their latencies together with the device, from a point at which no line is in flight. ``mnt_txq_stop`` stays high until the acknowledge falls, and ``mnt_bke_hold``, which is low while the channel waits for the load, is high from cycle L + 1 until then. Normal operation resumes when the acknowledge falls. The first read line after the update returns alone and measures the return offset again (see Read return), because the PHY's read timing moves with RL.

After cycle L + 1 the channel issues no refresh until the load hold has ended when nothing is written, or until tMRD after the last write. This refresh-free span S, counted from cycle L, is at most 3 + ceil((H + n x ``t_mrd``) / 2) cycles for n registers written. At the default set S is about 258 cycles with nothing written and about 272 cycles with all three written. At the load no bank owes more than one refresh, because the ticks that fell while the channel waited were paid. S must therefore be below W of Training window, with W taken from the smaller ``T_REFI_PB`` of the old and new sets, so that no bank owes more than ``ref_postpone_max`` - 1 when the channel resumes. At the default set W is 2,616 cycles. At the field limits (H of 1,027 and ``t_mrd`` of 255) S reaches 899 cycles, which needs a ``ref_postpone_max`` of at least 5 at the default ``T_REFI_PB``.

The acknowledge of a channel is high for as long as the slowest channel takes to quiesce, plus two cycles, plus the writes. It does not bear on the refresh deadline, because the channel refreshes until the load. An update waits for training windows, because training has priority at every quiet point, and a PHY that keeps training delays the update without limit. A training request on a channel that already acknowledges the update waits until ``chn_grp_tset_ack`` falls. Provided no PHY asks for training again during the update, that wait is at most the sum of

- W, for a training window running on another channel,
- that channel's quiesce steps 2 and 3,
- 2 cycles and the refresh-free span S,
- step 3 of this channel's own quiesce for training, which pays the ticks of S.

At the default set at ``TEMP_RATE_4X`` with every bank queue empty, this is about 2,616 + 2,050 + 274 + 1,900 cycles, or about 6,850 cycles, and the PHY must be able to wait that long.

Frequency switch
^^^^^^^^^^^^^^^^

With ``grp_chn_tset_switch`` high, ``grp_chn_tset_req`` asks for the channel's part of a frequency switch. ``grp_chn_tset_switch`` is stable while the request is high. A channel in power-down or self-refresh when the request comes leaves that state first, as for an update.

1. The channel quiesces as for an update and pays every positive debt. When it is quiet, it presents SRE, and ``chn_grp_tset_ack`` rises in the cycle after SRE is on the DFI. From SRE to SRX the device refreshes itself, the interval count and every debt are frozen, and no refresh is owed or counted, as in any self-refresh. ``chn_grp_pwr_state`` reports ``PWR_SELF_REF`` over the same span.
2. While the acknowledge is high the channel issues nothing but SRX. A training request waits until the acknowledge has fallen and is then served by a new quiesce. A change of ``grp_chn_pwr_req`` takes effect after the acknowledge has fallen.
3. A load (``grp_chn_tset_load``) in cycle L comes while the device is in self-refresh. The new set governs every command from then on, under the rules of Timing-set update for intervals running at the load. The kept values of ``MR_RL``, ``MR_WL`` and ``MR_WR`` are compared with the new set, and the residency count restarts, so SRX is presented no earlier than floor(tXS / 2) + 3 cycles after cycle L, with the new set's tXS. The restarted count replaces the one started at SRE, and the scheduler keeps tXS of the old set after SRE as an interval running at the load.
4. When ``grp_chn_tset_req`` falls, the channel presents SRX as soon as the residency allows. The scheduler issues it no earlier than the end of the load hold of Timing-set update, and keeps tXS of the set in force before the next command, the REFab owed after self-refresh is issued, and every positive debt is paid. Then the registers that differ are written in the order and spacing of an update, and ``chn_grp_tset_ack`` falls in the cycle after the scheduler has taken the last write, or in the cycle after the debts are paid when nothing differs. Normal operation resumes with it.
5. When the request falls without a load, the switch was refused. The channel leaves self-refresh in the same way under the old set and writes nothing.

No time counted in the old clocks is carried into the new frequency. Every minimum interval restarts under the load rule, the residency count restarts at the load, and the refresh interval restarts at SRX: a tick falls in the cycle after SRX is on the DFI, and the interval counts from there at the new set's tREFIpb or tREFI and the rate in force. Together with the REFab after SRX this never moves a refresh due time later. The first read line after the switch returns alone and measures the return offset again (see Read return), because the PHY's read timing changes with the clock and with RL.

Power states
~~~~~~~~~~~~

``chn_grp_pwr_state`` reports the state. Power-down is reported from the cycle PDE is on the DFI to the cycle before PDX is on the DFI, self-refresh likewise from SRE to SRX, and active otherwise, so an automatic power-down is reported too. Upstream requests are taken in both low-power states. They wait in the queues and wake the channel.

This holds while ``grp_chn_pwr_req`` still asks for the low-power state. Under a held ``PWR_SELF_REF`` request, a channel in self-refresh that takes a request leaves self-refresh (SRX, tXS and the REFab below), serves it together with every request that arrives meanwhile, and enters self-refresh again through the quiesce as soon as it is idle, without waiting for ``sr_idle``. The other channels stay in self-refresh. A held ``PWR_POWER_DOWN`` request works the same way with PDX and PDE, without waiting for ``pd_idle``. ``pwr_ack`` is low until every channel is back in the requested state.

The channel counts idle cycles in normal operation and in power-down. The count restarts in every cycle in which a request is offered or the channel is in neither state, and after such a cycle it stays at zero until the channel is first empty, with the ingress, the transaction queues and every bank queue empty, every bank closed, no read outstanding and no write data still to go to the DFI. A patrol-scrub read or scrub correction that enters the channel once the count runs is no upstream activity, so the count runs on while it is served. One that is still in the channel when a request is offered is waited for like the request's own lines. Refresh does not restart the count either.

The channel is idle, for entry, when it is idle as defined above, every bank queue is empty, every bank is closed and no patrol-scrub read waits. An entry that is due while a patrol-scrub line is in the channel therefore comes as soon as the line has left and its bank is closed.

.. list-table::
   :header-rows: 1

   * - state
     - entered when the channel is idle and
     - entry
     - left on
     - exit
   * - power-down
     - no refresh or RFM is owed, and ``grp_chn_pwr_req`` = ``PWR_POWER_DOWN`` or ``pd_en`` = 1 with ``pd_idle`` idle cycles
     - PDE
     - a request, any positive debt, an RFM request, a scrub read, a training or timing-set request, a self-refresh request, or ``grp_chn_pwr_req`` not ``PWR_POWER_DOWN`` with ``pd_en`` = 0
     - PDX, then tXP before the next command
   * - self-refresh
     - ``grp_chn_pwr_req`` = ``PWR_SELF_REF``, or ``sr_en`` = 1 with ``sr_idle`` idle cycles
     - quiesce, then SRE
     - a request, a training or timing-set request, or ``grp_chn_pwr_req`` not ``PWR_SELF_REF`` with ``sr_en`` = 0, but never within tXS after SRE
     - SRX, then tXS before the next command, then one REFab before any ACT

PDE, like every command on the port, is held until the scheduler takes it, and work that arrives meanwhile wakes the channel right after it. Self-refresh has priority over power-down, and a power-down in progress is left when self-refresh is wanted. The scheduler honors tXP and tXS. The unit itself keeps SRX at least tXS after SRE by presenting it no earlier than floor(tXS / 2) + 3 cycles after the cycle SRE is issued.

The quiesce before SRE pays every positive debt. The interval count and every debt are frozen from SRE to SRX, because the device refreshes itself. After SRX the channel stays stopped until one REFab has been issued and every positive debt has been paid, so normal traffic resumes with no refresh owed. That REFab lowers every debt by one like any other.

Scrub admission
~~~~~~~~~~~~~~~

In normal operation a patrol-scrub read on ``dp_mnt_scrub_*`` is passed to ``mnt_bke_adm`` as ``TXN_SCRUB`` and taken when the bank engine takes it. During initialization, a quiesce, an acknowledged window, a low-power state and the REFab after self-refresh, ``mnt_txq_stop`` is high and the read waits. A scrub read already offered on ``mnt_bke_adm`` is withdrawn in the cycle ``mnt_txq_stop`` rises, even though the bank engine has not taken it, so that no scrub line enters a bank queue while the channel is stopped. The scrubber keeps the request and offers it again afterwards. A fill line is never withdrawn.

``mnt_dp_scrub_hold`` stops the scrubber's interval. It is high over the same span as ``mnt_txq_stop`` except in power-down, from the cycle PDE is presented to the cycle PDX is taken. A scrub read that falls due in power-down therefore wakes the channel, and it is admitted after PDX. Self-refresh is not left for a scrub read, so the interval stops there, and a read that was already due waits for the exit.

Settings
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - field
     - reset value
     - use
   * - ``ref_en``
     - 1
     - refresh counting and requests (tests only at 0)
   * - ``ref_pb_en``
     - 1
     - per-bank refresh; all-bank at 0
   * - ``ref_postpone_max``
     - 8
     - highest debt, urgent at it
   * - ``ref_pullin_max``
     - 8
     - pull-in stops at a debt of minus this
   * - ``ref_early_debt``
     - 2
     - debt at which a busy bank refreshes when it closes
   * - ``rfm_en``, ``rfm_threshold``, ``rfm_ref_decrement``
     - 1, 96, 80
     - refresh management
   * - ``pd_en``, ``pd_idle``
     - 1, 64
     - power-down on idle, after this many idle cycles
   * - ``sr_en``, ``sr_idle``
     - 0, 8,192
     - self-refresh on idle, after this many idle cycles

The timing set supplies ``t_refi_pb``, ``t_refi``, ``t_xs`` and the mode-register values.

Reset
~~~~~

A core reset clears every state, counter, debt and activation count of the unit. In reset and until the cycle after ``grp_chn_clk_ready`` rises, ``dfi_init_start`` is high. Until initialization step 1 has ended, ``dfi_reset_n`` is low, ``up_init_busy``, ``mnt_ing_busy``, ``mnt_bke_hold`` and ``mnt_txq_stop`` are high, no acknowledge is given and no refresh is requested.

Datapath
--------

The datapath (``lbn_datapath``) moves every data beat of the channel. It holds the write buffer (``lbn_wbuf``), drives the DFI write lanes and the read enable (``lbn_dfi_data``), checks and decodes read data and returns it upstream (``lbn_read_return``), and runs the patrol scrubber (``lbn_scrub``). With ECC built in, every 64-bit word on the DFI carries a Hsiao (72,64) check byte. The encoders sit between the write-data RAM output and the DFI write lanes, and the decoders on the DFI read data inputs, eight of each, so one 512-bit beat is coded per cycle in each direction. Neither direction has a 512-bit register.

.. list-table:: Modules
   :header-rows: 1

   * - module
     - contains
   * - ``lbn_wbuf``
     - write-data and write-mask RAMs, write-port and read-port arbitration
   * - ``lbn_dfi_data``
     - drain schedule and started-line FIFO, eight ``lbn_ecc_enc``, read-enable schedule
   * - ``lbn_read_return``
     - ``lbn_read_capture`` (issued-read FIFO, arrival checks, read fault recovery, eight ``lbn_ecc_dec``, RMW merge), read buffer RAM, ``lbn_read_output`` (completion FIFO, copies from the write buffer, output stage)
   * - ``lbn_scrub``
     - patrol timer and address, correction request
   * - ``lbn_ram_fifo``
     - FIFO with its body in a register-file macro and a one-entry output register, which also shows the entry behind the output

RAMs
~~~~

.. list-table::
   :header-rows: 1

   * - RAM
     - words x bits
     - macros in synthesis
     - write port
     - read port, in priority order
   * - write data
     - 64 x 512
     - 8 fakeregfile_64x64
     - RMW merge, then upstream beats
     - drain, then copies to the read buffer
   * - poison (ECC only)
     - 64 x 8, one bit per word
     - 1 fakeregfile_64x64
     - as the write data, one cycle later
     - with the write data
   * - write mask
     - 64 x 64 byte enables
     - 1 fakeregfile_64x64
     - upstream beats, one cycle later
     - RMW merge (ECC) or drain (no ECC), then copies to the read buffer
   * - read buffer
     - 128 x 512, word = 2 tag + beat
     - 16 fakeregfile_64x64
     - decoded read beats, then copies from the write buffer under a byte mask
     - output
   * - issued reads
     - 32 x 46
     - 1 fakeregfile_64x64
     - line start
     - arrival
   * - completions
     - 64 x 14
     - 1 fakeregfile_64x64
     - DRAM reads, then forwarded reads
     - output

Write-buffer words are addressed as 2 line + beat. The drain and the RMW merge follow the DFI and never wait, so they win the port they use. Upstream beats and the copies to the read buffer take the remaining cycles: ``dp_ing_wr_ready`` is low in every cycle reserved for a merge (see the read return), and a copy is not issued while the drain or the merge holds a port it needs. Every RAM read is registered in the RAM, and its data is held until the next read of that RAM.

After reset the write buffer writes zero data and clear poison bits into both words of line 31, so ``dp_ing_wr_ready`` stays low for the first two cycles. Fill lines are drained from these words.

An upstream beat with ``ing_dp_wr_merge`` low writes its data bytes under its mask, replaces the mask word and clears the beat's eight poison bits. With ``ing_dp_wr_merge`` high it writes its data bytes and ORs its mask into the mask word, and the poison bits are kept. The mask word and the poison bits are written in the cycle after the data, from registers, so the ingress line compare behind ``ing_dp_wr_merge`` ends at a flop. Every reader of these words comes later: the RMW read and the drain of a line follow its fill-done, and a linked read copies only after its own DRAM data has returned.

Write drain
~~~~~~~~~~~

``bke_dp_wr_start_valid`` in cycle c pushes the line into the started-line FIFO (eight entries) and sets a bit in a 16-bit schedule shift register, so that beat 0 is read from the write-data RAM in cycle c + ``dfi_t_wrdata`` - 1 and beat 1 in the next cycle. The RAM output drives ``dfi_wrdata`` and, through the encoders, ``dfi_wrdata_ecc`` without a register, so beat k is on the DFI in cycle c + ``dfi_t_wrdata`` + k with ``dfi_wrdata_en``. The RAM holds its output until the next read, and the drain owns the read port in both cycles, so each beat stays on the lanes for its whole cycle. ``dp_ing_drained_*`` reports the line in the cycle after its beat 1 is read, which is cycle c + ``dfi_t_wrdata`` + 1.

A fill line (``bke_dp_wr_start_zero``) is read from line 31, which holds zeros from the clear after reset. Its beats are zero data with zero check bytes, which is the valid code word of zero, and no drained report is sent. Fills therefore must come before the first scrub correction after reset. The initialization sequence guarantees this, because it ends only once the bank engine is idle after the last fill line, and the scrubber starts only after it.

``dfi_t_wrdata`` must be 3 to 17. The upper bound is the depth of the started-line FIFO at one line per two cycles.

ECC code
~~~~~~~~

The code is a Hsiao (72,64) SEC-DED code. Codeword bit j of a word is data bit j for j < 64 and check bit j - 64 otherwise. Check bit r is the XOR of the data bits whose column below has bit r set, so every column of the parity-check matrix has odd weight and the check bits have unit columns. The data columns are the 56 bytes of weight 3 in ascending order, followed by 8'h1f rotated left by 0 to 7. Every check bit then covers exactly 26 data bits.

.. list-table:: Data columns of the check matrix (hex)
   :header-rows: 1
   :stub-columns: 1

   * - bits
     - +0
     - +1
     - +2
     - +3
     - +4
     - +5
     - +6
     - +7
   * - 0
     - 07
     - 0b
     - 0d
     - 0e
     - 13
     - 15
     - 16
     - 19
   * - 8
     - 1a
     - 1c
     - 23
     - 25
     - 26
     - 29
     - 2a
     - 2c
   * - 16
     - 31
     - 32
     - 34
     - 38
     - 43
     - 45
     - 46
     - 49
   * - 24
     - 4a
     - 4c
     - 51
     - 52
     - 54
     - 58
     - 61
     - 62
   * - 32
     - 64
     - 68
     - 70
     - 83
     - 85
     - 86
     - 89
     - 8a
   * - 40
     - 8c
     - 91
     - 92
     - 94
     - 98
     - a1
     - a2
     - a4
   * - 48
     - a8
     - b0
     - c1
     - c2
     - c4
     - c8
     - d0
     - e0
   * - 56
     - 1f
     - 3e
     - 7c
     - f8
     - f1
     - e3
     - c7
     - 8f

The decoder computes the syndrome (the check byte recomputed from the data XOR the received check byte) and classifies the word.

.. list-table:: Decode
   :header-rows: 1

   * - syndrome
     - result
     - data returned
   * - zero
     - no error
     - as received
   * - equal to a data column
     - single-bit error
     - that data bit corrected
   * - of weight 1
     - single-bit error in the check byte
     - as received
   * - any other
     - uncorrectable
     - as received

A poisoned word is written with its check byte inverted (the computed check byte XOR 8'hff). Its syndrome is 8'hff, which has even weight and decodes as uncorrectable for any data. Of the even-weight patterns, 8'hff is the one that the fewest single-bit errors (16 of 72) turn into a correctable syndrome. The write-data RAM keeps one poison bit per word, which the encoder applies when the word is drained.

Read return
~~~~~~~~~~~

``bke_dp_rd_start_valid`` in cycle c pushes the line into the issued-read FIFO together with the expected cycle of its beat 0. It also sets ``dfi_rddata_en`` for cycles c + ``dfi_t_rddata_en`` and c + ``dfi_t_rddata_en`` + 1 through a second schedule shift register. ``dfi_t_rddata_en`` must be at least 1.

The expected cycle of beat 0 is c + 1 + ceil((RL + s + 2) / 2), the PHY read latency of the slot s in which the line's first RD went (``rd_issue_t.start_p1``). The first line after a restart is accepted when its beat 0 arrives in that cycle or up to ``rd_timeout`` cycles later. The number of cycles by which it came late is kept as the return offset, and every later line must deliver its beat 0 exactly that many cycles after its expected cycle. Beat 1 must follow in the next cycle. The oldest issued line is the only one that can match a beat, because the PHY returns lines in issue order.

A restart is a core reset, a read fault recovery, a PHY training window or a timing-set update. The channel notes a training window or an update when it raises ``dfi_phymstr_ack`` or ``chn_grp_tset_ack``, which it does only with no read line outstanding, because the PHY's read timing may change during a window and RL may change with an update.

The first line after a restart returns alone. ``dp_bke_rd_block`` is high from the cycle of its ``bke_dp_rd_start_valid`` up to and including its settle cycle, the cycle after its beat 1 has arrived, so no other read line starts behind it. Writes are not held. The line stays at the head of the issued-read FIFO through the settle cycle, and its completion, its ``dp_bke_rmw_done_*``, its scrub result and its ECC log are given only if no beat arrives in that cycle. The bank engine sees the block in the cycle in which it decides a line start, so the next ``bke_dp_rd_start_valid`` comes two cycles after the settle cycle at the earliest. ``dp_bke_rd_block`` is also high while the issued-read FIFO (32 lines) is full, which only a PHY far later than RL brings about.

An accepted beat is decoded straight from ``dfi_rddata`` and ``dfi_rddata_ecc`` and written in its arrival cycle, depending on its kind. Only its FIFO entry and the OR of its single-bit and double-bit flags are registered, and the line results follow from them.

.. list-table:: Read kinds
   :header-rows: 1

   * - kind
     - written to
     - after beat 1
   * - ``TXN_READ``
     - read buffer word 2 tag + beat
     - completion entry pushed, error flag = uncorrectable word in either beat
   * - ``TXN_RMW``
     - write-data RAM word 2 ``wr_line`` + beat, under the inverse of the line's mask, with the poison bits
     - ``dp_bke_rmw_done_*`` with the line's bank, two cycles after beat 1 is on the DFI
   * - ``TXN_SCRUB``
     - nothing
     - result to the scrubber

Because the writes happen in the arrival cycle, both are announced a cycle ahead. In every cycle the datapath takes the beat that can arrive next: beat 1 after an accepted beat 0, the entry behind the FIFO output after an accepted beat 1, and otherwise beat 0 of the oldest line once its due position is at most one cycle away. During a recovery every cycle counts. For an RMW line the mask word of that beat is read, so it is at the RAM output in the arrival cycle, and the write-data RAM port is reserved for the next cycle. For a read line no copy into the read buffer is issued. Until the return offset is known, the first line after a restart can keep these reservations for up to ``rd_timeout`` cycles, and it keeps them through its settle cycle. A word whose mask bytes are not all set and that decoded as uncorrectable gets its poison bit set, and every other word gets it cleared. Words that the write covers completely are not changed, because their bytes are masked from the merge. The merge mask of a scrub correction on line 31 is read from the mask RAM like any other. The ingress writes it as zero when it accepts the correction, and a later write that coalesces into line 31 adds its own bytes.

The completion FIFO takes one entry per cycle. A DRAM completion wins, and ``dp_ing_fwd_ready`` is low in its cycle. It holds 64 entries, one per tag, so it cannot overflow. A push into an empty FIFO reaches its output register in the next cycle.

The output stage works on the FIFO's output entry and reads beat 0, then beat 1, from the read buffer. A plain read is read out at once. A forwarded read (``from_wbuf``) is first copied beat by beat from the write-data RAM into the read buffer at its tag, and a linked read has the write line's bytes copied over its decoded data under the line's mask. A copy is issued when the write-buffer ports it needs are free and no decoded beat is announced for its write cycle. The read-buffer output drives ``up_rdata`` directly. No other read of that RAM is issued while a beat waits, so the beat stays stable under a stall without a hold register.

.. list-table:: Output timing
   :header-rows: 1

   * - event
     - cycle
   * - completion of a DRAM read pushed, one cycle after its beat 1 is on the DFI and written to the read buffer
     - t
   * - beat 0 read from the read buffer, if nothing is ahead in the completion FIFO
     - t + 1
   * - beat 0 valid on ``up_rdata``
     - t + 2, which is 3 cycles after beat 1 is on the DFI
   * - beat 1 valid on ``up_rdata``
     - the cycle after beat 0 is accepted
   * - ``dp_ing_tag_free_*`` and, for forwarded and linked reads, ``dp_ing_unpin_*``
     - the cycle after beat 1 is accepted

Beat 1 of a line always follows beat 0 of the same line with no other beat between them, and it is valid in the cycle after beat 0 is accepted. The beat 0 of a forwarded or linked line is read from the read buffer two cycles after its second copy at the earliest, and later while the drain, the RMW merge or decoded beats hold the ports its copies need.

Error logging
~~~~~~~~~~~~~

Errors are logged once per line, two cycles after the line's beat 1 is on the DFI, with the line address on ``dp_crg_ecc_addr``. The channel registers raise the interrupt.

.. list-table::
   :header-rows: 1

   * - output
     - set for a line of any kind with
   * - ``dp_crg_ecc_sbe``
     - at least one corrected word in either beat
   * - ``dp_crg_ecc_dbe``
     - at least one uncorrectable word in either beat, poisoned words included
   * - ``dp_crg_rd_fault``
     - one pulse at the end of each read fault recovery
   * - ``dp_crg_scrub_fix``
     - one pulse when the ingress takes a scrub correction

Both ECC outputs can be set in the same cycle. Lines completed by a read fault recovery log no ECC errors. ``dp_crg_rd_beat`` is ``dfi_rddata_valid`` registered, dropped beats included, and ``dp_crg_wr_beat`` is ``dfi_wrdata_en``.

Read fault
~~~~~~~~~~

The channel has a read fault when, while no recovery runs:

- a beat arrives with no read outstanding, or before the oldest read's expected beat 0 cycle plus the return offset (its expected cycle for the first line after a restart);
- the oldest read's beat 0 has not arrived when due, which is its expected cycle plus the return offset, or for the first line after a restart, ``rd_timeout`` cycles after its expected cycle;
- beat 1 does not arrive in the cycle after beat 0;
- a beat arrives in the settle cycle of the first line after a restart.

The fault cycle is the cycle of the beat that shows the fault, or the cycle in which beat 1 was due. A beat 0 that has not arrived when due is taken as a fault in the cycle after its due cycle, because a beat in the due cycle itself is still accepted. The beat that shows the fault is dropped. Recovery then runs in three steps.

1. ``dp_bke_rd_block`` is asserted in the next cycle and stays high until recovery ends. A line that the bank engine decided in the fault cycle still starts in the first cycle of the block, and none starts later. The datapath drops every beat while it waits. The wait lasts ``dfi_t_rdlat_max`` cycles, restarting the count at a line start that still arrives, and at least until the last cycle in which a beat of an issued line may arrive has passed. That cycle is the line's expected beat 0 cycle plus the return offset plus 1, or plus ``rd_timeout`` + 1 for a line issued while the offset was not known, so a late beat of a faulted line is never taken for a line issued after the recovery.
2. Every line still in the issued-read FIFO is completed in order, one beat per cycle, through the normal write path with every word marked uncorrectable. A read completes upstream with the error flag set and its tag is released as usual. An RMW writes its merge with the poison bit set in every word that its mask does not fully cover and reports ``dp_bke_rmw_done_*``. A scrub read is dropped. A line whose beat 0 had already been accepted completes only its beat 1 this way. A fault taken while the first line after a restart is out, up to and including its settle cycle, completes both beats of that line this way, because a beat accepted as its beat 0 may have been its beat 1 or a stray beat. Nothing of that line has been given before.
3. When the FIFO is empty, ``dp_crg_rd_fault`` pulses and ``dp_bke_rd_block`` falls.

The data of a beat completed this way is unspecified, and only its error flag and poison bits are defined.

A late beat of a faulted read arrives during the wait and is dropped. One that arrives after recovery is a stray beat and starts another recovery.

Because every line after the first must keep the return offset, a beat lost or shifted inside a stream of back-to-back lines is a fault at the line it belongs to, and that line and every line issued behind it complete with the error flag. The first line after a restart is measured against the whole window, and because it returns alone, a beat lost or added there is a fault at that line too:

- a lost beat 0 makes beat 1 look like beat 0, and the missing second beat is the fault;
- a lost beat 1 is a fault in the cycle after beat 0;
- two lost beats are a time-out, ``rd_timeout`` cycles after the expected cycle;
- a stray beat just ahead of beat 0 inside the window makes the line's beat 1 arrive in the settle cycle.

A PHY whose read latency is longer than the programmed one by 1 to ``rd_timeout`` cycles runs without faults once the first line has given the offset. The offset is measured again after every training window and timing-set update, so a PHY may change its read latency within the same range during a window. A PHY whose read latency changes at any other time takes one read fault, and the offset is measured again on the next line.

After a fault, RMW lines are poisoned and scrub reads are dropped. A line whose two beats were both accepted before the fault completes normally, except the first line in its settle cycle, and so does every line issued after the recovery. ``CHN_IRQ_STATUS.RD_FAULT`` is set and every tag is released. No line returns wrong data without the error flag.

Patrol scrubber
~~~~~~~~~~~~~~~

With ECC built in and ``scrub_en`` set, the scrubber counts cycles while ``mnt_dp_scrub_hold`` is low, which is in normal operation and in power-down (see Scrub admission), and raises ``dp_mnt_scrub_valid`` after ``scrub_interval`` cycles. The count is compared with the interval a cycle ahead, so a changed ``scrub_interval`` applies from the cycle after it changes. The request holds its address until ``mnt_dp_scrub_ready``, and the timer restarts after it is taken. The maintenance unit admits the request into the bank engine as a ``TXN_SCRUB`` read at the lowest priority.

The next patrol address is a 21-bit line counter that is 0 after reset, goes up by one with each request and wraps, so the whole array is visited in address order. A write of the channel register ``SCRUB_ADDR`` loads it. A request already raised keeps its own address, and a request raised in the cycle of the load takes the loaded one.

.. list-table:: Patrol address ports
   :header-rows: 1

   * - port
     - direction
     - type
     - description
   * - ``crg_dp_scrub_load``
     - in
     - 1
     - one-cycle pulse on a write of ``SCRUB_ADDR``
   * - ``crg_dp_scrub_addr``
     - in
     - ``line_addr_t``
     - address written, used as the next patrol address
   * - ``dp_crg_scrub_next``
     - out
     - ``line_addr_t``
     - next patrol address, read back through ``SCRUB_ADDR`` (0 without ECC)

A scrub read is checked and not returned. A line with a corrected word is sent to the ingress on ``dp_ing_scrub_*`` for a correction. The ingress turns it into an RMW write with an empty mask on write-buffer line 31, which rewrites what DRAM holds at that moment. One correction waits at a time, and a single-bit error found while one waits is left for the next pass. An uncorrectable scrub line is only logged.

Builds without ECC
~~~~~~~~~~~~~~~~~~

With ``ECC_EN`` at 0 there are no encoders, decoders, poison bits, RMW merge or scrubber. ``dfi_wrdata_ecc`` is 0, and the drain reads the mask word with the data word and drives its inverse on ``dfi_wrdata_mask``, so bytes that no write set are left unwritten in DRAM. ``dfi_rddata_ecc`` is ignored. The read fault recovery still returns faulted reads with the error flag set. ``dp_mnt_scrub_valid``, ``dp_ing_scrub_valid``, ``dp_crg_ecc_sbe``, ``dp_crg_ecc_dbe`` and ``dp_crg_scrub_fix`` are 0.

Settings
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - field
     - supported values
     - use
   * - ``t_rl`` (timing set)
     - any
     - expected cycle of read beat 0
   * - ``dfi_t_wrdata`` (timing set)
     - 3 to 17, at most floor((WL - 1) / 2)
     - drain offset
   * - ``dfi_t_rddata_en`` (timing set)
     - 1 to 31
     - read enable offset
   * - ``rd_timeout``
     - 0 to 255
     - return window of the first line after a restart
   * - ``dfi_t_rdlat_max`` (timing set)
     - 0 to 31
     - shortest wait of a read fault recovery
   * - ``scrub_en``, ``scrub_interval``
     - any
     - patrol scrubber

Registers and group control
---------------------------

Software configures the channel group through one APB slave port. Every register lives in the
core clock domain. Registers that the eight channels share (controller settings, the two timing
sets, the fill size and the power-state request) are held once in the group and broadcast. Status,
error logs and counters are held in each channel and reached through that channel's register
window. The C header ``include/lbn_regs.h`` carries every offset, field position and reset value
given here.

Clock domains
~~~~~~~~~~~~~

======  ========  ==========================================================  ==================================================
domain  clock     reset                                                       contents
======  ========  ==========================================================  ==================================================
core    ``clk``   ``rst_n``, asserted asynchronously, released on ``clk``     channels, group registers, core half of the bridge
APB     ``pclk``  ``presetn``, asserted asynchronously, released on ``pclk``  APB half of the bridge
======  ========  ==========================================================  ==================================================

The two clocks are unrelated. Each reset is released through a two-stage synchronizer on its own
clock, so the logic behind it leaves reset two clock edges after the reset input rises.

APB bridge
~~~~~~~~~~

The bridge is the only crossing between the domains. The APB half captures a transfer into a set
of address and data registers, raises a request level and holds both until the core has answered.
The core half sees the request through a two-stage synchronizer, performs the register access,
stores the read data and error in its own registers and raises an acknowledge level, which the APB
half sees through a synchronizer in turn. The APB half then completes the transfer and lowers the
request, and the core half lowers the acknowledge. The captured address, data and response
registers are not reset, because they are only read while the request or acknowledge that covers
them is stable.

The handshake is four-phase rather than a toggle. A reset of either half returns its level to the
idle value, and an idle level never reads as a new request, so no transfer is replayed after a
reset.

Each reset is carried into the other domain as a clear handshake. After its reset, a half holds a
clear level high until the other half acknowledges it, and the other half clears its own side of
the transfer handshake synchronously when it sees that level. The core half acknowledges the APB
clear only when no access is in progress and its acknowledge is low. The APB half acknowledges the
core clear after it has ended the transfer in flight with PSLVERR and lowered its request. Both
halves wait until the clear level and its acknowledge are low again before they take the next
transfer. No half is cleared by the other domain's reset signal directly, so a register write in
the core domain is never cut short by the APB reset.

Transfers
^^^^^^^^^

The port follows APB with wait states and PSLVERR, without PSTRB or PPROT. PREADY is high only in
the access phase. Address bits 1:0 are ignored. A transfer in normal operation ends at most 10
``clk`` cycles plus 8 ``pclk`` cycles after its setup phase begins, whether or not another transfer
precedes it directly. A read that is answered with PSLVERR returns zero data.

==================================================================  ==============================
condition                                                           answer
==================================================================  ==============================
address not in the map                                              PSLVERR, no effect
write to the active timing set                                      PSLVERR, no effect
write to a set, ``TSET_CTRL`` or ``FREQ_CTRL`` while an apply runs  PSLVERR, no effect
write of ``APPLY`` for a set that breaks a rule of Timing           PSLVERR, no effect
core domain in reset, or its clear handshake not yet complete       PSLVERR, no effect
APB clear handshake not yet complete, core domain running           wait states until it completes
write to a read-only register or field                              OKAY, no effect
==================================================================  ==============================

Register map
~~~~~~~~~~~~

Group registers occupy 0x0000 to 0x0FFF. Channel n has a window of 0x100 bytes at 0x1000 + n *
0x100, for n from 0 to 7. Every register is 32 bits wide. Access types are RO (read only), RW, W1C
(write one to clear) and WO (write only, reads as zero). Reserved bits read as zero and ignore
writes.

======  =================  ======  ==========  =======================================
offset  register           access  reset       content
======  =================  ======  ==========  =======================================
0x000   ``ID``             RO      0x0001080F  build options, channel count, version
0x010   ``REF_CTRL``       RW      0x00002883  refresh settings
0x014   ``RFM_CTRL``       RW      0x00506001  refresh-management settings
0x018   ``SCHED_CTRL``     RW      0x08100410  page policy and scheduling limits
0x01C   ``WQ_CTRL``        RW      0x02000818  write-queue drain settings
0x020   ``PD_CTRL``        RW      0x00400001  power-down and self-refresh enables
0x024   ``SR_IDLE``        RW      0x00002000  self-refresh idle time
0x028   ``SCRUB_CTRL``     RW      0x10000000  patrol scrubber
0x02C   ``DFI_CTRL``       RW      0x40000000  read time-out
0x030   ``FILL_ROWS``      RW      0x00010000  rows filled at initialization
0x034   ``QOS_CTRL``       RW      0x00000401  read-class priority
0x048   ``FREQ_CTRL``      RW      0x10000100  time limits of a frequency switch
0x040   ``TSET_CTRL``      RW, WO  0x00000000  timing-set select and apply
0x044   ``TSET_STATUS``    RO      0x00000000  active timing set, apply state, clock handshake
0x050   ``PSTATE_REQ``     RW      0x00000000  power-state request
0x054   ``PSTATE_STATUS``  RO      0x00000100  agreed power state, acknowledge, target
0x060   ``IRQ_STATUS``     W1C,RO  0x00000000  group interrupt causes, channel lines
0x064   ``IRQ_ENABLE``     RW      0x0000FF0C  interrupt enables
0x080   ``TSET_A``         RW      see below   timing set A, nine registers
0x0C0   ``TSET_B``         RW      see below   timing set B, nine registers
======  =================  ======  ==========  =======================================

The reset value of ``ID`` is that of the default build. Its option bits read as the build's own
parameters.

Build ID
^^^^^^^^

=====  ===============  =============================
bits   field            value
=====  ===============  =============================
0      ``ECC_EN``       ECC built in
1      ``GUARD_EN``     row-hit guard built in
2      ``RFM_EN``       refresh management built in
3      ``COUNTERS_EN``  performance counters built in
11:8   ``CHANNELS``     8
31:16  ``VERSION``      0x0001
=====  ===============  =============================

Controller settings
^^^^^^^^^^^^^^^^^^^

These registers hold every field of the controller settings (``ctrl_cfg_t`` in ``lbn_pkg``) and
drive all eight channels. A write takes effect in the channels in the cycle after it is performed.
The refresh, RFM and read time-out settings must be changed only while the channels are idle,
because the channels do not quiesce for them.

==============  =====  ===================  =====  =============================================
register        bits   field                reset  meaning
==============  =====  ===================  =====  =============================================
``REF_CTRL``    0      ``REF_EN``           1      refresh enabled
``REF_CTRL``    1      ``REF_PB_EN``        1      per-bank refresh, else all-bank
``REF_CTRL``    7:4    ``POSTPONE_MAX``     8      refreshes a bank may owe
``REF_CTRL``    11:8   ``PULLIN_MAX``       8      refreshes a bank may pull in
``REF_CTRL``    15:12  ``EARLY_DEBT``       2      debt at which a closing bank refreshes early
``RFM_CTRL``    0      ``RFM_EN``           1      refresh management enabled
``RFM_CTRL``    15:8   ``THRESHOLD``        96     activations that schedule an RFMpb
``RFM_CTRL``    23:16  ``REF_DECREMENT``    80     count removed by one refresh
``SCHED_CTRL``  7:0    ``PAGE_IDLE_CLOSE``  16     idle cycles before an open row is closed
``SCHED_CTRL``  11:8   ``STREAK_MAX``       4      row hits admitted while a miss waits
``SCHED_CTRL``  21:16  ``DRAIN_MAX``        16     writes per drain while reads wait
``SCHED_CTRL``  28:24  ``TURN_MAX``         8      lines started past a head of the other direction
``WQ_CTRL``     5:0    ``HIGH_MARK``        24     write-queue level that starts a drain
``WQ_CTRL``     13:8   ``LOW_MARK``         8      write-queue level that ends a drain
``WQ_CTRL``     25:16  ``AGE_MAX``          512    cycles before the oldest write forces a drain
``PD_CTRL``     0      ``PD_EN``            1      power-down on idle
``PD_CTRL``     1      ``SR_EN``            0      self-refresh on long idle
``PD_CTRL``     25:16  ``PD_IDLE``          64     idle cycles before power-down
``SR_IDLE``     15:0   ``SR_IDLE``          8192   idle cycles before self-refresh
``SCRUB_CTRL``  0      ``SCRUB_EN``         0      patrol scrubber enabled
``SCRUB_CTRL``  31:16  ``INTERVAL``         4096   cycles between scrub reads
``DFI_CTRL``    31:24  ``RD_TIMEOUT``       64     cycles before a missing read is a fault
``QOS_CTRL``    0      ``PRIO_EN``          1      critical reads granted and started first
``QOS_CTRL``    11:8   ``RUN_MAX``          4      critical grants or lines that pass an ordinary read
``FILL_ROWS``   16:0   ``ROWS``             65536  rows filled at initialization
==============  =====  ===================  =====  =============================================

``FILL_ROWS`` drives ``grp_chn_fill_rows``. Each channel samples it when its initialization fill
starts, so software that wants a smaller fill must write it during the power-up waits.

Timing sets and apply
^^^^^^^^^^^^^^^^^^^^^

Two timing sets, A and B, each hold every field of ``timing_t``, in DRAM clocks except the DFI
latencies, and a frequency code. Both reset to the default timing table and the reset code 0, and
set A is active after reset. The channels see only the active set (``grp_chn_timing``), which is
copied from the register set at the moment of an apply, and the group keeps the code of the active
set beside it. Software writes each set in the clocks of its own frequency.

======  ====  ============  ===================  ================  ===================
offset  name  bits 7:0      bits 15:8            bits 23:16        bits 31:24
======  ====  ============  ===================  ================  ===================
+0x00   TIM0  ``T_RC`` 41   ``T_RAS`` 27         ``T_RP`` 15       ``T_RRD`` 2
+0x04   TIM1  ``T_FAW`` 15  ``T_CCD`` 1          ``T_RCD_RD`` 15   ``T_RCD_WR`` 6
+0x08   TIM2  ``T_RL`` 15   ``T_WL`` 9           ``T_WTR`` 3       ``T_RTP`` 4
+0x0C   TIM3  ``T_WR`` 18   ``T_RTRS`` 1         ``T_RREFD`` 8     ``T_MRD`` 9
+0x10   TIM4  ``T_XP`` 7    ``T_RDDATA_EN`` 7    ``T_WRDATA`` 4    ``T_RDLAT_MAX`` 16
======  ====  ============  ===================  ================  ===================

======  ====  =================  ===================
offset  name  bits 9:0 or 11:0   bits 25:16 or 27:16
======  ====  =================  ===================
+0x14   TIM5  ``T_RFC_PB`` 252   ``T_RFC_AB`` 342
+0x18   TIM6  ``T_RFM_PB`` 180   ``T_XS`` 351
+0x1C   TIM7  ``T_REFI_PB`` 438  ``T_REFI`` 3510
+0x20   TIM8  ``FREQ`` 0 (4:0)
======  ====  =================  ===================

Each field is shown with its reset value. ``T_REFI_PB`` and ``T_REFI`` use 12-bit fields (11:0
and 27:16), and the other four in TIM5 to TIM7 use 10-bit fields. The three DFI latencies in TIM4
(``dfi_t_rddata_en``, ``dfi_t_wrdata`` and ``dfi_t_rdlat_max``, the longest PHY read latency)
count controller cycles and use bits 4:0 of their byte. Bits 7:5 of each are reserved.

The register reset values are TIM0 0x020F1B29, TIM1 0x060F010F, TIM2 0x0403090F, TIM3 0x09080112,
TIM4 0x10040707, TIM5 0x015600FC, TIM6 0x015F00B4, TIM7 0x0DB601B6 and TIM8 0x00000000. Bits 31:5
of TIM8 are reserved.

===============  =====  ==============  ======  =====  ==============================================
register         bits   field           access  reset  meaning
===============  =====  ==============  ======  =====  ==============================================
``TSET_CTRL``    0      ``SELECT``      RW      0      set to make active on the next apply
``TSET_CTRL``    8      ``APPLY``       WO      0      one starts an apply of ``SELECT``
``TSET_STATUS``  0      ``ACTIVE``      RO      0      set that drives the channels
``TSET_STATUS``  8      ``BUSY``        RO      0      an apply is running
``TSET_STATUS``  9      ``SWITCH``      RO      0      the running apply is a frequency switch
``TSET_STATUS``  16     ``REFUSED``     RO      0      the last apply was a switch that a PHY refused
``TSET_STATUS``  17     ``LOCK_LATE``   RO      0      a PHY locked later than ``LOCK_MAX`` in the
                                                       last switch
``TSET_STATUS``  20     ``CLK_READY``   RO      0      the clock handshake after the core reset has
                                                       ended (``grp_chn_clk_ready``)
``TSET_STATUS``  28:24  ``CLK_FREQ``    RO      0      ``clk_freq`` sampled at the last acknowledge
``TSET_STATUS``  29     ``CLK_REQ``     RO      0      ``clk_req``
``TSET_STATUS``  30     ``CLK_ACK``     RO      0      ``clk_ack`` after its synchronizer
``FREQ_CTRL``    15:0   ``ACCEPT_MAX``  RW      256    cycles the PHYs have to accept a change
``FREQ_CTRL``    31:16  ``LOCK_MAX``    RW      4096   cycles from the end of the DFI handshake to a
                                                       late lock
===============  =====  ==============  ======  =====  ==============================================

``REFUSED`` and ``LOCK_LATE`` keep their value until the next apply starts. ``FREQ_CTRL`` is
written only while no apply runs, like the timing sets.

Software writes the new values into the inactive set, then writes ``TSET_CTRL`` with ``SELECT``
naming that set and ``APPLY`` set, and polls ``BUSY`` or waits for the interrupt. An apply of a set
whose ``FREQ`` equals the code of the active set is a timing-set update. An apply of a set with
another code is a frequency switch (see Frequency switch). The compare uses the group's copy of the
active code, which software cannot write. An update runs as follows.

1. The group raises ``grp_chn_tset_req`` to all channels.
2. Each channel quiesces (admissions stop, lines in flight finish, banks close within their
   timings, owed refreshes are paid) and raises ``chn_grp_tset_ack``. It keeps paying the
   refreshes that fall due while it waits.
3. When every acknowledge is high, the group copies the selected set to ``grp_chn_timing`` and, in
   the next cycle, pulses ``grp_chn_tset_load`` for one cycle with the new values present.
4. In the cycle after the load pulse the group lowers ``grp_chn_tset_req``. Each channel holds
   every interval running at the load to the later of its old end and its new length, writes each
   of ``MR_RL``, ``MR_WL`` and ``MR_WR`` whose value differs in the new set, then resumes and
   lowers its acknowledge.
5. When every acknowledge is low, ``BUSY`` falls and ``IRQ_STATUS.TSET_DONE`` is set
   (``ACTIVE`` changed at the copy of step 3).

``grp_chn_timing`` does not change before every acknowledge is high. An apply that names the
active set reloads the same values through the same sequence. A write of ``TSET_CTRL`` with
``APPLY`` set is checked against the rules of Timing on the set it names, and a set that breaks one
of them is refused with PSLVERR, leaving ``SELECT`` and the active set unchanged. Software must
also keep the refresh-free span of a timing-set update within the training-window limit (see
Timing-set update), which the group does not check.

Frequency switch
^^^^^^^^^^^^^^^^

A frequency switch changes the clock of the whole group. It runs through self-refresh, so that no
time counted in the old clocks is carried into the new frequency and the device needs no external
refresh while the clock changes. ``SWITCH`` is high while it runs.

.. list-table::
   :header-rows: 1

   * - step
     - group
     - ends when
   * - S1
     - raises ``grp_chn_tset_req`` with ``grp_chn_tset_switch`` in the cycle after the ``APPLY`` write
     - every ``chn_grp_tset_ack`` is high: each channel has quiesced, paid its debt and entered self-refresh
   * - S2
     - raises ``dfi_init_start`` with the new code on ``dfi_frequency``
     - every ``dfi_init_complete`` is low in one cycle from r + 3 to r + max(``ACCEPT_MAX``, 3), r being the first cycle with ``dfi_init_start`` high, or else the switch is refused in the next cycle
   * - S3
     - copies the set to ``grp_chn_timing`` and pulses ``grp_chn_tset_load`` as in an update; ``ACTIVE`` and the active code change here
     - the load pulse
   * - S4
     - raises ``clk_req`` with the new code
     - the acknowledge with the requested code is seen; ``clk_req`` and ``dfi_init_start`` fall together
   * - S5
     - waits for the PHYs to lock
     - every ``dfi_init_complete`` is high
   * - S6
     - lowers ``grp_chn_tset_req``
     - every acknowledge is low and ``clk_ack`` is seen low; ``BUSY`` falls and ``TSET_DONE`` is set

The load comes only after every PHY has accepted, so a refused switch has nothing to undo. When a
PHY has not accepted in time (see Initialization and frequency handshake), ``dfi_frequency``
returns to the active code, ``dfi_init_start`` falls in the next cycle, and the group waits until
every ``dfi_init_complete`` is high again. It then lowers ``grp_chn_tset_req``, the channels leave
self-refresh under the old set, and when every acknowledge is low, ``BUSY`` falls and ``REFUSED``
and ``IRQ_STATUS.TSET_REFUSED`` are set. The clock is not touched and ``TSET_DONE`` is not set.

A lock timer starts when ``dfi_init_start`` falls, after a change or a refusal. When it reaches
``LOCK_MAX`` cycles with a PHY still not locked, ``LOCK_LATE`` and ``IRQ_STATUS.TSET_LOCK_LATE``
are set, and the group goes on waiting, because no command can be sent through a PHY that is not
locked.

While a switch runs, ``pwr_state`` and ``pwr_ack`` keep their values and ``PSTATE_DONE`` is not
set. They follow the channels again from the cycle after ``BUSY`` falls.

The table gives what each event does at each step. The steps of a channel are its quiesce, its
self-refresh with the acknowledge high (S1 to S6), and its exit after ``grp_chn_tset_req`` falls.

============================  =============================================================================
event                         effect
============================  =============================================================================
core reset                    At any step the switch is abandoned and the core domain returns to its reset
                              state, set A active. The clock source finishes a change it has taken, and the
                              group runs its clock handshake for the reset code before initialization (see
                              Clock source), so the device is initialized again at the reset frequency.
APB reset                     No effect on a running switch. A ``TSET_CTRL`` write in flight is performed
                              whole or not at all, and an apply it started runs to its end.
training request              Before a channel acknowledges, training is served first at the quiet point
                              and the quiesce for the switch follows. Once the channel acknowledges, the
                              request waits until the acknowledge falls and is then served by a new
                              quiesce.
power-state request           Taken by the channels only after their acknowledge has fallen, then served
                              as usual. ``pwr_state`` and ``pwr_ack`` hold until ``BUSY`` falls.
apply during initialization   Waits. The channels acknowledge only after initialization has ended, and the
                              group starts no switch before its clock handshake after the reset has ended.
second apply                  Refused with PSLVERR at every step, like any write of ``TSET_CTRL`` while
                              ``BUSY`` is high.
PHY refusal                   Possible only in S2, and ends the switch as described above.
late lock                     Possible only in S5, and sets ``LOCK_LATE`` while the switch goes on.
============================  =============================================================================

Duration of a switch
^^^^^^^^^^^^^^^^^^^^

A switch spends cycles of the old clock up to the clock request, the clock source's own time, and
cycles of the new clock from the acknowledge. From the ``APPLY`` write to the fall of ``BUSY`` it
takes

    T = N_old x t_old + T_source + N_new x t_new

where t_old and t_new are the ``clk`` periods at the old and the new code. Cycle P is the core
cycle in which the ``TSET_CTRL`` write takes effect, a primed field (tXS') is that of the new set,
and every command goes out as early as its spacing allows.

``grp_chn_tset_req`` rises in cycle P + 1. Q is the number of cycles from there to the cycle in
which the SRE of the slowest channel is on the DFI. It is 4 for a channel that is idle with every
bank closed and no refresh owed. Lines in flight, bank closes, the owed refreshes that the quiesce
pays (Quiesce step 3) and the spacing of SRE after the last of them add to it. The group raises
``dfi_init_start`` three cycles after that SRE, in cycle r. If every ``dfi_init_complete`` is low
from cycle r + d, the group takes the accept in cycle r + max(d, 3), pulses the load three cycles
later (cycle L) and raises ``clk_req`` in the cycle after the load. The old clock therefore runs

    N_old = Q + max(d, 3) + 8

cycles from cycle P to the first cycle with ``clk_req`` high, 15 at the least.

T_source runs from the start of that cycle to the start of the cycle in which ``clk_ack`` rises.
It is the time of the source alone, made of its reaction to ``clk_req`` (at most 32 cycles), the
glitch-free change with any stop of the clock, and its delay from setting ``clk_freq`` to raising
``clk_ack``.

The new clock is counted from the cycle c in which ``clk_ack`` rises. The group takes the
acknowledge in cycle c + 2 + s, where s is 1 when ``clk_freq`` also changed in cycle c and 0
otherwise, and lowers ``clk_req`` and ``dfi_init_start`` in the next cycle. If every
``dfi_init_complete`` is high t_lock cycles after that fall, the group takes the lock in cycle
c + 3 + s + max(t_lock, 3) and lowers ``grp_chn_tset_req`` two cycles later. Each channel then has
SRX on the DFI two cycles after the fall of the request, in cycle c + 7 + s + max(t_lock, 3), unless
one of three earlier waits ends later:

- the residency, which presents SRX no earlier than floor(tXS' / 2) + 3 cycles after cycle L,
- the load hold of Timing-set update, which keeps every command from the slots before
  2 (L + 1) + H',
- tXS of the old set after SRE, which the scheduler keeps as an interval running at the load.

These waits count cycles of both clocks, so with a fast source and fast PHYs they set the time of
SRX. The channel issues the REFab owed after self-refresh tXS' after SRX, writes the n registers
that differ (0 to 3) from tRFCab' after the REFab, tMRD' apart, and lowers its acknowledge in the
cycle in which the last write is on the DFI, or two cycles after the REFab when nothing is written.
``BUSY`` falls two cycles after the last acknowledge falls, once ``clk_ack`` has been seen low. With SRX
on the DFI in cycle X,

    N_new = X - c + ceil((tXS' + tRFCab' + (n - 1) x tMRD') / 2) + 2    for n of 1 to 3

    N_new = X - c + ceil(tXS' / 2) + 4                                   for n = 0

Each spacing can take one cycle more where the slot of its command falls that way.

On idle channels, from the reset set A at code 0 (2,222 ps) to the set B of the frequency tests at
code 1 (4,444 ps), with PHYs that accept in 6 cycles and lock in 24 and a clock source
that stops the clock for 40 ns, a switch from A to B took 2,210 ns and the switch back 1,880 ns
from the start of the ``APPLY`` write to the read that saw ``BUSY`` low (``top_freq_switch_perf``).

The device receives no REF from the last one before SRE to the REFab after SRX, and it refreshes
itself from SRE to SRX. The group sets no limit on the self-refresh span, because it waits for the
clock source and for the PHY lock without a time-out (``LOCK_MAX`` only reports a late lock).
Outside self-refresh the span is bounded by the refresh debt, which counts no cycle from SRE to SRX.

- At the quiet point before SRE every debt is at most zero, so no more than ``ref_pullin_max`` of a
  bank's ticks fall between its last refresh and that point.
- Ticks go on until SRE is on the DFI, which can wait for tRFCab after the last refresh of the
  quiesce. A bank that gets a tick meanwhile enters self-refresh owing one refresh.
- A tick falls in the cycle after SRX is on the DFI. The REFab tXS' after SRX lowers every debt by
  one, and the channel pays any debt that is still positive before the mode-register writes.

As long as the wait for SRE and tXS' are each shorter than a round of ticks (8 x tREFIpb_eff in
per-bank mode, tREFI_eff in all-bank mode), no debt exceeds two around a switch, and the deadline
rule of Deadline holds across it with ``ref_postpone_max`` at 2 or more.

Model checking of the frequency switch
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The handshakes among the group, two channels, two PHYs and the clock source were model-checked in
Murphi before the RTL was written (``model/lbn_freq_switch.m``, run by ``make model``). Every level
change is an event, the clock acknowledge and code cross through a synchronizer, a core reset can
strike at any step, a PHY can refuse or accept late at any step where it may answer, and a change
that the receiving state does not expect is an error. The model checks that no state deadlocks,
that the clock request and the load come only after every channel acknowledges and every PHY has
accepted, that the channels initialize only with the clock at the reset code and no change
running, that a finished switch leaves the clock, the active code and every PHY at the new code,
and that a refused one leaves them at the old. The rules below are the ones the model needed, and
each constant of the model that restores an earlier rule shows its counterexample, which
``make model`` checks as well.

.. list-table::
   :header-rows: 1

   * - counterexample
     - rule taken
   * - A core reset after the source has taken the request for a new code but before it acknowledges. The group sees the acknowledge low and the old code, skips the handshake and lets the channels initialize while the clock changes.
     - After a reset the handshake for the reset code always runs, and the code is checked at the acknowledge.
   * - As above, with the clock already changed. The group takes the late acknowledge of the old change as the answer to its new request.
     - A code taken at the acknowledge that is not the code requested makes the group ask again.
   * - After a reset the source raises the old acknowledge and drops it at once, then takes the new request. The group, whose synchronizer shows the old pulse late, reads ``clk_freq`` while it changes.
     - ``clk_freq`` passes through a synchronizer and is taken only when it has been the same for two cycles.
   * - Two core resets in quick succession. The group asks again while an acknowledge is still in its synchronizer or before the source has seen the request low, and matches a stale acknowledge while a change still runs.
     - ``clk_req`` stays low for 32 cycles after a reset, the source sees each change within 32 cycles, and a request waits for three cycles of low acknowledge.
   * - A refusal that lowered ``dfi_init_start`` with the new code still on ``dfi_frequency``. A PHY that accepted in that cycle relocked for the new code at the old clock.
     - ``dfi_frequency`` returns to the code in force before ``dfi_init_start`` falls, and a PHY locks for the code shown when it sees the fall.
   * - After a reset a PHY took the reset's ``dfi_init_start`` as a change and accepted it in the cycle in which the channel saw ``dfi_init_complete`` high, so initialization started while the PHY relocked.
     - The channel lowers ``dfi_init_start`` after ``grp_chn_clk_ready`` and takes only a completion from the third cycle after the fall.
   * - A PHY kept its lock through a clock change after a reset and was used at the wrong clock. A PHY raised ``dfi_init_complete`` before ``dfi_init_start`` fell.
     - Both are PHY rules of Initialization and frequency handshake.

A late acknowledge of a same-code request can still come while the group is idle, for example a
request for the reset code, a reset, and the same request again. The group ignores it, and the
model shows that no clock change comes of it.

The model has no cycle counts, so ``ACCEPT_MAX``, ``LOCK_MAX`` and the late lock are left out, the
time-out is a free choice while a PHY has not accepted, and a PHY always locks in the end. Quiesce,
self-refresh, refresh, the mode-register writes, training, power states and traffic are single
steps of a channel. Registers, PSLVERR, interrupts and the APB reset are left out, and software
writes only the inactive set's code while no apply runs. The model has two of the eight channels,
three codes and at most three core resets a run, which always reset the group and the channels
together. It starts idle at set A with every PHY locked. The clock source's glitch-free switching
and its effect on device timing are not modelled.

Power state
^^^^^^^^^^^

The ``pwr_req`` port and ``PSTATE_REQ`` each request a power state: 0 active, 1 power-down, 2
self-refresh. The value 3 counts as self-refresh. The deeper of the two requests goes to every
channel as ``grp_chn_pwr_req``, two ``clk`` cycles after a change of the port or one cycle after the
register write. ``pwr_state`` is the state that every channel reports on ``chn_grp_pwr_state``,
updated one cycle after all eight agree and held while they disagree. ``pwr_ack`` is high one
cycle after every channel meets ``grp_chn_pwr_req``. ``IRQ_STATUS.PSTATE_DONE`` is set when
``pwr_ack`` rises.

=======================  ==================================================================
``grp_chn_pwr_req``      a channel meets it while it reports
=======================  ==================================================================
``PWR_ACTIVE``           ``PWR_ACTIVE``, ``PWR_POWER_DOWN`` while ``pd_en`` = 1, or
                         ``PWR_SELF_REF`` while ``sr_en`` = 1
``PWR_POWER_DOWN``       ``PWR_POWER_DOWN``
``PWR_SELF_REF``         ``PWR_SELF_REF``
=======================  ==================================================================

A channel that entered power-down or self-refresh on its own idle timer leaves it at the next
request, so with active requested it counts as active and ``pwr_ack`` stays high while it sleeps.

=================  =====  ==========  =====  ===================
register           bits   field       reset  meaning
=================  =====  ==========  =====  ===================
``PSTATE_REQ``     1:0    ``STATE``   0      register request
``PSTATE_STATUS``  1:0    ``STATE``   0      ``pwr_state``
``PSTATE_STATUS``  8      ``ACK``     1      ``pwr_ack``
``PSTATE_STATUS``  17:16  ``TARGET``  0      ``grp_chn_pwr_req``
=================  =====  ==========  =====  ===================

Interrupt
^^^^^^^^^

``irq`` is high one cycle after any bit of ``IRQ_STATUS`` is set together with its bit in
``IRQ_ENABLE``. A channel line is the channel's own interrupt, which is its ``CHN_IRQ_STATUS``
masked by its ``CHN_IRQ_ENABLE``. A cause that is set in the same cycle as its W1C write stays
set.

==============  ====  ==================  ======  =====  ====================================
register        bits  field               access  reset  meaning
==============  ====  ==================  ======  =====  ====================================
``IRQ_STATUS``  0     ``TSET_DONE``       W1C     0      a timing-set apply finished
``IRQ_STATUS``  1     ``PSTATE_DONE``     W1C     0      ``pwr_ack`` rose
``IRQ_STATUS``  2     ``TSET_REFUSED``    W1C     0      a PHY refused a frequency switch
``IRQ_STATUS``  3     ``TSET_LOCK_LATE``  W1C     0      a PHY locked later than ``LOCK_MAX``
``IRQ_STATUS``  15:8  ``CHANNEL``         RO      0      interrupt line of channel 0 to 7
``IRQ_ENABLE``  0     ``TSET_DONE``       RW      0
``IRQ_ENABLE``  1     ``PSTATE_DONE``     RW      0
``IRQ_ENABLE``  2     ``TSET_REFUSED``    RW      1
``IRQ_ENABLE``  3     ``TSET_LOCK_LATE``  RW      1
``IRQ_ENABLE``  15:8  ``CHANNEL``         RW      0xFF
==============  ====  ==================  ======  =====  ====================================

Channel registers
~~~~~~~~~~~~~~~~~

Each window is served by the channel's own register block (``lbn_chan_regs``) on the
``grp_chn_reg_*`` ports. A write takes effect in the cycle of the access. Read data is returned
in the next cycle and shows the register as it is in that cycle. Offsets 0x50 to 0xFC are
unmapped, and 0x44 reads as zero.

======  ===================  ======  ==========  ===============================================
offset  register             access  reset       content
======  ===================  ======  ==========  ===============================================
0x00    ``CHN_IRQ_STATUS``   W1C     0x00000000  error causes
0x04    ``CHN_IRQ_ENABLE``   RW      0x00000000  enables of the causes
0x08    ``CHN_ECC_FIRST``    RO      0x00000000  first ECC error since the log was cleared
0x0C    ``CHN_ECC_LAST``     RO      0x00000000  latest ECC error
0x10    ``CHN_ECC_COUNT``    RO      0x00000000  lines with corrected and uncorrectable words
0x14    ``CHN_PROTO_LOG``    RO      0x00000000  latest protocol error
0x18    ``CHN_LOG_CTRL``     WO      0x00000000  bit 0 clears the error log
0x1C    ``CHN_SCRUB_ADDR``   RW      0x00000000  next patrol-scrub line address
0x20    ``CHN_CNT_CTRL``     RW, WO  0x00000001  counter enable and clear
0x24    ``CHN_CNT_ACT``      RO      0           ACT commands
0x28    ``CHN_CNT_RD_LINE``  RO      0           lines read from DRAM
0x2C    ``CHN_CNT_WR_LINE``  RO      0           lines written to DRAM
0x30    ``CHN_CNT_RD_BEAT``  RO      0           512-bit read beats on the DFI
0x34    ``CHN_CNT_WR_BEAT``  RO      0           512-bit write beats on the DFI
0x38    ``CHN_CNT_REF``      RO      0           REFpb and REFab commands
0x3C    ``CHN_CNT_RFM``      RO      0           RFMpb commands
0x40    ``CHN_CNT_CYCLE``    RO      0           controller cycles, 32 bits
0x48    ``CHN_CNT_OCC``      RO      0           sum of read- and write-queue occupancy, 38 bits
======  ===================  ======  ==========  ===============================================

Status and error log
^^^^^^^^^^^^^^^^^^^^

======================  =====  =============  ====================================
register                bits   field          set by
======================  =====  =============  ====================================
``CHN_IRQ_STATUS``      0      ``ECC_SBE``    corrected single-bit error
``CHN_IRQ_STATUS``      1      ``ECC_DBE``    uncorrectable error
``CHN_IRQ_STATUS``      2      ``RD_FAULT``   channel read fault
``CHN_IRQ_STATUS``      3      ``PROTO_ERR``  read with an outstanding tag
``CHN_IRQ_STATUS``      4      ``SCRUB_FIX``  patrol-scrub correction written back
``CHN_ECC_FIRST/LAST``  20:0   ``ADDR``       line address of the error
``CHN_ECC_FIRST/LAST``  30     ``DBE``        1 for an uncorrectable error
``CHN_ECC_FIRST/LAST``  31     ``VALID``      an error is logged
``CHN_ECC_COUNT``       15:0   ``SBE``        lines with a corrected word
``CHN_ECC_COUNT``       31:16  ``DBE``        lines with an uncorrectable word
``CHN_PROTO_LOG``       5:0    ``TAG``        tag of the latest protocol error
``CHN_PROTO_LOG``       31     ``VALID``      a protocol error is logged
======================  =====  =============  ====================================

``CHN_IRQ_ENABLE`` has the bit layout of ``CHN_IRQ_STATUS``. A status bit and the log take a cause
at the end of the cycle in which the channel reports it. Writing one to ``CHN_LOG_CTRL`` bit 0 zeroes ``CHN_ECC_FIRST``,
``CHN_ECC_LAST``, ``CHN_ECC_COUNT`` and ``CHN_PROTO_LOG``. The status bits are cleared only by
their W1C writes. Without ECC the ECC log reads as zero and bits 0, 1 and 4 of the status and
enable registers are reserved.

``CHN_ECC_COUNT`` counts lines read from the DRAM, whether for a read, a read-modify-write or a
patrol scrub. ``SBE`` moves by one for a line in which at least one word was corrected, and
``DBE`` by one for a line with at least one uncorrectable word, poisoned words included, however
many words of either beat are affected. A line with both kinds of word moves both fields. Each
field stops at 0xFFFF. Every read of a line counts again.

Patrol-scrub address
^^^^^^^^^^^^^^^^^^^^

``CHN_SCRUB_ADDR`` bits 20:0 hold a channel line address (row in 20:5, bank in 4:2, line column
in 1:0), and the other bits read as zero. A write sets the address of the scrubber's next patrol
read. A patrol read that the scrubber has already requested keeps its own address, the next read
uses the written address and the patrol continues upward from it. A read returns the address of
the next patrol read. The register is reserved without ECC.

Counters
^^^^^^^^

With ``COUNTERS_EN`` the window holds the counters below. Without it every counter register and
``CHN_CNT_CTRL`` read as zero and no counter logic is built.

================  ====  ==========  ======  ========================
register          bits  field       access  meaning
================  ====  ==========  ======  ========================
``CHN_CNT_CTRL``  0     ``ENABLE``  RW      counters count while set
``CHN_CNT_CTRL``  1     ``CLEAR``   WO      one zeroes every counter
================  ====  ==========  ======  ========================

Every counter covers the 2^32 cycles (9.5 s at 450 MHz) of ``CHN_CNT_CYCLE``. The event counters
and ``CHN_CNT_CYCLE`` are 32 bits wide, because no event is counted more than once a cycle.
``CHN_CNT_OCC`` adds up to 64 a cycle and is 38 bits wide. It reads as two words, bits 31:0 at 0x48
and bits 37:32 in bits 5:0 of 0x4C. Every counter wraps, and software that samples the counters
at least once per wrap loses no count. A counter counts an event one cycle after the
channel reports it, and ``CLEAR`` acts one cycle after its write. Writing ``ENABLE`` as zero stops
every counter in the same cycle, so the
values read afterwards form one snapshot. Software stops the counters, reads them, and writes
``CLEAR`` and ``ENABLE`` together to start a new interval. A read of a running counter returns
its value in the cycle after the access, but the two words of a running ``CHN_CNT_OCC`` may come
from different cycles.

The measures of the channel follow from one snapshot:

- bytes per activate = 128 * (``RD_LINE`` + ``WR_LINE``) / ``ACT``
- data-bus utilization = (``RD_BEAT`` + ``WR_BEAT``) / ``CYCLE``, because the DFI moves at most
  one 512-bit beat (two 32 B atoms) per controller cycle
- average number of entries in the read and write queues together = ``OCC`` / ``CYCLE``

Reset of one clock domain alone
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An APB reset alone (``presetn`` low, ``rst_n`` high) touches only the APB half of the bridge.

===================================  ====================================================================
port or state                        behaviour
===================================  ====================================================================
APB port                             PREADY and PSLVERR low during the reset. A transfer in flight is
                                     abandoned, and its write is performed whole or not at all. After the
                                     reset, the first transfer waits until the clear handshake completes,
                                     at most 32 ``clk`` plus 32 ``pclk`` cycles after ``presetn`` rises.
core registers                       keep their values, including timing sets and an apply or frequency
                                     switch in progress
channels, upstream and DFI ports     unaffected
``irq``, ``pwr_state``, ``pwr_ack``  unaffected
===================================  ====================================================================

A core reset alone (``rst_n`` low, ``presetn`` high) returns the whole core domain to its reset
state.

===================================  ======================================================================
port or state                        behaviour
===================================  ======================================================================
APB port                             A transfer in flight ends with PSLVERR, or with OKAY if the core had
                                     answered it before the reset, and the reset undoes its effect either
                                     way. Every transfer that starts during the reset is answered PSLVERR
                                     with no effect, and so is every transfer until the bridge has seen
                                     the core leave reset, at most 32 ``clk`` plus 32 ``pclk`` cycles after
                                     ``rst_n`` rises.
group registers                      reset values, set A active, an apply or frequency switch in
                                     progress abandoned
clock source handshake               ``clk_req`` low from the reset. After the reset the group waits
                                     for ``clk_ack`` low and runs the handshake for the reset code
                                     before the channels take ``dfi_init_complete`` (see Clock source)
channel registers                    reset values, logs and counters zero
upstream request and write data      ``up_req_ready`` and ``up_wdata_ready`` low from the reset until
                                     initialization ends
upstream read data and responses     every accepted request is abandoned and gets no read data or write
                                     response
``up_init_busy``                     high from the reset until initialization ends. The upstream slice
                                     must then drop its outstanding requests and write beats, free its tags
                                     and reload 32 read and 31 write credits
queues                               every queue, bank queue and buffer is cleared
DFI                                  the device initialization reruns from ``dfi_init_start`` once the
                                     reset ends, with the reset code on ``dfi_frequency``
``irq``, ``pwr_state``, ``pwr_ack``  ``irq`` low, ``pwr_state`` active and ``pwr_ack`` high until the
                                     channels report otherwise
===================================  ======================================================================
