Ordering
========

A channel keeps the order of reads and writes to one line with a single
line-address compare per request against both transaction queues. The compare
takes place in the hazard decision (pipeline stage 1), and that decision is the
order point of the request. Requests reach their order point at most one per
cycle, in the order in which the request port accepted them. A read returns, for every
byte, the data of the newest write to that byte whose order point precedes the
read's own, whether that write still sits in the write buffer, waits in a bank
queue or has reached the device. Two requests to different lines are never
ordered against each other.

The compare uses the full 21-bit line address (row, bank and the two column
bits). All of it is kept in flops in every queue entry, because four lines
share one row and bank and a row and bank compare alone would forward data
between them.

Hazard decision
---------------

A read is compared against the write queue. A write, and a scrub correction,
is compared against both queues. Every compare against the write queue is
qualified by the newest-for-line bit, so at most one write entry per line can
match. A write entry is *granting* in the cycle in which the scan grants it
(stage 2) and *granted* in the following cycle (stage 3), after which it leaves
the write queue.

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
     - a read to the line in the read queue
     - Held in stage 1 until no read to the line is left in the read queue.
   * - write
     - W unpinned, neither granting nor granted
     - Coalesced into W under its own mask. The write-buffer credit is
       returned at once.
   * - write
     - W pinned, granting or granted
     - New entry. It depends on W when W is pinned and neither granting nor
       granted, and has no dependency otherwise.
   * - write
     - no write to the line
     - New entry with no dependency.
   * - scrub correction
     - W unpinned, neither granting nor granted
     - Dropped, because W rewrites the line with fresh check bits.
   * - scrub correction
     - any other case
     - As a write with an empty mask, on the reserved write-buffer line.

The hold of a read and the hold of a write apply before the match is used, so
a held request is decided again, against the tables of that later cycle, when
its hold ends.

Write-queue entry state
-----------------------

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
     - when the named entry is granted (stage 3)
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

A dependency is never set on a write that is granting or granted, and this
holds for the dependency that a linked read takes over as well. The clear of
stage 3 acts on the dependency flops as they stand, so a dependency written in
the same cycle on the entry being cleared would never clear, and the read or
write holding it would wait forever. The insert path therefore sees the scan
result of the current cycle and the registered grant.

A write has a dependency only on the entry it matched. The queued entries of
one line form a chain in which each depends on the one before it, except an
entry inserted while the one before it was granting or granted. That one is
already on its way into the bank queue, and its bank is masked from the scan
of the next cycle, so the later entry still reaches the bank queue after it. A
linked read takes over the dependency of its write and is therefore granted
after the write that its own write waits for, so its device read follows that
write in the bank queue.

Ingress holds
-------------

Three conditions stop a request at the ingress. Stage 0 keeps the next request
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
   * - a write or scrub correction that finds a read to its line in the read
       queue
     - no read to the line remains in the read queue

The first hold means that no hazard decision ever meets an entry whose data is
outstanding, so the full-mask bit is always final when a read is decided. Data
beats of a write are accepted from the cycle after its hazard decision. The
second hold can always end, because linked and forwarded reads release their
pins without passing the ingress. The third hold keeps a later write from
reaching the device, or the buffer line of a linked read, before an older read
of the line.

Bank queue order and read-modify-write
--------------------------------------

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
----------------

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
-------------------

In a read-modify-write, a word that the mask does not fully cover and that
decodes as uncorrectable is written back with a poison check byte. Every later
read of the word returns its beat with the error flag, until a write covers
the whole word. A read linked to a write returns a beat with the error flag
when a word of the beat that the merge does not fully supply decoded as
uncorrectable.

Write responses
---------------

A write is answered once its order is fixed (its hazard decision) and both of
its data beats and both mask words are written. A coalesced write is answered
like any other. Responses leave in write request order, exactly one per write.
A scrub correction has no response.

Credits and tags
----------------

.. list-table:: Credit returns
   :header-rows: 1
   :widths: 20 50 30

   * - credit
     - returned
     - count per cycle
   * - read queue
     - at the hazard decision of a forwarded read, otherwise when the read is
       granted (stage 3)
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
--------------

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
     - Later writes coalesce while the line is unpinned and not granting or
       granted. Pinned lines are never written by the upstream.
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
--------------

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

Neither model has a cycle apart from the restart of the workload after
quiescence, so a deadlock can only show as a state with no enabled rule, which
the checker reports. Quiescence was also shown reachable from every state, as
a liveness property, at a reduced size (three reads and two writes in the
message model, two of each in the pipeline model).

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
     - 3
   * - pin limit
     - 2
     - 2
   * - writes, reads, scrub corrections, double-bit errors
     - 3, 3, 1, 1
     - 2, 3, 1, 0
   * - states
     - 5,025,671
     - 4,294,281
   * - run time, two threads
     - 89 s
     - 76 s

``make model`` generates each verifier with rumur, compiles it with
``cc -O2 -mcx16`` and runs it. A model passes when the verifier reports no
error and exits with status zero. The run times above were taken with the
verifier limited to two threads (``rumur --threads 2``).

Each amended rule has a constant at the top of its model. Setting it back
restores the earlier rule, and the checker then reports the
counterexample below. Every counterexample is a directed test in
``dv/tests/cases/order_directed.txt``.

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

The models leave out:

* refresh, power-down, training and the row-hit guard, because none of them
  reorders the transactions of one bank queue (the scan is free to grant any
  eligible entry, which covers every scan policy)
* more than one bank, because lines in different banks never meet
* byte masks finer than one 64-bit word (a model byte stands for one ECC word),
  so the poisoning of partly covered words is not checked
* the channel read fault, the issued-read FIFO and read-data backpressure
* double-bit errors in the pipeline model (the message model covers them)
* a pin limit of three (both models use two, with a third read held)
* the three-credit case in the main configuration, which has too few
  write-buffer lines for it (the separate run in the table finds it)
* the exact cycle in which a write's data beats may first be accepted, beyond
  the rule that none is accepted before its hazard decision
