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
     - 450 MHz
     - ``rst_n``
     - eight channels, group registers, timing sets, power-state control, interrupt
   * - ``pclk``
     - any, unrelated to ``clk``
     - ``presetn``
     - APB half of the register bridge

Both resets are asserted asynchronously and released synchronously to their own clock inside the group. The DRAM command clock (tCK = 1.111 ns, 900 MHz) lives in the PHY. The DFI-style interface runs on ``clk`` at a 1:2 ratio, so every controller cycle carries two command slots, p0 at DRAM clock 2c and p1 at DRAM clock 2c + 1 for controller cycle c.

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
     - ``write``, line address ``addr`` (21 bits), ``tag`` (6 bits)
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
     - PHY initialization handshake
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

Requests use valid-ready and credits together. The slice starts with 32 read credits and 31 write credits per channel and sends a read or a write only while it holds a credit of that class. The channel returns credits as counts on ``up_rd_credit`` and ``up_wr_credit``, in any cycle and without a handshake. A read credit comes back when the read leaves the read queue or is answered from the write buffer. A write credit comes back when the write's buffer line is freed, or at once when the write is merged into a queued write to the same line. At the end of any sequence of requests and completions the slice holds all 32 and 31 credits again.

Every write request is followed by exactly two write-data beats on ``up_wdata`` in request order, beat 0 (bytes 0 to 63 of the line) first. A beat may come with the request or any number of cycles later. The byte mask selects the bytes written. An empty mask is legal and writes nothing. The channel may hold ``up_wdata_ready`` low until the request of the beat has been accepted.

A write response (``up_wrsp``) carries the write's tag. It is sent once both beats of the write are in the write buffer and the write's order against every other request to its line is fixed, and responses come in write request order. Write tags need not be unique.

A read returns its line as two beats back to back, beat 0 first, each with the read's tag, the beat index and an error flag. Lines of different reads may return in any order. Once ``up_rdata_valid`` is high, the beat and its fields stay stable until ``up_rdata_ready`` is high. A read tag stays busy from the read's acceptance until its second beat is accepted. A read whose tag is busy is held at the ingress until the tag is free, and is logged as a protocol error.

The ordering of requests that meet on one line or resource is stated in the section on ordering.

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

The check byte of 64-bit word w of a beat is ``dfi_wrdata_ecc[8 w + 7 : 8 w]`` (likewise for read data). The PHY model of the testbench keeps exactly these latencies. A PHY with other latencies is supported as long as ``dfi_t_wrdata`` and ``dfi_t_rddata_en`` are programmed to match and read data arrives within ``dfi_t_rdlat_max`` cycles of its expected cycle.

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

The device uses the latencies of its mode registers. The controller writes them from the active timing set during initialization, so a timing set whose RL, WL or tWR differs from the device's takes effect at the next initialization.

Timing
~~~~~~

Timing registers count DRAM clocks. Reset values come from the device's table in ns, with minimum intervals rounded up and maximum intervals (tREFIpb, tREFI) rounded down, because a refresh interval rounded up falls one refresh behind every 1,755 intervals.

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
     - REFpb to any command to that bank
   * - tRFCab
     - 380
     - 342
     - REFab to any command
   * - tRFMpb
     - 200
     - 180
     - RFMpb to any command to that bank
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

``ECC_EN``, ``GUARD_EN``, ``RFM_EN`` and ``COUNTERS_EN`` are parameters of ``lbn_group``, all 1 by default. The build-option register reports them.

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
