Formal proofs
=============

The queue logic of the transaction queues (``lbn_txq_core`` with ``lbn_txq_entries`` and ``lbn_txq_scan``) is proved with SymbiYosys at four read entries, four write entries and two banks. The proof wrapper ``dv/formal/txq/lbn_txq_formal.sv`` instantiates the core with the sizes below and drives every input freely within the environment rules. The wrapper keeps shadow state for each entry as the ingress inserted it (address, payload, dependency, fill and full-mask state) and a small model of the bank engine that counts each bank queue and keeps the tail rows. Every property is an immediate assertion in the wrapper and is written again as a concurrent assertion for simulation.

.. list-table::
   :header-rows: 1

   * - parameter
     - value
   * - ``RQ_DEPTH``, ``WQ_DEPTH``
     - 4, 4
   * - ``NUM_BANKS``
     - 2
   * - ``ROW_W``, ``COL_W``
     - 2, 1
   * - ``PAYLOAD_W``
     - 2, in flops (``PAYLOAD_MACRO`` = 0)
   * - bank queue depth of the model
     - 2

Two row bits are enough to give every bank a hit and a miss against its tail row. Uninitialized flops start at any value, which stands for the four-state start of the design.

Environment
-----------

The inputs follow the ingress and bank-engine contracts of the channel microarchitecture. The settings, the lookup address, ``bke_txq_bank_block`` and ``mnt_txq_stop`` are free in every cycle, and so is ``rst_n`` after the first cycle, which is always in reset.

.. list-table::
   :header-rows: 1

   * - input
     - rule
   * - read insert
     - only while ``txq_ing_rd_space`` is set
   * - write insert
     - only into a write entry that is free (never inserted, or pushed in an earlier cycle)
   * - ``ing_txq_ins_dep_*``
     - names an occupied write entry
   * - ``ing_txq_fill_set_*``
     - names an occupied write entry that is not being pushed in that cycle
   * - ``ing_txq_fill_done_*``
     - names a write entry whose fill is outstanding since its insert or its last fill set
   * - ``bke_txq_bank_empty``, ``bke_txq_bank_full``
     - from the model, empty at zero entries and full at two
   * - bank queue pop
     - free, from a non-empty bank queue only
   * - ``bke_txq_tail_clear``
     - free, only while the model's bank queue is empty

The model counts the pushes of the queues only. A maintenance admission (``mnt_bke_adm``) can enter an empty bank queue in the cycle in which a miss to that bank is granted, and the miss is then pushed behind it. That case is outside the proof.

Properties
----------

The wrapper assertion names are listed with their counterparts in simulation. Names in ``lbn_txn_queue_chk`` are the existing checker's, and all others are in ``rtl/chk/lbn_txq_core_formal_chk.sv``, which is bound to ``lbn_txq_core``.

.. list-table::
   :header-rows: 1

   * - property
     - wrapper assertions
     - simulation assertions
   * - An entry is valid exactly while it is inserted and not yet pushed, and the counts match.
     - ``*_valid_owned_a``, ``*_count_a``
     - ``*_valid_tracks_inserts_a``, ``*_count_a`` (``lbn_txn_queue_chk``)
   * - A read is inserted into a free entry.
     - ``read_insert_free_a``
     - ``read_insert_free_a``
   * - Every push is of an occupied entry, one entry per push, and frees it.
     - ``*_push_owned_a``, ``grant_register_a``, ``rd_free_a``
     - ``*_push_once_a`` (``lbn_txn_queue_chk``), ``grant_register_a``, ``rd_free_a``
   * - A push carries the row, bank and column inserted, a read its payload, and a write its own index and the full-mask bit of its fills.
     - ``read_push_*_a``, ``write_push_*_a``
     - ``read_push_fields_a``, ``write_push_fields_a``
   * - The line compare matches exactly the occupied entries with the lookup address that are not being pushed, and for writes only the newest for the line.
     - ``read_match_a``, ``write_match_a``
     - ``read_match_a``, ``write_match_a``
   * - No entry is pushed before the write it depends on, and no write before its fill is done.
     - ``*_push_dep_a``, ``write_push_filled_a``
     - ``*_push_dep_a``, ``write_push_filled_a``
   * - The dependency and fill-pending bits of an entry equal the shadow, so no entry is held by a stale bit.
     - ``*_dep_exact_a``, ``write_fill_exact_a``
     - ``*_dep_exact_a``, ``write_fill_exact_a``
   * - At most one entry is granted per cycle, only an eligible one, never one being pushed, and none while stopped.
     - ``one_grant_a``, ``*_grant_eligible_a``, ``*_grant_not_pushing_a``, ``stop_a``
     - ``one_grant_a``, ``*_grant_eligible_a`` (``lbn_txn_queue_chk``), ``*_grant_not_pushing_a``, ``stop_a``
   * - A grant goes to a bank that is neither full nor blocked nor granted in the previous cycle, so a bank queue never holds more than two entries.
     - ``*_grant_bank_a``, ``bank_count_a``
     - ``*_grant_bank_a``, ``*_not_regranted_bank_a`` (``lbn_txn_queue_chk``)
   * - Some entry is granted in every cycle without stop in which an entry is eligible.
     - ``work_conserving_a``
     - ``work_conserving_a``
   * - Every row-hit bit equals the compare with its bank's tail row.
     - ``*_hit_a``
     - ``*_hit_current_a`` (``lbn_txn_queue_chk``)
   * - With the guard, a miss is granted only while its bank queue is empty, and a row miss is pushed only into an empty bank queue.
     - ``*_miss_grant_empty_a``, ``miss_push_empty_a``
     - ``*_miss_to_empty_a`` (``lbn_txn_queue_chk``), ``miss_push_empty_a``
   * - An entry that is eligible at every grant of its queue is passed over at most ``DEPTH`` - 1 times.
     - ``*_passes_a``
     - ``*_passes_a``
   * - At two banks, an entry that stays eligible is granted within two cycles.
     - ``*_wait_a``
     - ``*_wait_two_banks_a``
   * - With a read eligible, at most ``drain_max`` writes are granted in a row.
     - ``write_run_a``
     - ``write_run_a``
   * - A read that stays eligible is granted within ``RQ_DEPTH`` (``drain_max`` + 1) cycles.
     - follows from ``*_passes_a``, ``work_conserving_a`` and ``write_run_a``
     - ``read_wait_a``

Progress bounds
---------------

The scan picks the first eligible entry at or above its pointer, wrapping, and moves the pointer past the pick. While an entry is eligible, every other pick of its queue lies between the pointer and the entry, so each one shortens that distance by at least one. The distance starts below the queue depth, so an entry that is eligible at every grant of its queue is granted at the latest on the queue's ``DEPTH``-th grant. This holds at every bank count and every setting.

The cycle bound is counted over cycles without ``mnt_txq_stop``, because a stop holds every grant. In a cycle in which an entry is eligible some entry is granted. If that is another entry of the same bank, the bank is masked in the next cycle and the entry is no longer eligible. If it is an entry of the other bank, that bank is masked in the next cycle, so the next grant goes to the entry's own bank. An entry that stays eligible is therefore granted in its first or second eligible cycle, and N = 2 at two banks. The bound comes from the mask of the bank granted in the previous cycle and does not hold at more banks.

For reads there is a bound at every bank count. While a read is eligible, a write is granted only on a write turn, and each such write raises the drain count, so at most ``drain_max`` writes follow one another before a read is granted. Each read grant is a pass or the grant of the entry itself. A read that stays eligible with fixed settings is granted within N = ``RQ_DEPTH`` (``drain_max`` + 1) cycles, which is 544 cycles at the reset settings. Writes have no such bound at more than two banks, because outside a drain the reads keep priority until the write count reaches ``wq_high_mark`` or the write queue is urgent (see the wait bound of the transaction queues).

Proof runs
----------

``make formal`` runs every task of every ``.sby`` file under ``dv/formal/``, one after another, into ``build/formal/<job>_<task>/`` with the log beside it. The target fails unless every task ends in PASS, so a counterexample, an unknown result and a timeout (900 s in SymbiYosys) all fail it. The run times below were taken on the shared eight-core build machine under load.

.. list-table::
   :header-rows: 1

   * - task
     - build
     - engine
     - result
     - time
   * - ``prove_guard``
     - ``GUARD_EN`` = 1, settings free
     - ``abc pdr``
     - unbounded, every property except the drain run
     - 23 s
   * - ``prove_no_guard``
     - ``GUARD_EN`` = 0, settings free
     - ``abc pdr``
     - unbounded, as above without the guard properties
     - 17 s
   * - ``prove_drain``
     - ``GUARD_EN`` = 1, settings fixed after reset
     - ``smtbmc yices``, k-induction of depth 4
     - unbounded, ``write_run_a`` with three invariants of the drain counter
     - 2 s
   * - ``cover``
     - ``GUARD_EN`` = 1, settings fixed after reset
     - ``smtbmc yices``, 24 cycles
     - all 28 cover statements reached
     - 37 s

The drain run is proved on its own by k-induction, because ``abc pdr`` did not decide it within ten minutes with free or with fixed settings. The cover statements show that the properties are exercised and that the environment rules leave the cases of interest reachable:

* full read and write queues, pushes of both kinds and a cancelled grant
* a miss push, and a hit push to a bank queue that is not empty
* a dependency cleared by a push, and one already met in the insert cycle
* a drain ended at its limit, and an urgent write queue
* a run of exactly ``drain_max`` writes, and for every entry a grant after ``DEPTH`` - 1 passes and one after a cycle of waiting

The last two items reach each progress bound exactly, so none of the bounds can be tightened.

Simulation
----------

``lbn_txq_core_formal_chk`` runs in every testbench that reads ``rtl/lbn_chk.f``, among them the unit tests of the transaction queues in both simulators. At the channel's eight banks the two-bank cycle bounds are not built, and ``read_wait_a`` and ``write_run_a`` check the bounds that hold at every size. Both reset their counters for a cycle in which ``drain_max`` changes.
