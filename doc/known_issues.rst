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
     - 39,262 cells
     - ``make synth TOP=lbn_channel``
     - The units are over their budget lines (queues 13,895, datapath 6,517, bank engine 7,495, ingress 2,429 when synthesized alone). The savings listed in ``channel.rst`` are only partly applied.
   * - 450 MHz on ASAP7 at the slow corner
     - worst setup slack -38.9 ps
     - ``make synth TOP=lbn_channel``
     - The worst paths run inside the transaction queues, from a read-entry valid flop through the scan to the slot-memory read address. No path from a settings input or a maintenance flop is among them. The ``GUARD_EN`` = 0 build of the queues alone misses by 23.7 ps on the bank-block path. Synthesized whole (``make synth TOP=lbn_group``, 325,202 cells) the group misses by 366.1 ps on the queues' registered grant through the bank mask, eligibility and write scan into the slot-memory read address.

Failing tests
-------------

.. list-table::
   :header-rows: 1

   * - test
     - reason
   * - ``top_order_scrub_linked_read``
     - The case steers the patrol scrubber back to a lower line through ``SCRUB_ADDR``, which the channel registers do not have yet. Its first access is answered with PSLVERR.
   * - ``top_scrub_addr``
     - ``SCRUB_ADDR`` (channel offset 0x1C) is not in the channel registers yet.
   * - ``top_pwr_ack_automatic``
     - ``pwr_ack`` falls when the channels enter power-down on idle under an active request with ``pd_en`` = 1, where the acknowledge rule keeps it high.
   * - ``top_lost_beat_first``
     - Beat 0 of line 0x000039 on channel 1 is lost in cycle 6815 inside a stream of row-hit reads. The return window takes the line's beat 1 as its beat 0, so the line (tag 25) comes back in cycle 6820 with the data of the wrong beat and no error flag.

Weaknesses
----------

- At an ``rd_timeout`` above 0, the first read line after reset or after a read fault recovery is measured against the whole return window. If beat 0 of that line is lost while another line follows directly, the stream is taken as one cycle late and its lines return with wrong data and no error flag until the stream ends. Every later line must keep the measured offset exactly, so a beat lost there is found at once. With ``rd_timeout`` at 0 no line is exposed.
- The datapath synthesizes to 6,517 cells against its line of 5,300 (``make synth TOP=lbn_datapath``). The eight encoders and decoders count about 3,500 cells and the write-port and read-buffer write muxes about 1,150. Sharing the check-bit trees between the encoder and the syndrome generator needs the drain's RAM read and a read beat's arrival never to fall in the same cycle, which the column scheduler does not guarantee (a WR started 7 to 9 cycles after a RD at the default timing does it).
- Fill lines are drained from line 31, which holds zeros from the clear after reset. The initialization ends when the last fill line is admitted, and the patrol scrubber can start in that cycle. If a scrub correction merges into line 31 while a fill line still waits in a bank queue (behind a refresh, for example), that fill writes the scrubbed line's data instead of zeros. Ending the initialization only once the bank engine is idle after the last fill would close this.
- A PHY whose read latency changes, for example after a training window, takes one read fault, and the reads outstanding at that moment return with the error flag.
- A maintenance admission (patrol-scrub read or initialization fill) can enter a bank queue in the cycle in which the queues grant a row miss to that bank, so the miss is pushed behind it. The queues' tail rows do not see maintenance admissions either. Both cost performance only.
- After a timing-set load every command waits for the longest of the new intervals once, which is safe but slower than restarting each interval on its own.
- A bank's refresh is pulled in (marked urgent) once its activation count reaches ``rfm_ref_decrement``, so that the random-read load issues no RFMpb. The bound checker allows this, and the specification states it.
- The closed-bank latency test leaves out samples in which a refresh or RFM falls between the request and the data. A read to a bank in the middle of a pulled-in refresh waits up to 148 cycles.
- A read atom lost inside the PHY while ``dfi_rddata_valid`` keeps its pattern, with the later atoms moving up by half a beat, cannot be seen by the channel, because every word keeps its own check byte and no beat is missing until the stream ends. The lost-beat tests drop whole beats, which leave a gap in ``dfi_rddata_valid``.
- The elaboration check reports races (SV-258) on register groups clocked through ``lbn_clock_gate``, because the gate is a black box there. Both simulators run these groups as intended.

Not yet provided
----------------

- ``make pnr`` (place and route, equivalence of the routed netlist, gate-level simulation) is not written.
- ``make coverage`` runs, but line and branch coverage of the whole design has not been brought to 90%, so it is not in CI.
