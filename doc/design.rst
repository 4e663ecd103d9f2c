======================
Mackerel-IOCU design
======================

The bridge is seven units around two SECDED buffers. The AXI front end turns
bursts into line operations and owns the write buffer. The ordering engine
decides when each line may go to the fabric and when each write may commit.
The write and read trackers run one state machine per line, and the read
tracker also owns the read buffer and the return reorder. The fabric port
formats messages and keeps credits and the retry lists. The containment unit
watches for failures and timeouts, and the registers give software its view.
What is seen at the ports is specified in *Mackerel-IOCU interface*, and this
document covers how the design meets it.

::

            AW/W/AR                                   fabric TX
   AXI ---> mkc_axi_frontend ---> mkc_order_engine ---> mkc_fabric_port ---> homes
    ^        (write buffer)          |        ^           ^      |
    |B                               v        |           |      | RX
    +------- mkc_wr_tracker <--------+--------+-----------+------+
    |R                                                           |
    +------- mkc_rd_tracker (read buffer) <----------------------+
                      \                                   /
                       +--> mkc_containment <--> mkc_regs <--- APB

Units
=====

.. list-table::
   :header-rows: 1
   :widths: 22 22 56

   * - Unit
     - Module
     - Holds
   * - AXI front end
     - ``mkc_axi_frontend``
     - AW, W and AR skid buffers, the write and read splitters, line
       assembly, the write buffer with byte masks and poison, stream marks
   * - Ordering engine
     - ``mkc_order_engine``
     - Line address and stream of every tracker, the write age matrix, the
       commit pick, the hazard CAM, the read fence queue
   * - Write tracker
     - ``mkc_wr_tracker``
     - One state machine per write tag, the write burst table, B ordering
   * - Read tracker
     - ``mkc_rd_tracker``
     - One state machine per read tag, the read buffer, the read burst table,
       the R scheduler
   * - Fabric port
     - ``mkc_fabric_port``
     - TX arbiters and credit counters, RX input registers and credit return,
       the per-slice retry lists
   * - Containment
     - ``mkc_containment``
     - Stream states, failure-pending bits, the abort queue, the timeout
       wheel, the error log and counters, the interrupt
   * - Registers
     - ``mkc_regs``
     - The APB4 slave and the per-stream configuration

A tracker index is the line's buffer slot and, for writes, its fabric tag.
Read tracker r is fabric tag ``NUM_WR_TRACKERS`` + r. Inside the block every
tag is a 7-bit index (``mkc_idx_t``) whose kind is known from the port it
travels on, so a fabric response indexes its tracker and nothing searches.
Burst table entries are indexed the same way, with ``NUM_WR_TRACKERS`` write
burst entries and ``NUM_RD_TRACKERS`` read burst entries.

Every inter-unit event is a single-cycle pulse whose struct carries its own
valid bit. Ports named ``_q`` are driven straight from a flop.

Front end
=========

The AW, W and AR channels enter through skid buffers, so the ready outputs
come from flops. In the handshake cycle the front end checks the stream number
and the stream state, and for an AW it samples the stream's B mode from
``rg_wt_b_late``. These results travel with the request through the skid
buffer, so a register write or a state change while the request waits there
does not affect it. An abort of the stream in that time marks the request.

When a request leaves the skid buffer, an AW takes the lowest free write burst
entry, which the write tracker offers on ``wt_fe_burst_free_*``, and an AR the
lowest free read burst entry. The front end announces the burst on
``fe_all_wburst_alloc`` or ``fe_all_rburst_alloc`` (``mkc_burst_alloc_t``)
with the sampled B mode in ``b_late``. A burst with a stream out of range, of a
stream that was not NORMAL at the handshake, or marked in the skid buffer is
announced with ``err`` set, which has the same effect as a mark on every op.

Write splitter
--------------

The write splitter takes the oldest accepted AW and emits one line op per
cycle on ``fe_all_wr_alloc`` (``mkc_wr_alloc_t``). A new op starts at each
change of line and at the wrap point of an unaligned WRAP. Each op takes the
free write tag offered on ``wt_fe_tag_free_*`` and stalls while none is
offered. An op of a burst that is ``err``, or that an abort of its stream has
marked, is sent with ``has_tag`` clear. ``last`` flags the final op of a burst.

When ``cu_all_abort`` is valid, every burst of that stream in the skid
buffers, in the AW queue, in the AR store and in either splitter is marked, including the op being split in
that same cycle, which must not take a tag. Marks stay on a burst for its
lifetime.

Line assembly and the write buffer
----------------------------------

W beats follow the op order. Beats of one op are merged into a line register
by strobe, with later beats winning. Poison is ORed per chunk over beats that
strobe that chunk. When the op's last beat is in, the line is written once into
the write buffer at its tag with SECDED check bits, and ``fe_wt_wline``
(``mkc_wline_t``) reports it, with ``full`` set when all 64 bytes were strobed
and ``wlast`` when the op held the burst's WLAST beat. The fakeregfile has no
write mask, which is why a partial line is assembled first and written once.
W beats of an op without a tag are taken and dropped, and ``fe_wt_wline`` is
still sent.

The fabric port reads the buffer on ``fp_fe_wbuf_rd_*`` and gets the row
back on ``fe_fp_wbuf_*_q`` exactly ``WBUF_RD_LAT`` (3) cycles later: the RAM
read, a register on the macro output, then SECDED correction and a register.
The read returns the corrected data, the row's mask and poison and a
double-bit flag per chunk. Chunks with no strobed byte report neither a
double-bit nor a single-bit error. A corrected single-bit error is reported on
``fe_cu_err`` as ``EVT_WBUF_SEC``, and a line written with poison as
``EVT_DEV_POISON``.

The byte mask, poison and stream of each line are kept in a second RAM of one
row per tag, written in the cycle the line closes, with its last data row.
Every read request addresses both RAMs, so the mask and poison come out beside
the data in the RAM output stage and a line can be read from the cycle after
its write. At 256 bits the row half of the mask and poison is picked after the
RAM. No other logic reads the stored copies, because ``full`` and the poison
event are taken from the line assembly registers in the write cycle.

Read splitter
-------------

Read bursts are split only after the ordering engine releases them on
``oe_fe_rburst_release``. The splitter emits one op per cycle on
``fe_all_rd_alloc`` (``mkc_rd_alloc_t``) with a read tag. Each op carries the
AXI beats it returns as a run from a first row and an optional run from the
other row. Because every wrap point starts a new op, an op never needs a third
run. An op of a burst released with ``err`` or marked while splitting has no
tag.

``fe_cu_stream_busy`` is set for a stream while the front end holds an
accepted burst of it in a skid buffer or not yet fully split, or an op whose W
beats have not all arrived.

Ordering engine
===============

The ordering engine stores the line address and stream of every tracker at
allocation and exports them as flop arrays (``oe_all_*_line_addr``,
``oe_all_*_stream``) to the fabric port and containment. Every wait it keeps
points back to an older operation in allocation order, with the write first
when a write and a read allocate in one cycle, so the oldest operation can
always finish and nothing deadlocks inside the bridge.

Each new entry is built from next-cycle state. An age row leaves out a write
that retires in the allocation cycle, a fence vector leaves out writes that
complete or retire in its snapshot cycle, and the CAMs ignore entries that
leave in the lookup cycle. A bit set from current-cycle state would never be
cleared.

Age matrix and commit pick
--------------------------

The age matrix has one row per write tag. On allocation, row[tag] is set to
every live write of the same stream, relaxed ones included. A write is live
from allocation until it retires, which happens on its registered pick
(``oe_all_ack_q``) or on ``wt_oe_drop_retire``. A retiring write clears its
column.

Each cycle the engine picks at most one write:

* commit candidate i: ``wt_oe_cmp_ok_vec[i]``, not picked, relaxed or
  ``row[i] & ~picked & ~dead`` empty, and the stream not held by
  ``cu_oe_hold``,
* abort candidate i: ``wt_oe_abort_ack_vec[i]``, not picked, and the stream
  not held.

Commit and abort picks take turns when both kinds exist. A pick needs
``fp_oe_ack_credit_ok``. The picked bit is set at once, and the pick is
registered into ``oe_all_ack_q`` (``mkc_ack_t``) the next cycle, which is the
retire.

A write is dead from the cycle a broadcast aborts it (``oe_wt_abort_vec``) or
carries its own failure (``cu_all_abort.tag``) until its tag retires. A dead
write never commits, but it can stay for ever, for example after a timeout
when the late completion never comes, or when it was dropped behind a
predecessor that never leaves. We therefore mask dead writes out of the commit
test instead of waiting for their retire. The row keeps their bits, because a
later failure of a dead write that was already sent must still abort every
younger write of its stream through its column, including writes accepted
after a re-enable. A write younger than a failing write and allocated before
its broadcast is aborted by that broadcast, so the mask never lets such a
write commit. The front end gives no tag to a write of the stream in the
broadcast cycle, so no write is allocated in the cycle its older writes die.

Hazard CAM
----------

The hazard CAM has one entry per write and read tracker: line address, valid,
tail bit, predecessor tag and blocked. A new write op and a new read op can be
looked up in one cycle. Each matches only the entry of its line that holds the
tail bit, records it as predecessor, takes the tail bit and is blocked. The
read also compares against the write allocated in the same cycle. The lookup
and the entry write sit in one stage so back-to-back ops on one line see each
other. ``oe_wt_blocked`` and ``oe_rt_blocked`` are high while an op waits for
its predecessor.

A write leaves the CAM when it retires and a read on ``rt_oe_release`` (its
last data flit, or its late data after a timeout). The leaving entry clears its
successor's blocked bit. A dropped write stays in its chain until it has been
unblocked and has taken its W data.

Read fences
-----------

The engine counts accepted and fully split write bursts per stream. A strict
read burst that is not ``err`` records, on ``fe_all_rburst_alloc``, the count
of write bursts of its stream accepted so far (an AW in the same cycle
included) plus ``aw_ahead``, the AWs of its stream handshaken no later than the
AR that the front end still holds in its AW skid buffer. It waits in an
in-order FIFO until the count of fully split write bursts of its stream reaches
that number, so bursts of other streams never hold it. It then snapshots its
fence vector (live writes of its stream that neither hold an OK completion nor
have been picked nor are dead) into the fence queue of ``FENCE_DEPTH`` (32)
entries. The snapshot is taken from next-cycle state, so a write that retires
or dies in the insert cycle is left out. Bits clear when the write gets an OK
completion, retires or dies, and never on an error completion. Every entry
fenced on a write that dies is of the same stream and takes the abort mark in
that cycle, so the clear never lets a read out without ``err``. An entry with
a clear vector whose stream is not held is released.

Relaxed and ``err`` read bursts go into a separate FIFO and are released at
once. ``oe_fe_rburst_release`` sends one burst per cycle, oldest first within
each source, alternating between the two. The FIFOs hold burst indices and
are sized ``NUM_RD_TRACKERS``, so they cannot overflow.

Bursts of one ARID are released in acceptance order. The read tracker returns
them in that order and holds each read tag until its last beat has been read
out of the read buffer, so a burst released ahead of an older one of its ID
could take every tag and starve it. Each burst records the youngest unreleased
burst of its ID (a tail bit and a predecessor, matched from next-cycle state).
A fenced burst waits for its predecessor's release, and a relaxed or ``err``
burst whose predecessor is on the fence path joins the strict FIFO with an
empty fence instead of the relaxed FIFO.

The write-burst counts are kept where the AW leaves the front end's skid
buffer. Each AR in its own skid buffer counts the older AWs still held there,
so an AR never waits in its input buffer for the AW channel to drain.

A strict burst stays in the fence queue for about the write latency of its
stream, and the queue must hold every burst accepted in that time. With short
read bursts at 0.66 lines per cycle, 16 entries held strict reads to about 0.6
lines per cycle, which is why the queue has 32 entries.

Abort
-----

On ``cu_all_abort`` (stream s, failing tag f), the engine drives
``oe_wt_abort_vec[j]`` = live[j] & row[j][f] & ~picked[j] in the same cycle,
which is every younger uncommitted write of the stream. It also marks every
strict read burst of stream s that it still holds, waiting or fenced, so it is
released with ``err``.

Write tracker
=============

Each write tag runs through these states.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - State
     - Meaning
   * - IDLE
     - Free
   * - WAIT_DATA
     - Allocated, W beats not all in
   * - READY
     - Line in the buffer, requests the write lane when not blocked
   * - SENT
     - Request out, waiting for grant or retry
   * - RETRY
     - On its slice's retry list in the fabric port
   * - GRANTED
     - Data may be sent
   * - DATA_SENT
     - Data out, waiting for the completion
   * - DONE
     - Completion held, waiting for its pick

Flags beside the state record that the write was aborted, timed out, saw a
double-bit error or failed. ``wt_fp_req_vec`` is READY, not blocked, not
aborted and not timed out, and the request leaves READY in the cycle the fabric
port picks it (``fp_all_wr_req_sent``). ``wt_oe_cmp_ok_vec`` is set for an OK completion of
a write that has neither failed nor been aborted, and ``wt_oe_abort_ack_vec``
for any other completion. Both clear on the tag's ``oe_all_ack_q``, which
frees the tag.

A completion outside DATA_SENT, or one that names a read tag, is dropped and
reported on ``wt_cu_err`` as ``ERR_PROTOCOL``. Failures go out on
``wt_cu_fail`` (``mkc_fail_t``), combinationally in the cycle they are seen:
port 0 for completion errors, port 1 for a double-bit error at data send, port
2 for a timeout. A timeout is taken in READY and while the tag waits for its
completion, and a completion in the same cycle wins. A tag in READY masks its
request in the timeout cycle, so a send never races the timeout and the request
pick stays off the path into ``cu_oe_hold``.

An abort mark on a tag that has not been sent drops it. It never requests, and
once its W line is in and it is unblocked it retires on ``wt_oe_drop_retire``,
one per cycle. A sent tag finishes the protocol and acknowledges abort.

A timeout in READY drops the tag in the same way, blocked or not. We announce
``wt_cu_ready`` with the W line so containment arms the tag before its request,
because otherwise a tag queued behind a lost tracker on its line would never be
watched and the strict writes behind it in its stream would never commit. The
tag keeps its hazard entry until its predecessor leaves, and it also waits for
the abort broadcast of its own failure, because that broadcast finds the
younger writes through the tag's column of the age matrix.

Burst table and B
-----------------

Each write burst entry holds the AXI ID, stream, B mode (``b_late`` of
``fe_all_wburst_alloc``), an error flag, the count of lines
outstanding, and whether the split is complete and WLAST has been seen. In
early mode B is ready at ``fe_wt_wline`` with ``wlast``. In late mode it is
ready when the split is complete, WLAST is in and every tagged line has an
outcome. A second count (owed) is used for this, because a line that timed out
before its request has its outcome at the timeout but holds its tag, and the
entry, until its drop retire. Per-ID order uses an ID CAM with a tail bit and a predecessor pointer,
like the hazard CAM. B leaves through a skid buffer, one per cycle, and the
entry is freed once its B has been taken at the port and its lines have
retired, so the stream stays busy while the B waits for BREADY.

Read tracker and return reorder
===============================

Each read tag runs through WAIT (blocked or waiting to send), SENT, RETRY, DATA
(flits arriving) and DONE (every row in the buffer), and is then held until its
last beat has been read out of the read buffer. ``rt_fp_req_vec`` is allocated,
not sent and not blocked. Flits of a line may arrive in either order, at most
one per cycle, and each is written into the read buffer with SECDED in the
cycle it arrives or the next. Status and poison are kept per row. The last flit
of a line raises ``rt_oe_release`` and, for a bad status or poison, one
``ERR_RD_DATA`` or ``ERR_RD_POISON`` record.

The read burst table keeps the lines of each burst in op order and the bursts
of each ID in AR order, with the same ID CAM scheme as the write side. Each
cycle the R scheduler picks one burst that is the oldest of its ID and whose
current line is DONE, untagged or timed out. It reads the buffer row of the
next beat, registers the macro output, corrects it with SECDED, registers again
and sends the beat. Beats of different IDs interleave. The output FIFO is
credited, so order holds under RREADY backpressure. A double-bit error on read
is reported as ``ERR_RBUF_DED`` and a correction as ``EVT_RBUF_SEC``.

A tag is freed after its last data flit, even while some of its R beats still
wait for RREADY. It leaves DONE once its last beat has been read out of the
read buffer, by which time it has released the CAM. A timed-out tag returns
SLVERR beats and keeps its slot until its late data has arrived. A tag is armed
for its timeout at allocation (``rt_cu_ready``) and watched in WAIT as well. A
timeout there cancels the request, and once the tag is unblocked it releases
the CAM through ``rt_oe_release`` in a cycle without a last flit, then waits
for its last beat to be read out like any other tag.

Fabric port
===========

TX requests use two lanes. Each cycle each lane sends a resend if one is
owed, else the new request whose line became ready first, when the lane
counter is above zero. The pick, the read of the line address from the
engine's arrays and the slice hash (``mkc_slice_hash``) share one stage, and
the request leaves from the output register in the next cycle. A request bit
that rises in cycle n is therefore at the port in cycle n+1 when the lane is
free.

Strict writes commit in order, so a line requested late holds back every
younger write of its stream. We therefore send new requests in ready order,
kept per lane by ``mkc_fp_ready_queue``:

* The tags whose request bits rise in one cycle form a group. Each tag holds
  the number of its group, and two counters give the oldest open group (head)
  and the number of the next one (tail).
* Each cycle the lane takes the lowest ready tag of the head group, a compare
  of every tag's group number with the head and one priority pick over the
  lane's tags.
* When no tag waits, the lowest ready tag goes out at once without joining a
  group.
* The head moves on in the cycle its last tag leaves, so the lane does not
  lose a cycle between groups.

A tag whose request bit has dropped (its line was aborted before it was sent)
is stale. It leaves when its group reaches the head, and if its line becomes
ready again before then it keeps the older place. Every open group holds at
least one waiting tag, and a group opens only for a tag that does not wait,
so group numbers as wide as the tag index never alias. Any number of lines
can become ready in one cycle.

The slices of the requests are kept in ``mkc_fp_slice_table``, three bits per
tag written from the output registers of the lanes. The retry lists, the data
channel header and the acknowledge read their slice there instead of hashing
a line address again. A retry is decoded two cycles after its request was at
the port at the earliest, so the table always holds the slice in time.

The data channel picks a granted tag round robin when it holds a data credit,
reads the buffer rows and sends one flit per cycle. Each row read takes its
own credit in the cycle before it, so at 256 bits the second flit of a line
waits for its credit (``second_due_q``), and no other line is picked
meanwhile. Flit poison is the stored poison ORed with the
double-bit flags. ``fp_wt_data_sent`` marks the last flit, with ``ded`` set
when any enabled chunk had a double-bit error. It is raised no later than the
cycle that flit is at the port.

The acknowledge for ``oe_all_ack_q`` goes out in the same cycle or the next.
``fp_oe_ack_credit_ok`` tells the engine that the response counter can pay for
a pick this cycle, counting a pick made last cycle as paid.

On RX every message is registered and decoded in the next cycle, so RX never
backs up. The retry lists also see credit grants at the port (below). After
reset the port raises each RX credit wire for ``RX_CREDITS`` cycles and then
once per consumed message. A tag of ``NUM_WR_TRACKERS`` or more
is a read tag, and one past both ranges is a protocol error. One bit per tag is
set when a request or resend goes and cleared by its grant, retry or first
data flit. A grant or retry whose bit is clear is dropped and reported as a
protocol error. Each channel has its own port of ``fp_cu_err``, registered
from the decode, so errors on all three channels in one cycle all reach
containment. Grants, completions and retries go out on ``fp_all_rx_req``
(``mkc_rx_req_t``) and ``fp_all_rx_rsp`` (``mkc_rx_rsp_t``), and read flits
on ``fp_rt_rx_dat`` (``mkc_rx_dat_t``).

The retry lists are one linked list per slice through a next pointer per tag,
with a head and tail per slice and a count of unmatched credit grants. The
next pointer shares its register with the tag's ready group in the lane. A tag
waits for its first send or for its resend but never for both, because its
request bit stays low from the send until the resend has gone. A retry is
filed under the slice of its own request from the slice table, not under the
message field. A credit grant with a slice of ``NUM_SLICES`` or more is a
protocol error.

A retried write holds back every younger write of its stream until its
resend completes, so the resend path is kept short. Credit grants are matched
in their arrival cycle, ahead of the input register. The popped head goes to
its lane as ``pop_now`` and is picked in the same cycle ahead of everything
else on the lane, with the grant's slice, so a grant at the port in cycle n
puts its resend at the port in cycle n+1. The path from the port is a slice
decode and an 8-way select of the list head, followed by the lane's read of
the line address. The list update also reads the next pointer of the popped
head, a select across all tags.

A retry that meets an unmatched grant is resent in the next cycle, because its
tracker takes the retry in the decode cycle. Such resends wait as one bit per
tag and go lowest tag first, after any popped head on their lane. They share
the lane's priority pick with the head group and take it whenever one waits.
No new request of the lane goes while one waits, and the home must accept
every resend, so every other tag of the lane goes ahead of a waiting resend at
most once.

Containment
===========

Containment keeps the state of every stream (``mkc_stream_state_e``) and one
failure-pending bit per write tag. A failure on ``wt_cu_fail`` in cycle D sets
the bit of its tag from D+1, and the bit clears the cycle after that tag's
abort broadcast has gone out on ``cu_all_abort`` (``mkc_abort_t``). The
broadcasts are sent registered, one per cycle, from the lowest pending tag.
Because every failure has its own bit, a second failure in a stream keeps the
stream held after the first one's broadcast.

``cu_oe_hold[s]`` is a flop loaded with the OR of the next-cycle pending bits
of the tags of stream s. The engine therefore stops picks and fence releases
for the stream from D+1 through the broadcast cycle, and no path runs from
the fabric decode through the write tracker and containment into the commit
pick in one cycle.
The failure cycle D itself is not held. The failing write cannot be picked in
D, because its completion flags show from D+1, and a strict younger write
waits for it in its age row. A relaxed younger write picked in D commits,
which *Mackerel-IOCU interface* allows (section "Write failure").

The timeout wheel keeps a coarse deadline per tracker, written as the coarse
time (cycle count shifted right by ``TICK_SHIFT``) plus the stream's timeout
plus one. It is written when the tracker becomes ready (``wt_cu_ready``,
``rt_cu_ready``) and again on its first send (``fp_all_wr_req_sent`` or
``fp_all_rd_req_sent`` without ``resend``). Both arms are taken one cycle after
their event, the ready arm so that the engine's stream array is loaded and the
send arm to keep the stream and timeout lookups off the request pick. The send
arm therefore falls in the cycle the request is at the port. A tracker armed
while its stream's timeout is zero is not watched until it is armed again.

A scan pointer visits one write and one read tracker per cycle. The compare is
registered, and ``cu_wt_timeout`` or ``cu_rt_timeout`` is raised in the next
cycle when the tracker is armed, waits in both cycles, its deadline has passed
and its stream's timeout is not zero. The stored deadline is stale in the
compare cycle in three cases, which are handled as follows:

* A tracker whose arm is taken in the compare cycle is skipped.
* A tracker whose first send is picked in the compare cycle is armed only in
  the next cycle, and its timeout is dropped there. Adding the send to the
  compare instead would put the request pick on the compare path.
* A tracker whose ready event is in the compare cycle does not wait yet,
  because both trackers start to wait in the cycle after that event.

A deadline has passed while the coarse time is less than half its range past
it. The coarse time and the deadlines are two bits wider than ``S_TIMEOUT``,
which keeps the wrap of the coarse time harmless.

Error sources (``wt_cu_fail``, ``fe_cu_err``, ``wt_cu_err``, ``rt_cu_err``,
``fp_cu_err``) each have a holding register. Each event is registered once into
an event stage, and counters, status bits and the per-stream error counts are
updated from that stage, so the interrupt never waits for the log. ``irq`` is a
flop of the unmasked status.

A record must carry the line address its tracker held at the event stage, even
if the tracker is reused while the record waits. The addresses are read from
the engine's arrays through two shared lookups, one for the write trackers and
one for the read trackers. Each is a 64:1 or 96:1 AND-OR mux behind a
registered index and reads one line per cycle. Cycle E is the cycle an event
is at the unit's input, so the event stage is E+1. A request made in cycle E
(early) is picked straight from the inputs and reads its line in the event
stage. Records whose tracker may be given a new line op from E+2 must be
served so. The others ask later, as the table shows.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Records
     - Line held through
     - Lookups
   * - Protocol error naming a write tracker
     - E+1
     - Early
   * - Read data error, read timeout, protocol error naming a read tracker
     - E+1
     - Early
   * - Write failure, corrected write flit, device poison
     - E+3
     - From the event stage (read in E+2), then once from the holding
       register (read in E+3)
   * - Read buffer error
     - Row check
     - Its own lookup at ``rt_cu_row_check``

The tightest case of the third row is device poison on a write that was
already aborted. Its drop retire frees the tag in E+3, so the next line op is
in the array from E+4. A failure keeps its tracker until its own abort
broadcast has gone, which is later. Reads get no second chance, because the
release path of a read tracker is short. An unsent read that times out while
its line is at the head of the return queue, for one, can free its tag in E+1.
The checker asserts the write windows on every event, whether or not its lookup
was late.

On the write lookup, early requests win, then held ones, then the event stage.
A record that gets no lookup in time is dropped and counted as lost, and so is
a record that finds its holding register still full. A record is only lost for
want of a lookup when two events that need the same lookup arrive within two
cycles, so events 16 cycles apart are never lost this way.

The read buffer error comes three cycles after its beat, when the tag of a last
beat may already be reused, so its address is taken from ``rt_cu_row_check``
at the s1 stage and delayed to match. A record asks the round-robin arbiter for
the log only once its line has arrived and no older record of its type is held.
The arbiter moves one record (``mkc_err_record_t``) per cycle into the
16-entry log FIFO. A waiting record is dropped and counted as lost while the
log is full, so the counters always balance against the log.

Records of one type must enter the log in event order. Every type but
``ERR_PROTOCOL`` has a single source, and a source holds one record at a time,
so its records keep their order. Protocol errors come from five sources, and
their messages take different paths to the holding registers. Cycle M is the
cycle the message is at the fabric port.

.. list-table::
   :header-rows: 1
   :widths: 30 46 12 12

   * - Source
     - Messages
     - At input
     - Loaded
   * - ``wt_cu_err``
     - Completion for a write that has not sent its data or already has one
     - M+1
     - M+2
   * - ``rt_cu_err[0]``
     - Read flit for a row already in or a read with no request out
     - M+2
     - M+3
   * - ``fp_cu_err[0]``
     - Grant with no request out, for a read tag or outside every tracker,
       credit grant from a slice that does not exist
     - M+2
     - M+3
   * - ``fp_cu_err[1]``
     - Retry with no request out, completion for a read tag or outside every
       tracker
     - M+2
     - M+3
   * - ``fp_cu_err[2]``
     - Read flit for a write tag or outside every tracker, beat 1 at 512 bits
     - M+2
     - M+3

``mkc_cu_log_order`` keeps one age bit for each pair of these holding
registers, written whenever either of the two is loaded. A newly loaded record
is younger than every record already held. Of two loaded in the same cycle,
the write tracker's is the younger, because its message came a cycle later,
and otherwise the lower source is the older. This gives event order as long as
the sources of a type are at most one cycle apart between the port and the
holding register. A held record asks for the log only when no older record of
the same type is held, even if that older one still waits for its line.
Records of other types are not held back. Messages of one cycle on several
channels go in this order: the write tracker's completion, then the read
tracker's flit, then the fabric port's request, response and data records.
The checker stamps every held record with its own event cycle and fails if a
record is pushed behind a younger one of its type or if a source reports a
type that is not in its list.

A stream is idle when none of ``fe_cu_stream_busy``, ``wt_cu_stream_busy``,
``rt_cu_stream_busy`` and ``oe_cu_stream_busy`` is set for it.

Registers
=========

The APB4 slave decodes the map of the interface document with zero wait
states. Configuration leaves on ``rg_wt_b_late``, ``rg_cu_timeout`` and
``rg_cu_int_mask``, and commands (drain, re-enable, log pop, interrupt clear)
as one-cycle pulses on ``rg_cu_cmd`` (``mkc_reg_cmd_t``). A log pop or an
interrupt clear is driven in the access cycle of its write, because it must
take effect at the end of that cycle. Drain and re-enable are registered and
follow one cycle later. Status comes back from containment.

Common pieces
=============

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Module
     - Use
   * - ``mkc_pkg``
     - Widths, message formats, event structs, slice hash, register map
   * - ``mkc_secded_enc``, ``mkc_secded_dec``
     - (72,64) extended Hamming code per 64-bit chunk
   * - ``mkc_ram_1r1w``
     - 1R1W RAM with a registered read, behavioral in simulation and tiled
       from fakeregfile macros in the ASAP7 flow
   * - ``mkc_fifo``, ``mkc_skid_buffer``
     - Flop FIFO and two-entry skid buffer
   * - ``mkc_find_first``, ``mkc_rr_arbiter``
     - Priority and round-robin pick

Signals between units
=====================

.. list-table::
   :header-rows: 1
   :widths: 30 22 16 32

   * - Signal
     - Type
     - From, to
     - Meaning
   * - ``fe_all_wburst_alloc``
     - ``mkc_burst_alloc_t``
     - fe to wt, oe
     - AW accepted into a burst entry
   * - ``fe_all_wr_alloc``
     - ``mkc_wr_alloc_t``
     - fe to wt, oe
     - One write line op split
   * - ``fe_wt_wline``
     - ``mkc_wline_t``
     - fe to wt
     - W beats of a line op all taken
   * - ``fe_all_rburst_alloc``
     - ``mkc_burst_alloc_t``
     - fe to rt, oe
     - AR accepted into a burst entry
   * - ``fe_all_rd_alloc``
     - ``mkc_rd_alloc_t``
     - fe to rt, oe
     - One read line op split
   * - ``fe_fp_wbuf_*_q``
     - data, mask, poison, ded
     - fe to fp
     - Write buffer row, 3 cycles after the read
   * - ``oe_fe_rburst_release``
     - ``mkc_burst_release_t``
     - oe to fe
     - Read burst may be split
   * - ``oe_all_ack_q``
     - ``mkc_ack_t``
     - oe to wt, fp
     - Registered pick, the retire
   * - ``oe_wt_blocked``, ``oe_rt_blocked``
     - vectors
     - oe to wt, rt
     - Op waits for a predecessor on its line
   * - ``oe_wt_abort_vec``
     - vector
     - oe to wt
     - Writes aborted by this cycle's broadcast
   * - ``wt_oe_cmp_ok_vec``, ``wt_oe_abort_ack_vec``
     - vectors
     - wt to oe
     - Commit and abort candidates
   * - ``wt_oe_drop_retire``, ``rt_oe_release``
     - ``mkc_idx_event_t``
     - wt, rt to oe
     - Dropped write retires, read leaves the CAM
   * - ``wt_fp_req_vec``, ``rt_fp_req_vec``
     - vectors, ``mkc_req_info_t``
     - wt, rt to fp
     - Lines ready to request, opcode and relaxed bit
   * - ``wt_fp_data_vec``
     - vector
     - wt to fp
     - Granted writes
   * - ``fp_all_wr_req_sent``, ``fp_all_rd_req_sent``
     - ``mkc_tag_event_t``
     - fp to wt, rt, cu
     - Request or resend picked
   * - ``fp_wt_data_sent``
     - ``mkc_data_sent_t``
     - fp to wt
     - Last flit sent, with double-bit flag
   * - ``fp_all_rx_req``, ``fp_all_rx_rsp``
     - ``mkc_rx_req_t``, ``mkc_rx_rsp_t``
     - fp to wt, rt
     - Decoded grants, completions and retries
   * - ``fp_rt_rx_dat``
     - ``mkc_rx_dat_t``
     - fp to rt
     - Read data flit
   * - ``wt_cu_fail``
     - ``mkc_fail_t``
     - wt to cu
     - Write failures, three ports
   * - ``*_cu_err``
     - ``mkc_err_event_t``
     - fe, wt, rt, fp to cu
     - Error and counted events
   * - ``wt_cu_ready``, ``rt_cu_ready``
     - ``mkc_idx_event_t``
     - wt, rt to cu
     - Tracker ready to issue, arms its timeout
   * - ``rt_cu_row_check``
     - ``mkc_idx_event_t``
     - rt to cu
     - Read buffer row under check, for the log's line address
   * - ``*_cu_stream_busy``, ``*_cu_wait_vec``
     - vectors
     - fe, wt, rt, oe to cu
     - Idle inputs, trackers watched for a timeout
   * - ``cu_all_stream_state``
     - ``mkc_stream_state_e``
     - cu to fe, rg
     - Stream states
   * - ``cu_oe_hold``
     - vector, registered
     - cu to oe
     - Stream has a failure not yet broadcast
   * - ``cu_all_abort``
     - ``mkc_abort_t``
     - cu to fe, oe, wt
     - Abort broadcast
   * - ``cu_wt_timeout``, ``cu_rt_timeout``
     - ``mkc_idx_event_t``
     - cu to wt, rt
     - Tracker timed out
   * - ``rg_cu_cmd``
     - ``mkc_reg_cmd_t``
     - rg to cu
     - Register commands

Commit pipeline
===============

The commit pick is the one loop the throughput depends on. For strict write A
followed by strict write B of one stream, both with OK completions:

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - Action
   * - t
     - A is a candidate and is picked. picked[A] is set at the clock edge and
       the response credit is reserved.
   * - t+1
     - ``oe_all_ack_q`` carries A. A retires: column A clears, its CAM entry
       leaves, its tag frees. B's row test sees A as picked, so B is picked.
   * - t+2
     - ``oe_all_ack_q`` carries B. The acknowledge of A is at the port (or
       already was in t+1).

One stream therefore commits a line every cycle. A failure seen in cycle t
holds the stream from t+1, so the last commit of the stream that can still
leave is the one picked in t. For an error completion at the port in cycle F,
t is F+1, and that commit is at the port in F+3 at the latest.

RAMs
====

Both buffers are 1R1W because each takes one row and gives one row per cycle.
A row is ``DATA_WIDTH`` data bits plus ``DATA_WIDTH/8`` check bits. There is
one row per tracker at 512 bits and two at 256 bits, addressed as tag times
rows per line plus row. The write buffer keeps the byte mask, poison and
stream of each line (77 bits) in a RAM of its own with one row per tag. All
tracker state is in flops. The wrapper tiles fakeregfile macros, each 64 bits
wide, side by side across the row and stacked in depth. Arrays of 4,096 bits
or less stay in flops inside the wrapper.

.. list-table::
   :header-rows: 1
   :widths: 20 22 18 40

   * - Buffer
     - Configuration
     - Rows x bits
     - ASAP7 macros
   * - Write buffer
     - default
     - 64 x 576
     - nine fakeregfile_64x64
   * - Write buffer
     - 256 bits, 64 trackers
     - 128 x 288
     - five fakeregfile_128x64, 32 bits unused
   * - Write buffer
     - 128 trackers
     - 128 x 576
     - nine fakeregfile_128x64
   * - Write buffer masks
     - 64 trackers
     - 64 x 77
     - two fakeregfile_64x64, 51 bits unused
   * - Write buffer masks
     - 128 trackers
     - 128 x 77
     - two fakeregfile_128x64, 51 bits unused
   * - Read buffer
     - default
     - 96 x 576
     - nine fakeregfile_128x64, 32 rows unused
   * - Read buffer
     - 256 bits, 96 trackers
     - 192 x 288
     - ten fakeregfile_128x64, 64 rows unused

The macro output arrives about 0.22 ns after the clock and is registered
before SECDED decode.

Area
====

The figures below come from one ``make synth`` run of the default
configuration, before placement. It was run before the fixes to the read line
status, the read buffer error count, the full log, the reserved mask bits and
the per-flit data credit, which have not been synthesized. Yosys keeps the
hierarchy of every module above about 1,000 NAND2 equivalents and flattens
smaller ones (FIFOs of a few entries, arbiters, the tracker line modules) into
their parent, where they are counted. Area is the sum of the cell footprints,
macros included.
The containment row is the exception. It comes from the unit's own cut
(``containment_default``) of the current unit. The whole-design row still
counts the old unit, which had 123,128 cells in that run.

.. list-table::
   :header-rows: 1
   :widths: 34 16 14 18 18

   * - Unit
     - Cells
     - Flops
     - Area (um2)
     - Macros
   * - Front end
     - 41,269
     - 6,269
     - 8,875
     - 13
   * - Ordering engine
     - 145,497
     - 23,211
     - 21,111
     - 0
   * - Write tracker
     - 42,935
     - 4,596
     - 5,458
     - 0
   * - Read tracker
     - 100,723
     - 13,985
     - 16,170
     - 9
   * - Fabric port
     - 59,706
     - 5,734
     - 7,529
     - 0
   * - Containment
     - 60,862
     - 6,499
     - 7,890
     - 0
   * - Registers
     - 6,021
     - 658
     - 748
     - 0
   * - Whole design
     - 519,312
     - 60,698
     - 72,990
     - 22

The largest blocks inside the units are these.

.. list-table::
   :header-rows: 1
   :widths: 46 18 16 20

   * - Block
     - Cells
     - Flops
     - Area (um2)
   * - Read fence, with the fence queue and relaxed FIFO
     - 58,482
     - 9,506
     - 8,183
   * - Read burst table
     - 53,450
     - 7,454
     - 7,362
   * - Hazard CAM
     - 31,538
     - 1,600
     - 4,534
   * - Write burst table
     - 25,988
     - 2,981
     - 3,442
   * - Fence queue
     - 23,879
     - 3,552
     - 3,268
   * - Return reorder, with the R queue
     - 21,875
     - 3,707
     - 2,973
   * - Age matrix
     - 21,316
     - 4,096
     - 3,188
   * - Read tag table
     - 19,407
     - 2,247
     - 2,398
   * - Read deadlines
     - 18,464
     - 1,855
     - 2,225
   * - Retry lists
     - 18,074
     - 2,560
     - 2,512
   * - Read request lane, with its ready-order queue
     - 17,845
     - 953
     - 2,001
   * - Write deadlines
     - 12,989
     - 1,243
     - 1,569
   * - Write buffer, with the macros and SECDED decode
     - 8,280
     - 1,276
     - 3,875

Most of the flops hold what the architecture asks for: the age matrix, the
hazard CAM, the line address and stream of every tracker, the tag table, the
write tracker lines, the deadlines, the read fence and both burst tables. The
mask, poison and stream of each write tag sit behind ``mkc_ram_1r1w`` in two
fakeregfile_64x64, since they are written once per line and read through one
port per cycle.

No single register array in flops is over 4,096 bits at the default
configuration. The arrays that reach the limit are listed below with the
reason they are not behind ``mkc_ram_1r1w``.

.. list-table::
   :header-rows: 1
   :widths: 30 14 56

   * - Array
     - Bits
     - Reason it is in flops
   * - Age matrix rows
     - 4,096
     - Every row is reduced in every cycle for the commit and abort picks.
   * - Line addresses of the read trackers
     - 4,032
     - Every entry is compared in every cycle by the hazard CAM.

At 128 trackers the age matrix grows to 16,384 bits and the read line
addresses to 5,376, and both stay in flops for the reasons above.

The fabric port and the containment unit were larger than their function
needed. The fabric port's ready order is now kept as a group number per tag
(see `Fabric port`_). The containment unit had a 64:1 or 96:1 line address
mux behind each of its eleven error sources. The records now share
one write and one read lookup, and the timeout scan reads its deadlines and
streams through AND-OR lookups as well. Of the remaining cells, the timeout
deadlines of the 160 trackers take 25,100, the line lookups of the log 9,700,
the stream lookups of the fabric port's records 2,700, the log FIFO 5,100 and
the log order about 100 (10 flops). The counters, holding registers and stream
hold take the rest.

Timing at 3.0 ns
================

The deep logic gets a stage of its own in every case.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Path
     - Treatment
   * - Commit pick
     - A masked reduce of each 64-bit row, then a 64-way pick, about 2 ns.
       The per-tracker hold bit is expanded from the stream hold vector ahead
       of the pick. The hold vector comes straight from a flop in containment,
       so no failure decode shares the cycle.
   * - Hazard CAM
     - Two 42-bit compares against up to 256 entries and against each other,
       then the tail match and predecessor encode, in one stage.
   * - R scheduler
     - Per-ID head and line-ready check over the read burst table, then a
       round-robin pick, with the buffer read in the next stage.
   * - SECDED after a RAM read
     - The macro output is registered, decoded and corrected in the next
       stage and registered again.
   * - Log line lookups
     - The pick of the requests ends in a registered index, and the 64:1 or
       96:1 AND-OR mux of 42 bits fills the next stage up to the holding
       register. The timeout scan reads its deadline the same way ahead of
       the compare.

Earlier runs of ``make synth`` missed by -0.293 ns on a chain through five
units, then by -0.134 ns and -0.128 ns on the path from a decoded fabric
completion through containment's same-cycle failure term into the ordering
engine, and then, with the failure hold taken from flops, by -0.180 ns from the
read tracker state through the fabric port's request pick into the first-send
arm of the read timeout deadlines. That arm is now taken one cycle late.

Budgets
=======

.. list-table::
   :header-rows: 1
   :widths: 34 14 52

   * - Figure
     - Target
     - How the design reaches it
   * - Strict writes, one stream, 8 slices, completion 30 to 60 cycles
     - 0.9 lines per cycle
     - A write tracker lives about 66 cycles (issue, the in-order completion
       of its window, acknowledge), so 64 trackers give about 0.97.
   * - The same with 10% of requests retried
     - 0.75 lines per cycle
     - With refusals within 4 cycles and grants 8 to 24 cycles after the
       retry, a tracker lives about 83 cycles, about 0.77.
   * - Reads, 16 IDs, latency 60 to 100 cycles
     - 0.9 lines per cycle
     - A read slot lives about 104 cycles, so 96 slots give about 0.92.
   * - Strict reads and writes in one stream at 14 GB/s each way
     - 0.66 lines per cycle each way
     - Fenced reads wait in the fence queue without a slot, so about 69 of
       96 read slots are busy. A strict burst stays about 61 cycles in the
       fence queue, and at about 0.28 bursts per cycle that keeps about 17 of
       its 32 entries busy.
   * - Failing completion to interrupt
     - 16 cycles
     - Completion at the port in cycle F, RX input register and decode with
       ``wt_cu_fail`` in F+1, event register in F+2, status flop in F+3 and
       ``irq`` flop, so ``irq`` is high in F+4. The log is off this path.

The margins are thin, so the tracker overhead outside the home's latency must
stay within 10 cycles for writes and for reads.

The write throughput tests print where the cycles of a write tag go, as seen at
the ports (``RESULT lifetime_*``). A line op starts at the later of its AW
handshake and the last acknowledge on its tag, and ends when the tag starts its
next line op. The averages below, in cycles, come from
``top_wr_throughput_retry_default`` (``make test``) before the fabric port and
containment rework.

.. list-table::
   :header-rows: 1
   :widths: 46 27 27

   * - Segment
     - Unretried writes
     - Retried writes
   * - Start to request
     - 5.7
     - 5.6
   * - Request to completion
     - 47.6
     - 67.2
   * - Completion to acknowledge
     - 29.1
     - 12.4
   * - Acknowledge to the next start on the tag
     - 0.0
     - 0.0

The unretried writes wait most of their 29.1 cycles between completion and
acknowledge for older retried writes of the stream. The bridge's own pipeline
takes about 4 cycles from start to request and 4 from completion to
acknowledge.

Layout
======

We lay out both blocks with the stock OpenROAD flow on the ASAP7 platform at
3,000 ps, timed at the slow (WC) and fast (BC) corners. One
``syn/config.mk`` and one ``syn/constraint.sdc`` serve every run, and the make
variable ``CUT`` picks the top module and its parameters. ``make synth`` takes
the bridge and the home, each whole at its default size, through synthesis and
timing before placement. ``make pnr`` runs each layout cut through floorplan,
placement, clock tree, routing and the final report, one after the other,
prints the figures of every cut, reports each home unit that has no cut as a
failed layout, and runs the gate-level checks on the small configuration of
each block.

The default bridge is 432,000 to 545,000 cells after synthesis. This machine
places and routes about 30,000 cells an hour and needs about 14 GB for 35,000,
so every layout is a reduced cut of about 40,000 cells or less, one unit at a
time. Buffers above 4,096 bits stay on the fakeregfile macros in every cut. The
home's cuts are described in *Mackerel home design*, section "Synthesis and
layout".

Cuts
----

``make pnr`` lays out the seven bridge cuts below. The cell counts come from
synthesis of each cut alone (``make -C syn cut_synth CUT=<cut>``), and
utilization is the core utilization of its floorplan.

.. list-table::
   :header-rows: 1
   :widths: 20 18 32 10 8 12

   * - Cut
     - Top
     - Parameters
     - Cells
     - Utilization
     - Layout result
   * - ``order_16x24x4``
     - ``mkc_order_engine``
     - 16 write and 24 read trackers, 4 streams
     - 36,185
     - 40%
     - yes
   * - ``frontend_small``
     - ``mkc_axi_frontend``
     - 256 bits, 8 and 8 trackers, 1 stream
     - 24,877
     - 40%
     - yes
   * - ``wr_tracker_32x8``
     - ``mkc_wr_tracker``
     - 32 write trackers, 8 streams
     - 18,385
     - 40%
     - yes
   * - ``rd_tracker_24x4``
     - ``mkc_rd_tracker``
     - 256 bits, 24 read trackers, 4 streams
     - 29,123
     - 40%
     - yes
   * - ``fabric_port_default``
     - ``mkc_fabric_port``
     - the default configuration
     - 33,347
     - 22%
     - no
   * - ``containment_mixed``
     - ``mkc_containment``
     - 32 write and 48 read trackers, 4 streams
     - 33,999
     - 30%
     - yes
   * - ``regs_default``
     - ``mkc_regs``
     - the default configuration
     - 5,899
     - 15%
     - yes

The ordering engine holds the deepest logic (the commit pick and the hazard
CAM), so it is laid out at the largest tracker and stream counts that fit. The
fence queue keeps its 32 entries at every size, which is why the engine does
not shrink in proportion. The front end is laid out at the small size because
it carries the write buffer macros. The registers fan their per-stream
settings out to every unit and the containment unit reads the stream and line
address of every tracker, so their cuts have more pins than a 40% core has
room for on its edge, and they get larger dies.

The fabric port carries the full-line data of every channel and the line
address of every read tracker, 10,137 pins in all. On one layer per edge, two
tracks apart, they need a perimeter of about 973 um, which is a 7% core. On so
sparse a core the receive registers sat late on the clock tree, and hold
repair of their input paths ran out of buffers. Its pins therefore go on two
layers per edge (M4 and M6 left and right, M5 and M7 top and bottom), one track
apart, on a 22% core, and its cells are placed at a density of 0.45 to keep
them off the pin edges.

The whole bridge at the small size (97,229 cells) is too large to lay out, so
``make pnr`` synthesizes it only, for the gate-level checks. No layout covers
the ordering engine at its default 64 write and 96 read trackers and 32
streams (126,000 to 143,000 cells). Until the fabric port cut has a result,
the paths of that unit are timed only before placement, by ``make synth`` of
the default design.

Repair settings
---------------

A few cuts change the flow's repair settings in ``syn/config.mk``. None of
them changes a port delay, a corner or a check.

- The front-end cut repairs hold to a margin of 20 ps, because with the repair
  aimed at zero slack its write buffer address paths into the fakeregfile
  macros missed hold at BC by 9 ps after routing.
- Hold repair may insert buffers up to 40% of the cut (the flow allows 20%) in
  the fabric port cut and the home's one-port egress cut, and up to 60% in the
  home's data buffer cut. Each registers wide data from its ports into flops
  or macros that sit late on the clock tree, and the ports' minimum delay
  counts from the ideal edge, so every such bit needs hold buffers.
- The fabric port's global route is kept after ten passes with its overflow,
  and detail routing, whose DRC count decides the result, has to clear it.
- The flow's metrics reports are skipped in the fabric port cut, where they
  took over 40 minutes per stage.

Port delays
-----------

Every port except ``clk`` has a minimum and a maximum delay to ``clk``. In a
unit cut the far side of a port is another unit of the same block, so these
budgets stand for the wiring between units, and the whole-block paths are
timed by ``make synth``.

.. list-table::
   :header-rows: 1
   :widths: 30 14 14 42

   * - Ports
     - Max (ps)
     - Min (ps)
     - Reason
   * - Data inputs
     - 600
     - 150
     - The driver's clock-to-q and wire take 20% of the cycle. The earliest
       arrival is one fast clock-to-q.
   * - ``rst_n``
     - 300
     - 150
     - Released synchronously by an outside synchronizer. The release must
       then cross the reset buffer tree within the cycle (recovery).
   * - Outputs
     - 600
     - 0
     - The receiver's setup and wire take 20% of the cycle, and it needs
       the data only through the edge.

Before placement the reset net has no buffer tree, so the ``make synth``
report leaves the paths from ``rst_n`` out. The layouts time them. There is
no other timing exception.


Results
-------

Cells count every standard cell and macro of the final layout except
fillers, decaps and tap cells, so they include the clock tree and the repair
buffers. Slack is taken on the routed, extracted design. The ordering engine
cut was laid out again on the current RTL; the other results are from the last
change to their units, which every later change left untouched.

.. list-table::
   :header-rows: 1
   :widths: 18 10 12 12 12 12 10 14

   * - Cut
     - Cells
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - DRC
     - Unrouted nets
   * - ``order_16x24x4``
     - 37,942
     - +0.441 ns
     - +0.073 ns
     - +1.485 ns
     - +0.037 ns
     - 0
     - 0
   * - ``frontend_small``
     - 28,753
     - +1.147 ns
     - +0.080 ns
     - +1.494 ns
     - +0.002 ns
     - 0
     - 0
   * - ``wr_tracker_32x8``
     - 19,023
     - +0.991 ns
     - +0.037 ns
     - +1.441 ns
     - +0.037 ns
     - 0
     - 0
   * - ``rd_tracker_24x4``
     - 32,573
     - +0.983 ns
     - +0.067 ns
     - +1.561 ns
     - +0.037 ns
     - 0
     - 0
   * - ``containment_mixed``
     - 39,841
     - +0.986 ns
     - +0.039 ns
     - +1.592 ns
     - +0.027 ns
     - 0
     - 0
   * - ``regs_default``
     - 8,138
     - +1.282 ns
     - +0.041 ns
     - +1.565 ns
     - +0.037 ns
     - 0
     - 0

The fabric port cut has no result. Five runs have been made:

- At 40% on one pin layer per edge its pins did not fit on the die edge.
- At 7% on one pin layer per edge the hold repair of clock tree synthesis
  stopped at the buffer limit after 10,344 buffers, with the input paths of
  the receive data registers still 0.265 ns short of hold.
- At 25% with two pin layers per edge and a density of 0.60, hold was met
  after the clock tree (+0.008 ns at BC with 7,202 buffers), and global routing
  failed with 8,322 overflows after 30 passes, near the pins of the read line
  addresses.
- At 22% with a density of 0.45, hold repair stopped at the flow's own buffer
  allowance with 9,142 buffers and 0.079 ns left.
- The same placement with the larger allowance met hold after the clock tree
  (+0.017 ns with 11,111 buffers). Its global route was killed when the
  machine ran out of memory with other layouts running, and it has not been
  run again.

The ordering engine cut meets 3,000 ps at both corners. Its worst setup path
at WC runs from the ``cu_oe_hold`` input into the strict burst registers of
the read fence. Detail routing of the larger cuts took 40 to 100 minutes on
four threads and peaked at 8 to 14 GB, so two layouts at once do not fit in
24 GB.
