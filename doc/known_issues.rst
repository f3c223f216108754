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
     - 38,543 cells
     - ``make synth TOP=lbn_channel``
     - The units are over their budget lines (queues 13,895, datapath 12,050, bank engine 7,495, ingress 2,429, maintenance 2,037, channel registers 1,390 when synthesized alone). The savings listed in ``channel.rst`` are only partly applied.
   * - 450 MHz on ASAP7 at the slow corner
     - worst setup slack -366.1 ps for the group, +15.1 ps for the channel alone
     - ``make synth TOP=lbn_group``, ``make synth TOP=lbn_channel``
     - The channel alone meets the clock, with its worst path inside the transaction queues from an entry valid flop through the scan to the slot-memory read address. The ``GUARD_EN`` = 0 build of the queues alone misses by 23.7 ps on the bank-block path. Synthesized whole (``make synth TOP=lbn_group``, 325,202 cells, before the maintenance requests were registered) the group misses by 366.1 ps on the queues' registered grant through the bank mask, eligibility and write scan into the slot-memory read address.

Failing tests
-------------

No test of ``dv/tests.list`` is known to fail.

Weaknesses
----------

- At an ``rd_timeout`` above 0, the first read line after reset or after a read fault recovery is measured against the whole return window. If beat 0 of that line is lost while another line follows directly, the stream is taken as one cycle late and its lines return with wrong data and no error flag until the stream ends. Every later line must keep the measured offset exactly, so a beat lost there is found at once. With ``rd_timeout`` at 0 no line is exposed.
- The datapath synthesizes to 6,517 cells against its line of 5,300 (``make synth TOP=lbn_datapath``). The eight encoders and decoders count about 3,500 cells and the write-port and read-buffer write muxes about 1,150. Sharing the check-bit trees between the encoder and the syndrome generator needs the drain's RAM read and a read beat's arrival never to fall in the same cycle, which the column scheduler does not guarantee (a WR started 7 to 9 cycles after a RD at the default timing does it).
- A PHY whose read latency changes, for example after a training window, takes one read fault, and the reads outstanding at that moment return with the error flag.
- ``top_queue_scrub_meets_miss`` checks data only. The DFI does not show whether a row miss entered the bank queue behind a patrol-scrub line, so the test reports the ACTs per meeting and does not hold them to a limit.
- The signature hash of the queues is not visible to the testbench, so the narrow-signature tests sweep every ordered choice of three or four rows and rely on two of any three rows sharing a one-bit signature. They do not know which of their sequences produced a refused push.
- After a timing-set load every command waits for the longest of the new intervals once, which is safe but slower than restarting each interval on its own.
- A bank's refresh is pulled in (marked urgent) once its activation count reaches ``rfm_ref_decrement``, so that the random-read load issues no RFMpb. The bound checker allows this, and the specification states it.
- The closed-bank latency test leaves out samples in which a refresh or RFM falls between the request and the data. A read to a bank in the middle of a pulled-in refresh waits up to 148 cycles.
- A read atom lost inside the PHY while ``dfi_rddata_valid`` keeps its pattern, with the later atoms moving up by half a beat, cannot be seen by the channel, because every word keeps its own check byte and no beat is missing until the stream ends. The lost-beat tests drop whole beats, which leave a gap in ``dfi_rddata_valid``.
- The elaboration check reports races on register groups clocked through ``lbn_clock_gate``, because the gate is a black box there. Both simulators run these groups as intended.
- Lowering ``REF_CTRL.PULLIN_MAX`` on an idle channel that already holds more refreshes in advance than the new limit makes ``debt_not_below_pullin_a`` in ``lbn_refresh_chk`` fail, although the specification allows the write while the channel is idle. ``top_cov_refresh`` keeps the limit at 8.
- The ordering cover points of the harness are taken at the ports, so ``order_link`` and ``order_waw_dependency`` also count cases that the queues decide otherwise (see the verification notes).

Not yet provided
----------------

- ``make pnr`` (place and route, equivalence of the routed netlist, gate-level simulation) is not written.
