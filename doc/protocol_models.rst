===============
Protocol models
===============

Two Murphi models check the parts of the bridge where ordering and replay can go
wrong. The message model follows the completion, retry and abort protocol
between the bridge, two home slices and a CPU observer, one message at a time.
The cycle model follows the commit pipeline of the ordering engine and the
containment unit clock by clock, with the stalls and bypasses that
*Mackerel-IOCU interface* states. Both are checked exhaustively by rumur.

``make model`` builds and runs both from ``model/`` into ``build/model/``. A run
fails on any assertion, invariant or deadlock, on a cover that is never hit, and
when it has no result after 300 seconds. ``make -C model home-rules`` also runs
the message model twice with one home rule switched off. That target passes
only if each run reaches the crossing the rule guards.

Message model
=============

Contents
--------

The bridge has two streams, three write trackers, one read tracker, the hazard
CAM, the fence of the strict read, the commit and abort picks, one retry list
and one count of unmatched credit grants per slice, and the containment unit
with its failure-pending bit and abort broadcast. Each home keeps the contents
of its lines, the line it blocks for each write tag, and its reserved credits.
The observer polls the flag and then reads the data line.

Five operations are issued, in this program order within each stream. Line A
and line B belong to slice 0, line F to slice 1.

.. list-table::
   :header-rows: 1
   :widths: 8 10 10 8 64

   * - Op
     - Stream
     - Kind
     - Line
     - Purpose
   * - 1
     - 0
     - write
     - A
     - data of the producer
   * - 2
     - 0
     - write
     - F
     - flag, strict or relaxed (both start states are checked)
   * - 3
     - 1
     - write
     - B
     - can take the tag op 1 has just freed, on the same slice
   * - 4
     - 1
     - write
     - A
     - meets op 1 on line A from the other stream
   * - 5
     - 0
     - read
     - A
     - strict, fenced on ops 1 and 2, meets ops 1 and 4 on line A

Every channel is a set of per-tag message slots. Messages on one channel can
arrive in any order and wait without bound, and messages on different channels
overtake each other freely. Credits are left out because no channel runs short.
The home sends the credit grant together with its retry, and since the two
travel on different channels either can arrive first.

The home picks data-buffer grant or retry for each new request, OK or error for
each completion, and the order in which it takes messages. A write can fail in
three ways: an error completion, a buffer double-bit error at data send, or a
timeout. The last two are one rule that can fire at any time between the request
and the completion. Budgets bound the run: at most two failures and one retry in
total.

A home merges write data and sends the completion in one step. From then on the
line is blocked until the acknowledge arrives, and an abort restores the
contents from before the merge. The bridge sends the acknowledge and retires the
write in the step that picks it, which releases the next op on the line. B
responses follow the late mode: OKAY at commit, SLVERR at abort or drop. An op
that takes no tag (accepted while the stream is contained, or marked before it
was split) answers SLVERR at once.

Checks
------

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Property
     - How it is checked
   * - Visibility order equals commit order within a stream
     - Invariants: a line that is not blocked holds only committed data or its
       initial contents, and so does the saved copy of a blocked line. A
       committed write is never rolled back (each merge gets a stamp, and a
       line never goes back below the stamp of a committed write). The commit
       pick asserts that every older write of a strict write's stream has
       retired.
   * - Nothing commits after an earlier write of its stream has failed
     - The commit pick asserts that no older write of the stream has failed.
   * - Every accepted transaction gets exactly one response
     - A second response is an assertion. At quiescence every op must have
       one.
   * - Home obligations
     - The bridge asserts on a grant, retry, completion or read data that no op
       expects. The home asserts on data without a grant, an acknowledge it
       does not hold, and a resend without a reserved credit. Quiescence needs
       every credit grant matched and every line unblocked.
   * - No flag over stale data
     - Once the observer has seen the strict flag, the data line must hold op 1
       or a write merged after it.
   * - Strict read
     - Read data must be committed and no older than any older write of the
       read's stream to that line.
   * - One operation per line in flight
     - Asserted whenever a request goes out.
   * - Deadlock
     - The quiescent final state has a rule of its own that does nothing, and
       any other state without an enabled rule is reported as a deadlock.
       Every other rule takes a message, moves an op forward or spends a
       budget, so the state graph has no cycle and every state reaches
       quiescence.

Thirteen covers must be hit. They include the observer reading data behind a
strict flag, a relaxed flag committing ahead of its data, a credit grant ahead
of its retry, a write request and the strict read waiting on a blocked line, a
request waiting on a held tag, a dropped
write, an issued write acknowledging abort, a failure after every successor has
completed, a retried write older than a successor holding its completion, and
two failures queued in one stream.

Left out
--------

* Credits, flow control, beats, byte masks and poison. Data is the number of
  the op that wrote it.
* Read errors, read timeouts, and more than one read.
* Early B mode, drain, re-enable and link reset.
* Time. A timeout is a failure at any moment while the write waits.
* Bursts of more than one line. Each op is a burst of its own.

Cycle model
===========

Contents
--------

One rule is one clock cycle. The state holds what the RTL keeps in flops: the
write tracker state of each tag (free, ready, waiting, completion held), its
failed and aborted marks, the age matrix, the picked bits, the registered
acknowledge ``oe_all_ack_q``, one fence entry, the failure queue of the
containment unit, the abort broadcast register ``cu_all_abort``, the hold that
follows a broadcast, and the per-stream marks of the front end. The default size
is three write tags in one stream, one failure queued at a time, and tags reused
without bound.

Each cycle takes these inputs, in every combination the state allows:

* a new write op (strict or relaxed), given the lowest free tag,
* one tracker event: a request sent, an OK or error completion, or a timeout or
  buffer double-bit error,
* the arbiter's choice among the pick candidates, or no pick, which is also the
  cycle where the response credit runs out,
* a strict read taking the fence entry,
* whether containment loads its next broadcast (any delay is allowed).

The cycle then does the following, as the interface states it:

* ``cu_oe_hold`` is failure-pending, which a failure sets from the cycle after
  it is seen. Failure-pending stays set through the broadcast cycle and one
  more.
* Commit candidates hold an OK completion, are not picked or held, and are
  relaxed or have a row clear of unpicked writes. Abort candidates hold a
  completion and are failed or aborted.
* The pick sets its picked bit at once and loads ``oe_all_ack_q``, whose tag
  retires in the next cycle together with at most one drop.
* A new age row is built from next-cycle state, leaving out a retiring write.
* The abort vector is every live, unpicked write whose row holds the failing
  tag.
* The fence snapshot takes live writes of the stream that lack an OK completion
  and are not picked, leaving out retiring writes. Bits clear on OK completion
  or retire. Release needs a clear vector and no hold.

Checks
------

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Property
     - How it is checked
   * - No row or fence bit points at a free or younger entry (design review
       R2)
     - Invariants against a record of allocation order.
   * - One commit per cycle in a stream (design review R5)
     - The oldest unpicked write of a stream, once it holds an OK completion and
       is not held, must be a candidate. A cover requires a commit of one
       stream in two consecutive cycles.
   * - Nothing commits after an older write of the stream failed (design
       review R9)
     - Asserted at every commit pick. A failure counts from the cycle after
       it is seen, and a cover requires a commit picked in the failure cycle
       itself.
   * - A fenced read releases only over OK completions
     - At release, every write of the stream that was live at the snapshot must
       hold an OK completion, and none may have retired without commit.
   * - The registered acknowledge
     - A picked write must retire in the next cycle.
   * - Deadlock
     - From any reachable state the environment may switch to draining: no new
       ops, every write sent and completed OK, the credit always there, the
       broadcast without delay and the lowest candidate picked. Drain cycles
       only move state forward, so a drain that cannot finish repeats a state,
       and rumur's stuttering check reports it.

Left out
--------

* Lines, the hazard CAM, the read splitter and the fabric messages. A write's
  life is send, then completion.
* More than one stream and more than three tags in the default run (see
  `Results`_).
* The count of split write bursts that a strict read waits for. The snapshot
  can happen in any cycle.
* B responses, timeouts as time, drain and re-enable.
* Two tracker events in one cycle. The response channel brings at most one
  completion per cycle, but a send or a timeout of another tag could share
  that cycle.

Findings
========

* The home must also hold back a request whose tag it still holds blocked
  (decision 4, case 1). The acknowledge names only the tag, so without this
  rule it can reach the wrong line. This is the one rule the models add to the
  specification.
* The crossing of design review R4 is reachable for a write and for the strict
  read, behind a commit and behind an abort acknowledge (case 2).
* With the rules of the specification and the decisions below, neither model
  finds an error at the sizes given in `Results`_.
* Three safeguards of the specification are redundant. They are listed at the
  end of `Decisions`_.

Decisions
=========

These are the points the models had to fix. Each is part of the specification.

Message level:

1. No channel keeps order. The protocol needs no ordering within a channel or
   between channels, in either direction.
2. The home blocks the line after every completion, OK or error, until the
   acknowledge. The bridge acknowledges every completion, with commit only after
   OK.
3. A bridge request, read or write, for a line that the home holds blocked for
   the bridge waits for that line's acknowledge (design review R4).
4. A bridge write request carrying a tag for which the home still waits for an
   acknowledge waits for that acknowledge. The acknowledge names only the tag,
   and the bridge reuses a tag as soon as it has sent the acknowledge. See
   counterexample 1.
5. A credit grant names no tag. The home accepts every resend on a reserved
   credit, whichever refused tag it carries.
6. A write can fail only before its completion is taken. Once every older write
   of a stream holds an OK completion, none of them can fail any more, so a
   strict read released then never needs SLVERR and every commit is final.
7. A failure counts from the moment the bridge acts on it, which in the RTL
   is the cycle after the failure is decoded. A relaxed write picked before
   that moment stays committed.
8. The flag guarantee holds only for a strict flag. A relaxed flag can become
   visible before its data.
9. An op of a stream accepted while it is contained, or not yet split when the
   broadcast goes out, takes no tag and answers SLVERR.
10. A write is visible from the moment another agent's read would return it,
    after waiting out any block.

Cycle level:

11. The arbiter may pick any candidate. It picks exactly one whenever a
    candidate exists and the response credit allows.
12. ``wt_oe_cmp_ok_vec`` and ``wt_oe_abort_ack_vec`` come straight from
    registered tracker state. A completion shows the cycle after it arrives, an
    abort mark the cycle after the broadcast.
13. Fence bits clear on every cycle in which ``wt_oe_cmp_ok_vec`` is set, not
    only on the completion event. A completion that arrives in the snapshot
    cycle then leaves no stale bit.
14. The front end gives no tag to an op of a stream in that stream's broadcast
    cycle or later. The abort vector looks only at writes already live, so an op
    allocated in the broadcast cycle would escape it.
15. Drops leave one per cycle, the cycle after their mark at the earliest.

Three safeguards turned out to be redundant under these decisions. We keep them
because each covers a different slip in the RTL:

* The fence snapshot never needs to mask a retiring write. A write that retires
  without an OK completion belongs to a stream that is already marked, and a
  marked stream takes no snapshot.
* The hold in the cycle after the broadcast is not needed while decision 12
  holds. It covers one more register stage in the write tracker.
* The hold on fence release and the rule that error completions never clear a
  fence bit each suffice alone. Only with both removed does a read release over
  a failed write.

Results
=======

The default runs below were made on this machine (8 cores, shared with other
jobs). Times are wall clock and vary with the load, so each run has a large
margin to the 300-second limit.

.. list-table::
   :header-rows: 1
   :widths: 18 40 14 14 14

   * - Model
     - Size
     - States
     - Time
     - Result
   * - message
     - 2 streams, 2 slices, 3 write and 1 read tracker, 5 ops, 2 failures, 1
       retry
     - 3,328,046
     - 52 to 110 s
     - no error, every cover hit
   * - commit_pipeline
     - 1 stream, 3 tags, 1 fence entry, 1 failure queued
     - 453,206
     - 117 s
     - no error, every cover hit

Larger sizes were run by hand while the models were written. The message model
passed with 2 write trackers, 2 failures and 2 retries (1,139,962 states) and
with 3 write trackers, 1 failure and 2 retries (1,803,927 states). With the
registered hold, the cycle model passed with 2 failures queued (836,534 states,
236 s), which covers a second failure in a stream whose first broadcast is
still pending, and with 2 streams of 2 tags (74,608 states). With 2 streams of 3
tags it had explored over 2 million states after nine minutes and was stopped,
so the default keeps one stream. Liveness properties in rumur's own form took
longer than the whole safety run, and the drain rules of the cycle model replace
them.

We also planted faults by hand to see that each check can fail. Every fault
below was one edit to a model, run once.

.. list-table::
   :header-rows: 1
   :widths: 14 46 40

   * - Model
     - Fault
     - Outcome
   * - message
     - Commit pick ignores failure-pending
     - commit after an older write of the stream failed
   * - message
     - Strict write commits without waiting for older writes
     - strict write committed ahead of an older write of its stream
   * - message
     - Aborted write dropped while its predecessor is in flight (design review
       R7)
     - two ops of one line in flight at the homes
   * - message
     - Error completion clears fence bits
     - no error, failure-pending alone holds the read
   * - cycle
     - Age row built without masking the retiring write
     - oldest ready write of a stream is not a candidate
   * - cycle
     - Row test counts retired instead of picked writes
     - oldest ready write of a stream is not a candidate
   * - cycle
     - No failure-pending bit
     - commit after an older write of the stream failed
   * - cycle
     - Hold one cycle late, from the second cycle after the failure
     - commit after an older write of the stream failed (case 3)
   * - cycle
     - Allocation allowed in the broadcast cycle
     - commit after an older write of the stream failed (case 4)
   * - cycle
     - Fence release ignores the hold and error completions clear fence bits
     - fenced read released before an older write completed OK
   * - cycle
     - Either one of the two faults above alone, no hold after the broadcast
       cycle, or a snapshot that keeps retiring writes
     - no error

Counterexamples
===============

Each case below is short enough for a directed test. Cases 1 and 2 come from
``make -C model home-rules``. Cases 3 and 4 come from the planted faults and
show what the ordering engine bench must provoke.

1. Tag reuse before the acknowledge arrives (home rule of decision 4). Stream 0
   writes line A on slice 0 with write tag 0. The write completes, line A is
   blocked, and the bridge sends its acknowledge, commit or abort. Tag 0 is
   free at once, and a write of stream 1 to line B, also on slice 0, takes it.
   The response channel is slow, so the request for B reaches slice 0 before
   the acknowledge for A. If the slice grants it, it holds tag 0 twice, and the
   acknowledge for A can unblock line B before B is committed or restore line
   B instead of line A. Expected: slice 0 holds the request for B until the
   acknowledge for A has arrived, and both lines end with the right contents.
   The home model needs an option that delays acknowledges behind later
   requests to the same slice. *Mackerel-IOCU interface*, section Obligations
   of the home, does not yet state this rule.
2. Request for a line still blocked (design review R4). Two writes of different
   streams go to line A, and the younger one waits behind the older one in the
   hazard CAM. The older one completes and is picked, and its acknowledge goes
   out in the cycle that releases the younger one. The younger request reaches
   slice 0 before the acknowledge. Expected: the slice holds the request until
   the acknowledge, then merges the younger write over the committed or
   restored line. The model reaches the same crossing with the strict read in
   place of the younger write, and with an abort acknowledge, where a slice
   that served the request early would expose data that is about to be
   restored.
3. Failure and relaxed commit around the failure cycle (design review R9). In
   one stream a strict write W1 is waiting for its completion and a younger
   relaxed write W2 holds an OK completion. W1's error completion reaches the
   write tracker in cycle D. Expected: W2 may still be picked in D, and is not
   picked in D+1 or later, where it acknowledges abort. With the hold one cycle
   late, W1's own abort acknowledge is picked in D+1 before its broadcast,
   which then finds no younger write to mark. At the port this is the limit of
   section Write failure of *Mackerel-IOCU interface*.
4. Allocation in the broadcast cycle. Strict write W1 and relaxed write W2 are
   in one stream. W2 gets an error completion and the broadcast goes out in the
   next cycle. If a relaxed line op of the same stream is split in that
   broadcast cycle and takes a tag, the abort vector misses it, and it commits
   once its completion is in. Expected: the op is split without a tag and its
   burst answers SLVERR.
