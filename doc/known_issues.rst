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
     - The units are over their budget lines (queues 13,895, datapath 12,050, bank engine 7,495, ingress 2,429 when synthesized alone). The savings listed in ``channel.rst`` are only partly applied.
   * - 450 MHz on ASAP7 at the slow corner
     - worst setup slack -227.8 ps
     - ``make synth TOP=lbn_channel``
     - The worst paths run from the ``grp_chn_cfg`` input through the refresh urgency, the bank block and the queue eligibility and scan to the slot-memory read address. The refresh requests are not registered yet. The ``GUARD_EN`` = 0 build of the queues alone misses by 23.7 ps on the bank-block path. Synthesized whole (``make synth TOP=lbn_group``, 325,202 cells) the group misses by 366.1 ps on the queues' registered grant through the bank mask, eligibility and write scan into the slot-memory read address.

Failing tests
-------------

.. list-table::
   :header-rows: 1

   * - test
     - reason
   * - ``rr_rl16_faults_verilator``
     - At an even RL the datapath does not know which slot a line started in, so a read beat delayed by one cycle in a line started in slot 0 looks on time and is not taken as a read fault. Carrying the slot in ``rd_issue_t`` would make the window exact. The default RL (15) is odd.

Weaknesses
----------

- With the default ``rd_timeout`` of 64 cycles a read beat lost inside a back-to-back stream of reads is only noticed at the next gap, and the lines in between are returned with wrong data and no error flag. This is a PHY fault case and needs the exact read window above.
- A maintenance admission (patrol-scrub read or initialization fill) can enter a bank queue in the cycle in which the queues grant a row miss to that bank, so the miss is pushed behind it. The queues' tail rows do not see maintenance admissions either. Both cost performance only.
- After a timing-set load every command waits for the longest of the new intervals once, which is safe but slower than restarting each interval on its own.
- With ``pwr_req`` at active, a channel in automatic power-down reports ``PWR_POWER_DOWN``, so ``pwr_ack`` drops while the channel sleeps.
- A bank's refresh is pulled in (marked urgent) once its activation count reaches ``rfm_ref_decrement``, so that the random-read load issues no RFMpb. The bound checker allows this, and the specification states it.
- The closed-bank latency test leaves out samples in which a refresh or RFM falls between the request and the data. A read to a bank in the middle of a pulled-in refresh waits up to 148 cycles.
- The elaboration check reports races (SV-258) on register groups clocked through ``lbn_clock_gate``, because the gate is a black box there. Both simulators run these groups as intended.
- Lowering ``REF_CTRL.PULLIN_MAX`` on an idle channel that already holds more refreshes in advance than the new limit makes ``debt_not_below_pullin_a`` in ``lbn_refresh_chk`` fail, although the specification allows the write while the channel is idle. ``top_cov_refresh`` keeps the limit at 8.
- The ordering cover points of the harness are taken at the ports, so ``order_link`` and ``order_waw_dependency`` also count cases that the queues decide otherwise (see the verification notes).

Not yet provided
----------------

- ``make pnr`` (place and route, equivalence of the routed netlist, gate-level simulation) is not written.
