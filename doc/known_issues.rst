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
     - 29,356 cells
     - ``make synth TOP=lbn_channel``
     - Every unit but the ingress is over its budget line when synthesized alone: transaction queues 11,258 against 5,000, datapath 7,289 against 5,300, bank engine 5,346 against 4,000, maintenance 2,253 against 1,400, channel registers 1,386 against 1,200. The queues' entry flops alone need about 3,300 cells. The read buffer's two rows of 64x64 macros, which the layout needs, add a 512-bit row multiplexer to the datapath. Two area passes were made on each unit, and the savings not taken are listed in ``channel.rst``.
   * - 450 MHz on ASAP7 at the slow corner, for one channel
     - worst setup slack -35.5 ps (29,356 cells)
     - ``make synth TOP=lbn_channel``
     - The worst paths run from the counter service pointer of ``lbn_chan_regs`` to the register read data port and from a bank-queue head to the queue count of the bank engine. Neither passes through the mode-register write logic of the timing-set update, whose addition moved the channel from +11.3 ps to this figure. No attempt on these paths has been made yet.
   * - 450 MHz on ASAP7 at the slow corner, for the group
     - worst setup slack -201.8 ps (238,425 cells)
     - ``make synth TOP=lbn_group``
     - The channel alone misses the clock by 35.5 ps (``make synth TOP=lbn_channel``, row above), and the queues alone meet it in both guard builds. In the group the worst paths run from the queues' registered grant bank (``grant_bank_onehot_q``) through the per-bank summaries to the registered ready vector of the write entries, from the push decision through the lookup to the ingress decision, and through the refresh unit's interval adder. No port lies on these paths. The group figure moves by over 100 ps between versions of the RTL that differ only in structure (-117.6 ps to -344.6 ps in this round of changes), and the synthesis tool's layout estimate calls the clock met. Two attempts were made on these paths. Storing each queue entry's bank one-hot and taking the lookup off the same-cycle push are the next steps.

Failing tests
-------------

No test of ``dv/tests.list`` is known to fail.

Weaknesses
----------

- With the patrol scrubber at a short interval, ``rand_maint`` saw no self-refresh entry, because each scrub read ends the idle time that self-refresh waits for.
- ``TopEnv::apply_timing`` in ``dv/tests/top/top_env.h`` checks the new timing set from the start of an apply, while the harness checks the looser of the two sets until the apply ends. This is safe for ``corner_train_tfaw``, which only lengthens tFAW, and would report false violations for a set with shorter intervals.
- A PHY whose read latency changes at any time other than a training window or a timing-set update takes one read fault, and the reads outstanding at that moment return with the error flag.
- ``top_first_line_scrub`` places one read line directly behind the patrol read, but the next one follows only after a gap. A shifted stream would then end in a fault at that read line, which returns with the flag, so the test would pass even if the first line did not return alone.
- The ``top_first_line_recovery_*`` tests take the first line after a recovery to be the first RD after 20 cycles without one, with ``T_RDLAT_MAX`` at 24. A gap of that length in a saturating stream for another reason would move the drop to a line that is not the first after a recovery.
- ``top_queue_scrub_meets_miss`` checks data only. The DFI does not show whether a row miss entered the bank queue behind a patrol-scrub line, so the test reports the ACTs per meeting and does not hold them to a limit.
- The signature hash of the queues is not visible to the testbench, so the narrow-signature tests sweep every ordered choice of three or four rows and rely on two of any three rows sharing a one-bit signature. They do not know which of their sequences produced a refused push.
- A maintenance admission into an empty bank queue drops that bank's tail row in the queues, because its row is not known there. A push right after a patrol-scrub or fill line is then treated as a miss even where it hits the open row. This costs performance only.
- ``txq_bke_pend_hit`` and ``txq_bke_pend_miss`` are taken from the ready entries of both queues and leave out the entry granted in the previous cycle, so the auto-precharge hint can lag the queues by one cycle. It changes performance only.
- After a timing-set load every command waits for the longest of the new intervals once, which is safe but slower than restarting each interval on its own.
- A bank's refresh is pulled in (marked urgent) once its activation count reaches ``rfm_ref_decrement``, so that the random-read load issues no RFMpb. The bound checker allows this, and the specification states it.
- The closed-bank latency test leaves out samples in which a refresh or RFM falls between the request and the data. A read to a bank in the middle of a pulled-in refresh waits up to 148 cycles.
- A read atom lost inside the PHY while ``dfi_rddata_valid`` keeps its pattern, with the later atoms moving up by half a beat, cannot be seen by the channel, because every word keeps its own check byte and no beat is missing until the stream ends. The lost-beat tests drop whole beats, which leave a gap in ``dfi_rddata_valid``.
- The elaboration check reports races on register groups clocked through ``lbn_clock_gate``, because the gate is a black box there. Both simulators run these groups as intended.
- The ordering cover points of the harness are taken at the ports, so ``order_link`` and ``order_waw_dependency`` also count cases that the queues decide otherwise (see the verification notes).
- The proof of ``lbn_apb_bridge`` runs with the control rule off, because the bridge has both clocks, so glitches and clock crossings are not checked there.
- ``make gls`` runs the synthesized group of the default build only, and without the bound checkers, whose modules the netlist no longer has.
- The latency of the virtual clocks is one figure (230 ps) for both corners and every unit, while the channel's clock tree reaches its registers after about 115 ps at BC. At BC the input ports are therefore checked for hold as if launched about 115 ps later than a register behind the same tree would launch them, which is optimistic by that much, and only the 111 ps minimum input delay covers the hold time there. The hold check of the output ports at BC is pessimistic by the same amount. The worst hold slack of the routed channel at BC is 18.0 ps (``make pnr-layout``).

Failing checks
--------------

- ``make pnr`` fails at ``pnr-equiv/lbn_channel``. The proof of the routed channel against its RTL ends with no answer within its budget of 3,600 s, and four other settings of the check on the synthesized channel ended the same way after 15 to 30 minutes. The routed channel is proved equal to its own synthesized netlist register by register, each unit of the channel synthesized alone is proved equal to its RTL in 3 s to 85 s, and the three group-level units are proved equal to their RTL after layout. The undecided step is the proof of the flat channel netlist against the RTL. The open equivalence tools were not tried in its place.
