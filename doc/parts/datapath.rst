Datapath
========

The datapath (``lbn_datapath``) moves every data beat of the channel. It holds the write buffer (``lbn_wbuf``), drives the DFI write lanes and the read enable (``lbn_dfi_data``), checks and decodes read data and returns it upstream (``lbn_read_return``), and runs the patrol scrubber (``lbn_scrub``). With ECC built in, every 64-bit word on the DFI carries a Hsiao (72,64) check byte. The encoders sit on the write lanes and the decoders on the read data register, eight of each, so one 512-bit beat is coded per cycle in each direction.

.. list-table:: Modules
   :header-rows: 1

   * - module
     - contains
   * - ``lbn_wbuf``
     - write-data and write-mask RAMs, write-port and read-port arbitration
   * - ``lbn_dfi_data``
     - drain schedule and started-line FIFO, eight ``lbn_ecc_enc``, DFI write registers, read-enable schedule
   * - ``lbn_read_return``
     - ``lbn_read_capture`` (issued-read FIFO, arrival checks, read fault recovery, DFI read register, eight ``lbn_ecc_dec``, RMW merge), read buffer RAM, ``lbn_read_output`` (completion FIFO, output stage, hold register, merge)
   * - ``lbn_scrub``
     - patrol timer and address, correction request
   * - ``lbn_ram_fifo``
     - FIFO with its body in a register-file macro and a one-entry output register

RAMs
----

.. list-table::
   :header-rows: 1

   * - RAM
     - words x bits
     - macros in synthesis
     - write port
     - read port, in priority order
   * - write data
     - 64 x 520 (512 data, 8 poison); 64 x 512 without ECC
     - 9 (8 without ECC) fakeregfile_64x64
     - RMW merge, then upstream beats
     - drain, then output
   * - write mask
     - 64 x 64 byte enables
     - 1 fakeregfile_64x64
     - upstream beats
     - RMW merge (ECC) or drain (no ECC), then output
   * - read buffer
     - 128 x 512, word = 2 tag + beat
     - 8 fakeregfile_128x64
     - decoded read beats
     - output
   * - issued reads
     - 32 x 61
     - 1 fakeregfile_64x64
     - line start
     - arrival
   * - completions
     - 64 x 14
     - 1 fakeregfile_64x64
     - DRAM reads, then forwarded reads
     - output

Write-buffer words are addressed as 2 line + beat. The drain and the RMW merge follow the DFI and never wait, so they win the port they use. Upstream beats and the output take the remaining cycles: ``dp_ing_wr_ready`` is low in a merge cycle, and the output does not issue a read that needs a port the drain or the merge holds in that cycle. Every RAM read is registered in the RAM, and its data is held until the next read of that RAM.

An upstream beat with ``ing_dp_wr_merge`` low writes its data bytes under its mask, replaces the mask word and clears the beat's eight poison bits. With ``ing_dp_wr_merge`` high it writes its data bytes and ORs its mask into the mask word, and the poison bits are kept.

Write drain
-----------

``bke_dp_wr_start_valid`` in cycle c pushes the line into the started-line FIFO (eight entries) and sets a bit in a 32-bit schedule shift register, so that beat 0 is read from the write-data RAM in cycle c + ``dfi_t_wrdata`` - 2 and beat 1 in the next cycle. The RAM output feeds the encoders, and the DFI write registers take the beat and its check bytes, so beat k is on the DFI in cycle c + ``dfi_t_wrdata`` + k with ``dfi_wrdata_en``. ``dp_ing_drained_*`` reports the line in the cycle after its beat 1 is read, which is cycle c + ``dfi_t_wrdata``.

A fill line (``bke_dp_wr_start_zero``) reads no RAM. Its beats are zero data with zero check bytes, which is the valid code word of zero, and no drained report is sent.

``dfi_t_wrdata`` must be 3 to 17. The lower bound is the RAM read and the encode stage, and the upper bound is the depth of the started-line FIFO at one line per two cycles.

ECC code
--------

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
-----------

``bke_dp_rd_start_valid`` in cycle c pushes ``rd_issue_t`` into the issued-read FIFO together with the first and the last cycle in which its beat 0 is accepted. It also sets ``dfi_rddata_en`` for cycles c + ``dfi_t_rddata_en`` and c + ``dfi_t_rddata_en`` + 1 through a second schedule shift register. ``dfi_t_rddata_en`` must be at least 1.

The expected cycle of beat 0 is c + 1 + ceil((RL + 2) / 2), which is the PHY read latency for slot 0. A line is accepted when its beat 0 arrives in that cycle or up to W cycles later, where W is ``rd_timeout`` plus 1 at an even RL (the slot is not known to the datapath, and at an even RL slot 1 returns one cycle later) and plus 0 at an odd RL. Beat 1 must follow in the next cycle. The oldest issued line is the only one that can match a beat, because the PHY returns lines in issue order.

An accepted beat is registered once at the DFI (data, check bytes and the line's FIFO entry). In the next cycle it is decoded and written, depending on its kind.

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
     - ``dp_bke_rmw_done_*`` with the line's bank, one cycle later
   * - ``TXN_SCRUB``
     - nothing
     - result to the scrubber

For an RMW the mask word is read in the arrival cycle, so it is at the RAM output with the registered beat. A word whose mask bytes are not all set and that decoded as uncorrectable gets its poison bit set, and every other word gets it cleared. Words that the write covers completely are not changed, because their bytes are masked from the merge. The merge mask of a scrub correction on line 31 is read from the mask RAM like any other. The ingress writes it as zero when it accepts the correction, and a later write that coalesces into line 31 adds its own bytes.

The completion FIFO takes one entry per cycle. A DRAM completion wins, and ``dp_ing_fwd_ready`` is low in its cycle. It holds 64 entries, one per tag, so it cannot overflow. A push into an empty FIFO reaches its output register in the next cycle.

The output stage works on the FIFO's output entry and reads beat 0, then beat 1. A plain read takes its beat from the read buffer, a forwarded read (``from_wbuf``) from the write-data RAM, and a linked read takes the write line's bytes where the line's mask is set and the read buffer's elsewhere. The RAM outputs pass the merge mux straight to ``up_rdata``. A read is issued only when the output stage is free in the next cycle (``up_rdata_valid`` low or ``up_rdata_ready`` high) and the write-buffer ports the line needs are not held by the drain or the RMW merge. A beat that is not accepted in its first cycle is copied into a 512-bit hold register, and ``up_rdata`` is driven from it until the beat is accepted, because the drain and the merge can change the RAM outputs during the stall.

.. list-table:: Output timing
   :header-rows: 1

   * - event
     - cycle
   * - beat 1 of a DRAM read written to the read buffer, completion pushed
     - t
   * - beat 0 read from the read buffer, if nothing is ahead in the completion FIFO
     - t + 1
   * - beat 0 valid on ``up_rdata``
     - t + 2, which is 3 cycles after beat 1 is on the DFI
   * - beat 1 valid on ``up_rdata``
     - the cycle after beat 0 is accepted, for a plain read
   * - ``dp_ing_tag_free_*`` and, for forwarded and linked reads, ``dp_ing_unpin_*``
     - the cycle after beat 1 is accepted

Beat 1 of a line always follows beat 0 of the same line with no other beat between them. For a plain read it is valid in the cycle after beat 0 is accepted. A forwarded or linked beat 1 waits while the drain or the RMW merge holds the port it needs, so ``up_rdata_valid`` can be low for such cycles between the two beats.

Error logging
-------------

Errors are logged once per line, one cycle after the line's beat 1 is decoded, with the line address on ``dp_crg_ecc_addr``. The channel registers raise the interrupt.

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
----------

The channel has a read fault when, while no recovery runs:

- a beat arrives with no read outstanding, or before the expected cycle of the oldest read;
- the oldest read's beat 0 has not arrived W cycles after its expected cycle;
- beat 1 does not arrive in the cycle after beat 0.

The beat that shows the fault is dropped. Recovery then runs in three steps.

1. ``dp_bke_rd_block`` is asserted in the next cycle and stays high until recovery ends. The bank engine may still start a line in the first two cycles of the block, and no later. The datapath waits ``dfi_t_rdlat_max`` cycles, restarting the count at every RD start that still arrives, and drops every beat.
2. Every line still in the issued-read FIFO is completed in order, one beat per cycle, through the normal write path with every word marked uncorrectable. A read completes upstream with the error flag set and its tag is released as usual. An RMW writes its merge with the poison bit set in every word that its mask does not fully cover and reports ``dp_bke_rmw_done_*``. A scrub read is dropped. A line whose beat 0 had already been accepted completes only its beat 1 this way.
3. When the FIFO is empty, ``dp_crg_rd_fault`` pulses and ``dp_bke_rd_block`` falls.

The data of a beat completed this way is unspecified, and only its error flag and poison bits are defined.

A late beat of a faulted read arrives during the wait and is dropped. One that arrives after recovery is a stray beat and starts another recovery.

Detection relies on the return window. At the reset value of ``rd_timeout`` (64), a beat lost in the middle of a stream of back-to-back lines shifts every following beat by one cycle, which the window absorbs, and the lines behind it are returned with the wrong data until a gap in the stream shows the missing beat. With ``rd_timeout`` set to 0 and an odd RL, a lost or late beat is found at the first line it affects. At an even RL a shift of one cycle stays hidden when the line started in slot 0.

Patrol scrubber
---------------

With ECC built in and ``scrub_en`` set, the scrubber counts cycles while ``mnt_dp_scrub_hold`` is low and raises ``dp_mnt_scrub_valid`` after ``scrub_interval`` cycles. The request holds its address until ``mnt_dp_scrub_ready``, and the timer restarts after it is taken. The address is a 21-bit line counter that starts at 0 after reset and wraps, so the whole array is visited in address order. The maintenance unit admits the request into the bank engine as a ``TXN_SCRUB`` read at the lowest priority.

A scrub read is checked and not returned. A line with a corrected word is sent to the ingress on ``dp_ing_scrub_*`` for a correction. The ingress turns it into an RMW write with an empty mask on write-buffer line 31, which rewrites what DRAM holds at that moment. One correction waits at a time, and a single-bit error found while one waits is left for the next pass. An uncorrectable scrub line is only logged.

Builds without ECC
------------------

With ``ECC_EN`` at 0 there are no encoders, decoders, poison bits, RMW merge or scrubber. ``dfi_wrdata_ecc`` is 0, and the drain reads the mask word with the data word and drives its inverse on ``dfi_wrdata_mask``, so bytes that no write set are left unwritten in DRAM. ``dfi_rddata_ecc`` is ignored. The read fault recovery still returns faulted reads with the error flag set. ``dp_mnt_scrub_valid``, ``dp_ing_scrub_valid``, ``dp_crg_ecc_sbe``, ``dp_crg_ecc_dbe`` and ``dp_crg_scrub_fix`` are 0.

Settings
--------

.. list-table::
   :header-rows: 1

   * - field
     - supported values
     - use
   * - ``t_rl`` (timing set)
     - any
     - expected cycle of read beat 0
   * - ``dfi_t_wrdata``
     - 3 to 17
     - drain offset
   * - ``dfi_t_rddata_en``
     - 1 to 31
     - read enable offset
   * - ``rd_timeout``
     - 0 to 255
     - return window
   * - ``dfi_t_rdlat_max``
     - 0 to 31
     - wait of a read fault recovery
   * - ``scrub_en``, ``scrub_interval``
     - any
     - patrol scrubber

Verification
------------

The codec test (``dv/unit/ecc``) checks the encoder and decoder against a model built from the column rule above, which decodes by searching for the codeword one flip away. It covers every single-bit error in 64 words, every double-bit error in 40 random words, and poisoned words. The read-return test (``dv/unit/rr``) runs the datapath with a stand-in ingress, bank engine and PHY and checks every upstream beat, DFI write beat, release, log and merge against a model of the write buffer and the DRAM, with random ``up_rdata_ready`` stalls while drains use the write-data RAM. It covers forwarded, linked and plain reads, RMW merges with and without a double-bit error, a dropped, a late, an early and a stray beat, a lost line, an RMW and a scrub read caught by a fault, the scrubber, and a reset in the middle of traffic followed by writes and reads from the first cycle after it. It runs in both builds and from a random start state. The fault cases run at RL = 15. At an even RL they run only with the fault cases left out (``+nofaults``), because of the limit stated under the read fault. The bound checkers (``lbn_read_capture_chk``, ``lbn_read_output_chk``, ``lbn_dfi_data_chk``, ``lbn_wbuf_chk``, ``lbn_scrub_chk``, ``lbn_ram_fifo_chk``) hold FIFO overflow and underflow, port ownership, output stability under a stall and beat order.
