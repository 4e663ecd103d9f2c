=====================
Mackerel home design
=====================

The home is eight units around two RAMs, the snoop filter and the data buffer.
The ingress takes every message the ports deliver, owns the tracker pools and
feeds the request pipeline one request per cycle. The pipeline serializes each
line through its hazard CAM, looks the line up in the snoop filter and loads
the tracker with the result. The trackers run one state machine per
transaction. The snoop unit sends the snoops and collects their responses,
the memory port runs AXI, the data buffer holds every line in flight, and the
egress formats what goes out. The registers unit gives software its view and
raises the interrupts. What is seen at the ports is specified in *Mackerel
home interface*, and this document covers how the design meets it.

::

      rx                                                                  tx
   ports --> mkc_hn_ingress --> mkc_hn_pipeline --> mkc_hn_tracker --> mkc_hn_egress --> ports
               |      ^            |     |            ^   |   ^          ^   ^
               |      +-- free ----+-----|------------+   |   |          |   |
               |                         +--> mkc_hn_snoop -------------+   |
               v                                          v   |              |
           mkc_hn_data <------------------------ mkc_hn_memory <--> AXI      |
               +-------------------------- reads ----------------------------+

   APB <--> mkc_hn_regs <-- error events of every unit

Units
=====

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Unit
     - Module
     - Holds
   * - Ingress
     - ``mkc_hn_ingress``
     - RX registers and queues, credit return, the tag tables, the home and
       bridge write pools with the refusal lists and reserves, the request
       pick, the link reset sequence
   * - Request pipeline
     - ``mkc_hn_pipeline``
     - The hazard CAM with its wait chains and way records, the four snoop
       filter banks with their write queues, the victim pointers, the
       eviction pool, the filter clear after reset
   * - Trackers
     - ``mkc_hn_tracker``
     - One state machine per home, bridge write and eviction tracker, the
       memory command pick, the filter update pick, the timeout deadlines
   * - Snoop unit
     - ``mkc_hn_snoop``
     - A snoop queue per CPU port, pending response bits per tracker and
       agent, snoop data expectations
   * - Data buffer
     - ``mkc_hn_data``
     - The line RAM with SECDED, masks and poison, the write and read ports,
       the partial merge
   * - Memory port
     - ``mkc_hn_memory``
     - The AXI4 master, the command queue, W data reads, R and B mapping
   * - Egress
     - ``mkc_hn_egress``
     - TX credit counters, a pick per port and channel, message formatting,
       the R bypass
   * - Registers
     - ``mkc_hn_regs``
     - The APB4 slave, timeouts, holding registers, the error log, counters,
       interrupt status and mask

The units are split further into the sub-units below, each one module in
``rtl/home/`` (the RAM wrapper in ``rtl/common/``) with ports private to its
parent.

.. list-table::
   :header-rows: 1
   :widths: 26 18 56

   * - Module
     - Parent
     - Contents
   * - ``mkc_hn_tag_table``
     - Ingress
     - One per port, tag to tracker index
   * - ``mkc_hn_refusal_list``
     - Ingress
     - Free vectors, refusal order, reserves and grant order of one pool
   * - ``mkc_hn_hazard_cam``
     - Pipeline
     - Searches over every entry, the release pick and the way masks
   * - ``mkc_hn_hazard_entry``
     - Hazard CAM
     - Line, chain and way record of one tracker
   * - ``mkc_hn_sf_bank``
     - Pipeline
     - One bank, its way columns and its write queue
   * - ``mkc_hn_sf_queue``
     - Pipeline
     - A bank's update writes and their forwarding into lookups
   * - ``mkc_hn_home_tracker``, ``mkc_hn_write_tracker``, ``mkc_hn_evict_tracker``
     - Trackers
     - One state machine, generated per index
   * - ``mkc_hn_deadlines``
     - Trackers
     - The timeout wheel over every tracker and phase
   * - ``mkc_hn_log``
     - Registers
     - Event intake, holding registers, the error log FIFO, registered event
       counts
   * - ``mkc_hn_log_complete``
     - Registers
     - The tracker lookup of one event source that can name a tracker
   * - ``mkc_ram_1rw``
     - ``rtl/common``
     - One-port RAM wrapper over the ASAP7 fakeram macros, for the filter
       banks

Conventions
===========

A tracker is named by its identity (``mkc_hn_tracker_t``), kind in bits [8:7]
and index in bits [6:0]. It is the ID of its memory bursts and the tracker
field of its snoops, so every response indexes its tracker and nothing
searches. Per-tracker vectors and arrays between units run over every tracker
in one flat order: home trackers first, then bridge write trackers, then
eviction trackers (``mkc_hn_flat`` in the package). The default is 132
trackers.

Ports are numbered as in the error log. CPU port p is port p and owns presence
bit p, the I/O port is 8, the memory port is 9 and 15 means none. Per-port
arrays inside the home hold the CPU ports first and the I/O port last, at
index ``NUM_CPU_PORTS``.

Every inter-unit event is a one-cycle pulse whose record carries its own valid
bit. A port named ``_q`` is driven straight from a flop, and a port without the
suffix is combinational from flops of the sending unit. Every unit has its
error events as an array of ``mkc_hn_err_event_t`` into the registers unit, one
element per source that can fire in the same cycle.

Request pipeline
================

Stages
------

One request enters per cycle. The ingress presents its pick in
``in_pl_request_q`` with the tracker already taken, and the pipeline takes it
when ``pl_in_ready_q`` is high. A released waiter has priority, so the pipeline
lowers ``pl_in_ready_q`` one cycle ahead of the slot it gives the waiter.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Stage
     - Work, ending in a register
   * - Hazard
     - The line is compared with every valid CAM entry. The request's own
       entry is written at the end of the cycle, so a request on the same
       line one cycle later sees it. On a match the request becomes the tail
       of the line's chain and waits. Otherwise it holds the line and issues
       the read of its set to its bank. ``pl_tk_alloc`` goes to the trackers
       for every new request, with ``waiting`` set on a match.
   * - Read
     - The bank's way columns are read. The macro output is registered before
       anything looks at it.
   * - Correct
     - Each way's entry is decoded (SECDED over the stored bits). Queued writes
       to the same set are merged over the corrected ways.
   * - Compare
     - The tags of the valid ways are compared with the line. In parallel the
       lowest invalid way with no hold, the victim and the candidate after it
       are found.
   * - Decide
     - The way is chosen, the hold is set, an eviction tracker is taken for a
       victim, and ``pl_tk_load`` and ``pl_sn_snoop`` go out in the same cycle.
       Corrected ways are queued for write back.

Read-no-snoop and write-no-snoop go through every stage. They record the hit
way in their CAM entry and use nothing else from the lookup. A request whose
load cannot go out because a snoop queue is short of room (``sn_pl_ready_q``
low) holds the decide stage, and the stages behind it hold with it.

While the I/O link is down (``in_all_link_down``) a bridge request that
reaches decide is dropped there. It sends no load and no snoop, takes no way
or victim and never holds the decide stage. Its tracker has already been
abandoned and frees without a lookup, which also clears any copy of the
request left in the stages.

Hazard CAM and wait chains
--------------------------

The CAM has one entry per tracker of every kind (132 entries of 42 line bits
at the default sizes). Each entry holds the line, whether it holds the line or
waits, whether it is the tail, the flat index of its predecessor, the way record
(valid and way) and the opcode and port that the decide stage needs when the
entry re-enters. ``pl_all_line_q`` exports the line of every entry, so other
units take a tracker's line from it instead of keeping their own copy.

When a tracker frees (``tk_all_free``) its entry is cleared and its successor,
if any, is marked released. A round-robin release pick sends one released
waiter per cycle back into the hazard stage, where it finds no other holder and
goes on to the lookup. The pick is round robin because requests of a full set
that give up release each other at a high rate, and a lowest-index pick could
starve the pending entry whose progress frees their way. A waiter that the trackers free before it
leads its chain (the link reset abandons waiting bridge transactions) is
unlinked, with its predecessor taking its successor. The trackers free at most
one waiting entry per cycle to keep the unlink to one CAM search on the
predecessor field.

A request that finds no way and no victim, or a victim but no free eviction
tracker, gives the line to its successor and goes to the tail of the chain.
Its entry is made a waiter in the decide cycle, so the line never has a
transaction outside its chain, and it is released like any other waiter. The
tail is found among the entries that the decide item's line match already
marks, with no second line compare of the whole CAM. A waiting tail unlinked
in that cycle hands the tail to its predecessor first, and a new request
joining the line in that cycle goes behind the request that gave up. With no
successor the request keeps the line and re-enters when any tracker frees or
any filter write is taken, because only those events can make a way qualify.

Each entry is its own module (``mkc_hn_hazard_entry``) with its three line
compares, its predecessor's free bit, its chain and way record updates and its
match flops. The CAM module keeps what spans the entries: the index and field
of the matching tail, the unlinked waiter and the picked entry, each an AND-OR
over a one-hot vector, and the way masks of the compare stage. We keep the
entries apart because ABC took over 40 minutes to map the whole CAM as one
module, while the whole pipeline now synthesizes in about 15 minutes.

Ways, holds and victims
-----------------------

A hold is set on a way at decide and cleared by the holder's own filter write
(``tk_pl_sf_write_q``). Holds are kept per set in the bank queue's forwarding
logic and per tracker in the CAM way record, so the compare stage sees every
hold on its set.

The way record differs from the hold. It is set at decide for the way the
line occupies (a hit, or the new entry) and kept until the entry's tracker
frees. It moves to the successor when the line is handed on. A freeing write
(the last holder removed, or a bridge write's invalidation) clears it. Every
waiter keeps a copy, which each lookup of the line overwrites. A freeing write
compares its line with every entry and clears the record of all entries on
it, because a waiter can come to lead its chain without a lookup of its own
when the waiters ahead of it are abandoned. Copies held by waiters are left
out of the victim test, because the entry ahead of them carries the record.

A request whose tracker frees before its decide (the link reset abandons
bridge requests) has no record to hand on, so its released successor would
lead the chain with none until its own lookup. The request's item therefore
stays in the stages as an orphan. Its line still counts as in flight, and its
decide loads nothing, takes no way and sends no snoop, but writes the way its
line was found in (or no record for a miss) into every entry on the line, as a
decide does. From then on the successor's own record covers the line, whether
it is pending re-entry or already back in the stages. The line of an orphan
with no waiter is kept from being a victim for the few cycles until that
decide, which costs at most a give-up. An entry that frees is taken out of the
line match of the items in compare and decide, so its tracker, given out again
for another line, does not pick up the record.

The victim candidate of a set is a valid way that:

* has no hold,
* has no CAM entry whose way record names it (an entry of the same set is
  found by comparing set bits, 132 compares of at most 11 bits),
* is not the line of a request in the hazard, read or correct stage (three
  full line compares per way), and
* is not the line of the request in the hazard stage in the decide cycle.

Two more kinds of way are neither free nor a victim for the item in compare:
the ways the item ahead in decide takes in this cycle, whose holds are not set
yet, and the ways a tracker wrote after the item's merge, whose holds have
dropped while the merged entry is stale. The pipeline model of *Home protocol
models* finds a broken filter or victim rule without either of them, and
without the in-flight line test, the decide-cycle test or the wait of the queue
head below.

Together these tests find exactly the ways whose line has no transaction,
entries written in the same cycle counted, without comparing every way's line
against the whole CAM. Among the candidates the pick starts at
the set's victim pointer, which advances past each victim. A victim taken in
decide moves the pointer that the items behind it in the correct and compare
stages have read. The pointer is an
approximation of least recently allocated, which *Mackerel home interface*,
section "Ways and victims", allows. The pointers are held in flops
(``SF_SETS`` x ``SF_WAY_W`` bits).

The last test is made in decide, because a request entering the hazard stage
in that cycle was not in flight when the item was in compare. The compare
stage therefore also finds the candidate after the victim in pointer order,
and decide compares only the hazard stage line with the victim line. On a
match decide takes that next candidate, which cannot be on the same line
because a line occupies at most one way of its set. With no next candidate
the request gives up as it does with no victim.

The eviction tracker's CAM entry is written with the victim line in the decide
cycle, so a later request for the victim waits on it. The requester's load
names the eviction tracker, and the requester sends nothing for its own
transaction until that tracker has written the victim way invalid.

Snoop filter banks
------------------

The filter is four banks by the two low set bits. Each bank has one one-port
RAM column per way, ``SF_SETS``/4 deep and 50 bits wide at the default (the
stored tag, eight presence bits, the unique and valid bits, and eight check
bits from the shared SECDED code over the entry padded to 64 bits). A lookup
reads every column of its bank, and a write touches the one column of its way.
The ASAP7 fakeram has no write mask, so a column per way is what lets a write
change one way without reading the set first.

In a cycle each bank does one read or one write. The lookup in the hazard
stage has the bank unless the bank's queue is full. Update writes wait in the
bank's queue (``SF_QUEUE_DEPTH``, 12 entries) and the head is written in every
cycle in which the bank has no lookup. A full queue takes the bank from the
lookup, which then holds in the hazard stage and lowers ``pl_in_ready_q``,
until the head is written. A lookup merges every queued write to its set over
its corrected ways, so a way that was just allocated is never seen as invalid
and free. The head is not written while a lookup of its set is in the read or
correct stage, because that lookup's RAM output predates the write and its
merge would no longer find the write in the queue. Writes to one way of one set are kept in order in the queue and the
younger one wins the merge.

With random sets, a request per cycle reads one bank and queues at most one
write, so each bank sees half an access per cycle on average and its queue
drains in the cycles it has no lookup. The average hides runs of lookups to
one bank, during which its queue cannot drain while the writes of earlier
lookups to it keep arriving. With four entries such a run filled a queue and
held a lookup about once in 2,000 requests, so the queues have twelve. Over 40
seeds of the throughput test no lookup waited and no queue held more than
seven writes.

After reset the pipeline writes every way invalid, one set per bank per cycle,
and raises ``pl_in_init_done_q`` when it is done. The ingress hands out no
credit before that, so the first credit comes about ``SF_SETS``/4 cycles after
reset (256 at the default), inside the bound in *Mackerel home interface*,
section "Main reset".

Corrections
-----------

A single-bit error in a way that no queued write covers is corrected in the
correct stage, and the corrected entry is queued for write back. A double-bit
error makes the way read as invalid and is logged as ``ERR_SF_DED`` with its
set and way. The bad way is not written back, because its line may belong to a
transaction. It is overwritten when a request allocates it. Both are reported
once per lookup that reads the bad way.

Trackers
========

The tracker unit holds every state machine, generated per index, with its
small record: opcode, requester port and tag, the loaded way and entry, the
eviction tracker it waits on, beats sent and flags for data in, dirty old line
and acknowledge received. Events reach a tracker as records that name it, at
most one of each kind per cycle (``pl_tk_alloc``, ``pl_tk_load``,
``in_tk_ack``, ``sn_tk_done``, ``dt_all_written``, ``mem_tk_read_done``,
``mem_tk_write_done``), and the egress's sent pulses are vectors. Three picks
run over the trackers and end in registers: a memory command per cycle into
``tk_mem_command_q``, a filter update per cycle into ``tk_pl_sf_write_q``, and
one error event per source.

The new presence of a filter update is worked out by the tracker from the
loaded entry, the requester and the snoop result (``kept`` holds the agents
that answered S). The update is made at the point where the flow of
*Mackerel home interface*, section "Flows", fixes the new presence.

Home tracker
------------

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - State
     - Leaves when
   * - ``HOME_WAIT_LINE``
     - The line is released to it. It goes to ``HOME_LOOKUP``.
   * - ``HOME_LOOKUP``
     - The load arrives. A victim sends it to ``HOME_WAIT_EVICT``. A
       WriteBack from a holder asks for the grant and goes to
       ``HOME_WAIT_DATA``. A request with snoops goes to ``HOME_SNOOP``, one
       that reads memory to ``HOME_READ``, and the rest to ``HOME_SEND``.
   * - ``HOME_WAIT_EVICT``
     - Its eviction tracker has written the victim way invalid. It goes on as
       from ``HOME_LOOKUP`` with a miss.
   * - ``HOME_SNOOP``
     - ``sn_tk_done`` arrives. ReadShared from a unique owner with dirty data
       sends the data and writes it to memory. Without data it reads memory.
       A ReadUnique whose other holders are all in S issued its read when it
       entered this state.
   * - ``HOME_READ``
     - The R burst is done. Flits may already have gone out from the bypass.
   * - ``HOME_SEND``
     - The last flit or the completion has gone out.
   * - ``HOME_WAIT_DATA``
     - The last WriteBack data flit is in. It goes to ``HOME_WRITE``.
   * - ``HOME_WRITE``
     - B arrives. A WriteBack then sends its completion.
   * - ``HOME_WAIT_ACK``
     - The acknowledge arrives, and the memory write of a ReadShared from an
       owner is done. The tracker frees.
   * - ``HOME_UPDATE``
     - The filter write is taken. The state is entered only while the pick
       has not yet taken the write, so most flows pass through it in a cycle.
   * - ``HOME_DRAIN``
     - Every missing response after a timeout has arrived. The tracker frees.

Bridge reads use the same machine. A read-snapshot with a unique owner sends
SnpOnce and forwards dirty snoop data to the bridge without a memory write.

Bridge write tracker
--------------------

The grant is asked for in the cycle of ``pl_tk_alloc``, whether the line is
free or not. Data flits may arrive in any later state before the completion.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - State
     - Leaves when
   * - ``IOW_WAIT_LINE``
     - The line is released to it.
   * - ``IOW_LOOKUP``
     - The load arrives. Write-full and write-partial with holders go to
       ``IOW_SNOOP``, the rest to ``IOW_WAIT_DATA``.
   * - ``IOW_SNOOP``
     - ``sn_tk_done`` arrives, with the owner's dirty data in the old line.
       The entry is written invalid.
   * - ``IOW_WAIT_DATA``
     - Every data flit is in. The completion is asked for.
   * - ``IOW_WAIT_ACK``
     - The acknowledge arrives. It starts the memory write of
       *Mackerel home interface*, section "Bridge writes", or frees the
       tracker when nothing is written.
   * - ``IOW_WRITE``
     - B arrives. The tracker frees and the line goes to the next waiter.
   * - ``IOW_DRAIN``
     - As for the home tracker.

Eviction tracker
----------------

An eviction tracker starts in ``EVICT_SNOOP`` from the load record that names
it, with its snoops already queued. After ``sn_tk_done`` it writes dirty
snoop data to memory (``EVICT_WRITE``) and writes the victim way invalid
(``EVICT_UPDATE``), in either order. The requester is released by the
invalidation, and the tracker frees at B or, with nothing to write, at the
invalidation.

Timeouts and link reset
-----------------------

The deadlines sub-unit visits one tracker per cycle, so a tracker is looked at
every 132 cycles at the default. When a phase opens, the tracker stores its
deadline tick, taken from the phase register in that cycle. The phase times
out when a visit finds it open past its deadline, which meets the window in
*Mackerel home interface*, section "Timeouts". A timeout sends the
requester's non-data error where the flow still owes an answer, reports the
event and moves the tracker to its drain state.

The link reset is seen through two ingress outputs. ``in_all_link_down`` is
high from the cycle after the first cycle of the link reset until the I/O port
hands out its credits again. ``in_tk_link_abort`` rises once the ingress has
applied every acknowledge that arrived before the link reset. Every bridge
tracker follows the link reset table of *Mackerel home interface*, section
"Link reset of the I/O port":

* A bridge read, and a bridge write that has no completion out, is abandoned
  as soon as the link is down, because no acknowledge can change its outcome.
  A tracker still waiting for its lookup frees at once, since the pipeline
  drops the lookup.
* A bridge write whose completion is out is abandoned at
  ``in_tk_link_abort`` unless its acknowledge has been applied by then.

A tracker that is abandoned withdraws its grant, completion and data wants in
the next cycle. ``tk_in_link_clean`` is high while no bridge tracker is busy.

Snoop unit
==========

``pl_sn_snoop`` arrives with the load. The unit pushes one entry (kind,
tracker and line) into the queue of every target port and sets the pending
bit of the tracker for each target. The queue heads go to the egress as
``sn_eg_snoop_q``, so a snoop is at the port two cycles after decide.
``sn_pl_ready_q`` is high while every queue has room for a snoop besides any
already on its way, which holds the decide stage only when an agent returns
credits slowly.

A snoop response clears its pending bit. A response with data from the owner
of an exclusive snoop sets the tracker's expectation (``sn_in_expect_q``),
which tells the ingress that snoop data from that port is now wanted. A
response with data from any other agent is logged and counts as a response
without data, but its pending bit stays set and its drop bit
(``sn_in_drop_q``) tells the ingress to drop that agent's flits for the
tracker without a record. The ingress reports the last dropped flit
(``in_sn_dropped``), which clears both bits. Snoop data that neither asks for
is dropped in the ingress and logged. When every pending bit of a
tracker is clear and any expected data is in (``dt_all_written``), the unit
sends ``sn_tk_done`` with the dirty flag and the agents that kept S, one
tracker per cycle. The round-robin pick over the trackers is registered, so
``sn_tk_done`` leaves a flop two cycles after the last response or data row.

A pending bit stays set until the agent's snoop data is written or dropped, so
``sn_tk_pending_q`` names every agent whose response or data is missing. A
response that names no open snoop to its agent, a SnpUnique response with
shared set and a response with data from an agent that is not the unique owner
are each reported as ``ERR_PROTOCOL`` of the agent's port. The unit has one
error output per CPU port, because every port can answer in the same cycle.
The link reset needs nothing here, because snoops sent for the bridge's
transactions are completed and their data is dropped by the trackers.

Data buffer
===========

Layout
------

Every tracker owns fixed rows. A bridge write tracker has two lines, new and
old, and every home and eviction tracker one line. A line is one row at 512
bits and two rows at 256 bits.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Lines
     - Count at default
     - Used for
   * - Bridge write new lines
     - 64
     - Flit data, mask and poison
   * - Bridge write old lines
     - 64
     - Dirty data from a snoop
   * - Home tracker lines
     - 64
     - Memory read data, snoop data, WriteBack data
   * - Eviction tracker lines
     - 4
     - Dirty data of a victim

A row holds the data in 64-bit chunks, each with eight SECDED check bits, the
byte mask under a code word of its own, and the poison bits stored twice. A
flipped poison copy can only add poison, never remove it, because the two
copies are ORed on read. At 512 bits a row is 664 bits (512 data, 64 check,
64 mask, 8 mask check and 16 poison), so the 196 rows at the default take 22
``fakeregfile_128x64`` macros through ``mkc_ram_1r1w``.

Ports
-----

The RAM is 1R1W, so the unit takes one row write and one row read per cycle.
A memory R beat (``mem_all_r_q``) always has the write port, because the
memory port holds ``mem_rready`` high and has nowhere to keep a beat. The
ingress's write waits (``dt_in_write_ready`` low) in that cycle, and its data
stays in the RX queue that its credits bound. ``dt_all_written`` goes out in
the cycle of every port data write, so the trackers and the snoop unit learn
of the data in the cycle it is written.

The read port is shared by the egress and the memory port, round robin, with
a ready to each. A read takes the RAM cycle and a decode cycle and returns
``dt_*_response_q`` two cycles after it is accepted, in request order per
requester. A double-bit error sets the chunk's poison on the way out and a
single-bit error is corrected. Both are reported once per row read, in the
cycle of its response, and chunks with no masked byte of a partial write are
not checked. A mask that cannot be corrected gives no chunk boundaries, so the
whole row is then checked and poisoned.

A merge read takes two read slots, the new row and then the old row, and
returns new bytes over old with a full mask three cycles after it is accepted.
The new row goes first so that its mask is known when the old row is decoded,
and only old chunks that keep a byte are checked. The two rows report their
errors in consecutive cycles. A chunk is poisoned when it takes a byte from a
poisoned chunk of either line. The response registers hold the new row during
the second slot, which is free of other responses because a merge leaves the
next read slot empty.

R bypass
--------

A memory R beat for a tracker that is sending read data can go straight to the
egress in the cycle it is written into the buffer. The tracker marks this
with ``data_bypass`` in its want record, and the egress takes the beat if the
port's data channel has a credit and no other flit. A beat not taken then is
sent from the buffer later. SECDED encoding of the beat is off this path.

Memory port
===========

Commands from ``tk_mem_command_q`` enter a read queue or a write queue of
eight, each bypassed when empty, so a read goes to AR in the next cycle. A
write goes to AW once there is room to remember its row reads, and those reads
go to the data buffer in AW order. W follows from the read responses, with
WSTRB from the mask for a partial write and all ones otherwise (a merge
included), and WUSER from the poison, cleared for a chunk with no strobed byte.
Row reads are issued only against free W slots (the W register and three
entries behind it), so a response always finds room. W may be presented while
its AW waits for ``mem_awready``, because a slave may wait for W before it
takes AW. The address is the line address shifted left by 6, the length 0 at
512 bits and 1 at 256 bits, INCR.

``mem_rready`` and ``mem_bready`` are low in reset and high from cycle 1. R
beats are registered into ``mem_all_r_q`` with their ID, beat and status, and
the last beat gives ``mem_tk_read_done`` in the same cycle, with the worst
status of the burst. At 256 bits the first beat's status and a beat bit are
kept per tracker, because bursts of different IDs interleave. B gives
``mem_tk_write_done``. The port keeps a read and a write busy bit per tracker,
set when AR or AW is taken and cleared by the last R beat or the B. A response
whose ID has no burst outstanding is dropped and logged as ``ERR_PROTOCOL``
with port 9, on one event port for R and one for B.

Ingress
=======

Each port has an RX register per channel and a queue behind it as deep as the
credits it hands out (8, and 12 for a request lane, which also holds resends),
which is bypassed when empty. Credits go out only after
``pl_in_init_done_q``, and for the I/O port also only while
``io_link_rst_n`` is high and the port is clean.

The queue is a head register with a ring in ``mkc_ram_1r1w`` behind it. The
RAM is read in every cycle at the entry that will be oldest in the next cycle,
so the head reloads from the RAM output without a wait. An entry written in the
cycle it is read comes out stale, so a register keeps a copy of it for one
cycle. At the default sizes only the data rings (7 x 604 bits per port) are
over the wrapper's 4,096-bit threshold, and each takes ten
``fakeregfile_64x64`` macros. The other rings are flops.

Tag tables are indexed by tag and hold a tracker index. An entry is live when
that tracker is busy and its own record of port and tag names the entry, so a
tracker that frees needs no table write. Responses and data flits look up
their tag at the port and carry the tracker index with them.

Every message gets its verdict a fixed number of cycles after it is at the
port, whatever is queued ahead of it. Requests, responses and bridge data are
judged in the next cycle. CPU data waits ``SNOOP_SETTLE`` (2) cycles, so that
a snoop response at the port no later than its data has set the expectation.
A verdict register per channel holds the message for that cycle, and each
queue keeps the verdicts in a ring beside its entries. Verdicts come in
arrival order, so the oldest one belongs to the head, and a fresh head takes
the verdict of its own cycle. The head only carries out its verdict. It
forwards or writes a good message and drops any other, which returns the
credit.

A verdict uses the state of its cycle and what is queued ahead of it on the
channel:

* A new request is dropped when its tag is live and unanswered
  (``tk_in_answered_q``), refused and not yet resent, or held by a new request
  of the port that is still queued, which a tag vector per port records. A
  bridge read and write on one tag in the same cycle keep the write. A resend
  is dropped when every grant outstanding is already matched by a resend
  queued ahead of it. A live, answered tag with an acknowledge outstanding
  (``tk_in_ack_expected_q``) passes, and the request waits at the head for
  that acknowledge on the tracker its verdict named.
* An acknowledge passes when the tracker of its tag expects one and no
  earlier acknowledge for that tracker is queued (a bit per tracker) or in
  ``in_tk_ack``. The good acknowledges of all ports share one pick per cycle.
* A snoop response goes to the snoop unit in its verdict cycle, ahead of any
  acknowledge queued before it, and its queue entry only returns the credit.
* A data flit passes when its tracker wants it (``tk_in_data_expected_q`` or
  ``sn_in_expect_q``), its beat follows the port's line, and no whole line for
  that tracker has passed that the flags do not show yet. A bit per tracker
  covers a line from its verdict to the cycle after its write. Snoop data
  marked in ``sn_in_drop_q`` is dropped without a record, and
  ``in_sn_dropped`` goes out at the verdict of the last flit.

An event goes to the registers in the cycle after its verdict, so an
unexpected message reaches them two cycles after it is at the port (three for
CPU data), and a poisoned line two or three cycles after its last flit. The
ingress passes on the record of the first unexpected message of the cycle
(request lanes, then responses, then data) with a bit per channel
(``in_rg_unexpected_q``), and the record of the first poisoned line with a
bit per port (``in_rg_poisoned_q``). The data buffer takes one write per
cycle for all ports and turns writes away while a memory R beat has its port,
which delays only the writes and the credits.

The refusal list of each pool keeps the refused requests in refusal order,
the free trackers and, for the home pool, one reserve per port. It follows
*Mackerel home interface*, section "Retry and credit grant", and passes
retries and credit grants to the egress as ``in_eg_retry_q`` and
``in_eg_credit_grant_q``.

Every home-pool refusal that waits gets a refusal number from a counter, and
each port keeps the numbers of its waiting refusals in a queue with one place
per tag, so the queue cannot overflow. A freed shared tracker goes to the port
whose oldest waiting number is lowest. When that port's reserve takes its
oldest refusal in the same cycle, the port's second number is compared
instead, so a refusal served by a reserve never holds up the others. One shared
tracker is given out per cycle. A reserve that frees while shared trackers
freed earlier are still in the pool waits until as many have been given out,
which keeps the order of the specification when several trackers free
together. Numbers are compared by their difference, and a new refusal waits
at the head of its lane while the waiting numbers would span half the number
space. The request pick takes one head per cycle among the
ports, round robin, and takes its tracker in the same cycle.

The even and odd places of a port's number queue are two ``mkc_ram_1r1w`` of
128 numbers. Both are read in every cycle at the first and second places of
the next cycle, because a reserve and a shared tracker can take the two oldest
refusals of a port in one cycle. A number written in the cycle it is read is
the one given out in the cycle before, so it is taken from the counter. At the
default sizes each RAM holds 1,664 bits and is built from flops.

On a link reset the ingress raises ``in_all_link_down``, applies the
acknowledges already in its queue, drops the port's refusals, reserves and
waiting requests, raises ``in_tk_link_abort`` and holds the port's credits
until ``tk_in_link_clean`` and ``io_link_rst_n`` are both high and no bridge
request is left in the pipeline slot. A request it gave to the pipeline in the
first cycle of the link reset is abandoned with the others.

The I/O port's credit counters are held at zero while the link is not up.
They are loaded with the initial 8 credits in the cycle the link comes up,
and this load takes precedence over the clear, which is still asserted in
that cycle.

Egress
======

For each port and channel the egress picks among what may go out, formats
the message and loads it into the channel's TX register, which drives the port
in the next cycle. The sources are:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Channel
     - Sources
   * - Request
     - Snoop queue head (CPU ports), data-buffer grants from the want records,
       credit grants from the ingress
   * - Response
     - Completions from the want records, retries from the ingress
   * - Data
     - R bypass, then want records through one data buffer read per cycle

Each request and response channel has a round-robin pick over the want
records of its port and a second one over its sources. The pick, the tag mux
and the formatting fit in one cycle from the want flops, so we register the
pick only once, in the TX register. Every pick needs a credit of its port and
channel. The credit counters of the I/O port are cleared while
``io_link_rst_n`` is low, and its valid outputs are gated with it. The sent
pulses (``eg_tk_grant_sent``, ``eg_tk_completion_sent``, ``eg_tk_data_sent``)
are asserted in the pick cycle.

A pick runs only over the trackers that can send on its port. Only home
trackers send data, a write tracker answers the I/O port alone, and an
eviction tracker sends nothing. The picks of a CPU port and the data pick
therefore cover the home trackers, and those of the I/O port also cover the
write trackers. The checker asserts these properties of the want records.

The data channel is shared by all ports through the data buffer's one read
port:

* A round robin over the home trackers with a data want picks one flit per
  cycle, takes the data credit of its port and holds the pick in a register
  until the buffer accepts the read. The flit header waits in a four-entry
  queue in read order and meets its row when ``dt_eg_response_q`` returns it.
* A flit with a non-data error reads nothing, because its row may never have
  been written. It leaves from the pick register in a cycle in which its port
  has no buffer response.
* An R beat for a tracker that wants the bypass goes to its port's TX
  register in the cycle it is at ``mem_all_r_q``, when the port has a credit
  and neither of the above needs the register.

While any tracker of a port wants the bypass, the buffer pick leaves the
port's last data credit to it. The pick then never waits for the tracker
lookup of the R beat in its own cycle, because the lookup and the round robin
together do not fit in one cycle at 3.0 ns.

A buffer response or a waiting non-data flit for the I/O port that a link
reset overtakes is marked and dropped, so nothing reaches the bridge without a
credit it handed out after the link reset.

The I/O port counts the credits the bridge hands out after its reset at once,
but picks nothing while ``in_all_link_down`` is high. Until the port's credits
go out again every bridge transaction in the home is one that existed at the
link reset, and the trackers withdraw their wants only a cycle or more after
the link reset begins. Blocking the port for that whole time keeps every grant,
completion, data flit and R bypass of an abandoned transaction away from the
bridge, and it holds back nothing the bridge is owed, because no new
transaction can start before the credits.

Registers and errors
====================

The registers unit follows the map of *Mackerel home interface*, section
"Registers", with offsets in the package. The timeouts go to the trackers as
``rg_tk_snoop_timeout``, ``rg_tk_mem_timeout`` and ``rg_tk_req_timeout``.

Error events enter ``mkc_hn_log`` as one array of sources, in the order
ingress, pipeline, trackers, snoop unit, data buffer and memory port. Each
source carries the types its port is for in the package, and the bound checker
flags an event of any other type.

.. list-table::
   :header-rows: 1
   :widths: 34 40 26

   * - Source
     - Types
     - Names a tracker
   * - ``in_rg_err[0]``
     - ``ERR_PROTOCOL``
     - no
   * - ``in_rg_err[1]``
     - ``EVT_DATA_POISON``
     - yes
   * - ``pl_rg_err[0]``, ``pl_rg_err[1]``
     - ``EVT_SF_SEC``, ``ERR_SF_DED``
     - yes
   * - ``tk_rg_err[0]`` to ``tk_rg_err[2]``
     - ``ERR_MEM_READ``, ``ERR_MEM_WRITE``, ``EVT_MEM_POISON``
     - yes
   * - ``tk_rg_err[3]``
     - The three timeouts
     - yes
   * - ``sn_rg_err``, ``mem_rg_err``
     - ``ERR_PROTOCOL``
     - no
   * - ``dt_rg_err[0]``, ``dt_rg_err[1]``
     - ``EVT_DBUF_SEC``, ``ERR_DBUF_DED``
     - yes

An event with ``from_tracker`` set is completed from ``pl_all_line_q`` and
``tk_all_want_q`` of the tracker it names in the cycle it reaches the unit,
because a tracker that frees can take a new line within a few cycles. Every
source that can name a tracker has its own lookup, an AND-OR over a one-hot
select of every tracker. At the default size the nine lookups are about three
quarters of the unit's cells. Only ``ERR_PROTOCOL`` has more than one source,
and a find-first over them picks the record of the cycle.

Each event type has one holding register, loaded in the same cycle with the
first event of the type, and the log takes one record per cycle from the
holding registers in turn. A held record that finds the log full is lost
within one round of the holding registers (12 cycles).

The status bit of an event is set in the cycle after the event reaches the
unit, whatever the log is doing, from an OR of the sources of its type. The
event counts of the cycle are registered first. A register holds, per type,
whether it had an event and how many, the ingress channels and ports behind
its two records included, and the number of events lost at a full holding
register or at a full log. In the next cycle they add to ``COUNTER`` and
``LOG_OVERFLOW`` and set ``INT_STATUS`` bit 15, so no count and no 32-bit
saturating add follows the event inputs in the same cycle. The counters
therefore lag the status bits by a cycle, which the interface allows.

RAMs and state
==============

.. list-table::
   :header-rows: 1
   :widths: 24 20 22 34

   * - State
     - Size at default
     - Storage
     - Note
   * - Snoop filter
     - 1024 x 8 x 50 bits
     - 32 ``fakeram7_256x64``
     - Four banks of eight way columns, one-port
   * - Data buffer
     - 196 x 664 bits
     - 22 ``fakeregfile_128x64``
     - 1R1W
   * - Victim pointers
     - 1024 x 4 bits
     - Flops
     - Below the wrapper's macro threshold
   * - Hazard CAM
     - 132 x about 70 bits
     - Flops
     - Line, chain, way record, opcode and port
   * - RX data queues
     - 5 ports x 7 entries of 604 bits
     - 50 ``fakeregfile_64x64``
     - 1R1W, read ahead of the head
   * - Other RX queues
     - 5 ports, under 4,096 bits each
     - Flops through ``mkc_ram_1r1w``
     - Below the wrapper's macro threshold
   * - Refusal numbers
     - 5 ports x 256 x 13 bits
     - Flops through ``mkc_ram_1r1w``
     - Even and odd places in two RAMs, read together
   * - Tracker records
     - 132 x about 60 bits
     - Flops
     -
   * - Timeout deadlines
     - 132 x 3 x 18 bits
     - Flops
     - Several trackers can open a phase in one cycle
   * - Snoop queues and pending bits
     - 4 x 8 entries, 132 x 4 bits
     - Flops
     -
   * - Bank write queues
     - 4 x 12 entries of 63 bits
     - Flops
     -

``mkc_ram_1rw`` is the one-port counterpart of ``mkc_ram_1r1w``. It maps an
array over 4,096 bits to ``fakeram7_256x64`` columns (stacked for deeper banks)
and is behavioral otherwise. At 2048 sets a bank is 512 deep, two macros per
column.

Latency budgets
===============

Cycle 0 is the cycle the message is at the port, and a flop written at the end
of cycle n drives the next stage in cycle n + 1. The RX queue is empty on
these paths.

.. list-table::
   :header-rows: 1
   :widths: 28 52 10 10

   * - Path
     - Stages
     - Cycles
     - Target
   * - Bridge write request to grant
     - RX register (0), pick (1), hazard and tracker allocation (2), egress
       pick into the TX register (3), at the port (4)
     - 4
     - 6
   * - Request to its first snoop, grant or completion after a lookup
     - RX register (0), pick (1), hazard and bank read issued (2), RAM output
       register (3), correct (4), compare (5), decide with tracker and snoop
       queue written (6), egress pick into the TX register (7), at the
       port (8)
     - 8
     - 9
   * - Last write data flit to completion, no snoop
     - RX register (0), buffer write and tracker state (1), egress pick into
       the TX register (2), at the port (3)
     - 3
     - 4
   * - Request to AR, free line
     - as the lookup path to decide (6), memory command pick (7), AR
       register (8), at the port (9)
     - 9
     - 9
   * - Memory R to the first data flit
     - R register (0), bypass pick into the TX register (1), at the port (2)
     - 2
     - 4
   * - Failing memory response to ``irq``
     - R register (0), done event (1), tracker event register (2), holding
       register (3), status bit (4), ``irq`` (5)
     - 5
     - 16

The stages deep enough to need their own cycle at 3.0 ns are the hazard
compare (132 x 42 bits), the eight-way compare after correction, the victim
pick and the egress picks. The decide stage writes the tracker and snoop
queue flops directly, which is what brings the lookup path to 9 cycles, and
the load record is therefore combinational out of the decide stage.

Inter-unit records
==================

The port lists are in the unit headers under ``rtl/home/`` and the records in
``mkc_home_pkg``.

.. list-table::
   :header-rows: 1
   :widths: 28 18 54

   * - Record
     - Between
     - Carries
   * - ``mkc_hn_request_t``
     - Ingress to pipeline
     - Tracker, opcode, port, tag, line
   * - ``mkc_hn_alloc_t``
     - Pipeline to trackers
     - New transaction, waiting or not
   * - ``mkc_hn_load_t``
     - Pipeline to trackers
     - Hit, way, corrected entry, victim and eviction tracker
   * - ``mkc_hn_snoop_request_t``
     - Pipeline to snoop unit
     - Kind, tracker, targets, exclusive, line
   * - ``mkc_hn_sf_write_t``
     - Trackers to pipeline
     - Update of one way, releasing its hold
   * - ``mkc_hn_ack_t``
     - Ingress to trackers
     - Bridge acknowledge or completion acknowledge
   * - ``mkc_hn_snoop_response_t``
     - Ingress to snoop unit
     - One per CPU port per cycle
   * - ``mkc_hn_snoop_expect_t``
     - Snoop unit to ingress
     - Per tracker, the port whose snoop data is wanted
   * - ``mkc_hn_snoop_done_t``
     - Snoop unit to trackers
     - Dirty data in the line, agents that kept S
   * - ``mkc_hn_snoop_message_t``
     - Snoop unit to egress
     - One per CPU port
   * - ``mkc_hn_dbuf_write_t``, ``mkc_hn_dbuf_written_t``
     - Ingress to data buffer, data buffer to trackers and snoop unit
     - Row write, and its event
   * - ``mkc_hn_dbuf_read_t``, ``mkc_hn_dbuf_response_t``
     - Egress and memory port with the data buffer
     - Row read, merge, response in order
   * - ``mkc_hn_mem_command_t``, ``mkc_hn_mem_done_t``
     - Trackers with the memory port
     - Burst commands, R and B completion
   * - ``mkc_hn_mem_beat_t``
     - Memory port to data buffer and egress
     - Every R beat
   * - ``mkc_hn_tx_want_t``
     - Trackers to egress and registers
     - Per tracker, what it wants sent and to whom
   * - ``mkc_hn_retry_t``
     - Ingress to egress
     - Retry per port
   * - ``mkc_hn_err_event_t``
     - Every unit to registers
     - One log record, possibly to be completed from the tracker

Synthesis and layout
====================

``make synth`` synthesizes and times the whole home at its default size, and
``make pnr`` lays it out unit by unit, from the same ``syn/config.mk`` and
``syn/constraint.sdc`` as the bridge (*Mackerel-IOCU design*, section
"Layout"). The home does not fit one layout even at its small size (247,847
cells for ``home_small``), so that size is synthesized only, for the
gate-level checks.

Units at the default size
-------------------------

Each unit was synthesized alone with ``make -C syn cut_synth CUT=<cut>`` and
timed before placement with ``syn/timing.tcl``. Before placement the nets have
no buffers, and Yosys buffers only inside a module, so a net that fans out
across many modules is timed far slower than it will be after placement.

.. list-table::
   :header-rows: 1
   :widths: 16 22 12 12 14 14

   * - Unit
     - Cut
     - Cells
     - Area (um2)
     - Setup WC
     - Hold BC
   * - Ingress
     - ``ingress_default``
     - 411,483
     - 62,070
     - not timed
     - not timed
   * - Request pipeline
     - ``hn_pipeline_default``
     - 231,966
     - 50,361
     - -5.485 ns
     - +0.034 ns
   * - Tracker set
     - ``hn_tracker_default``
     - 160,196
     - 20,866
     - +0.756 ns
     - +0.035 ns
   * - Registers and log
     - ``hn_regs_default``
     - 76,485
     - 8,842
     - +1.282 ns
     - +0.036 ns
   * - Egress
     - ``hn_egress_default``
     - 41,288
     - 5,128
     - +0.565 ns
     - +0.037 ns
   * - Snoop unit
     - ``hn_snoop_default``
     - 39,872
     - 5,176
     - +1.352 ns
     - +0.037 ns
   * - Memory port
     - ``hn_memory_default``
     - 20,907
     - 3,039
     - +1.738 ns
     - +0.037 ns
   * - Data buffer
     - ``hn_data_default``
     - 10,506
     - 7,584
     - +0.693 ns
     - +0.033 ns

The ingress area includes 50 ``fakeregfile_64x64`` macros for the RX data
queues, the pipeline's 32 ``fakeram_256x64`` macros for the snoop filter and
the data buffer's 22 ``fakeregfile_128x64``. Most of the ingress is its five
tag tables (about 25,400 cells each, 256 tags of 8 bits with four reads per
cycle) and its ten refusal number RAMs (about 9,200 cells each, built from
flops by the wrapper). Most of the pipeline is the hazard CAM, about 930 cells
per entry. The pipeline's worst setup paths run from ``in_pl_request_q``
through the tail compare into the CAM entries, and about 7.3 ns of the worst
one is four unbuffered nets with fanouts of 131 to 665. Its bank queues,
``pl_tk_alloc`` and ``pl_sn_snoop`` miss as well.

Layout cuts
-----------

A unit that fits about 40,000 cells is laid out at the default size. The
tracker set, the registers and the snoop unit are laid out with 8 or 16 home,
8 bridge write and 2 or 4 eviction trackers, which keeps all of their
per-tracker logic and every pick, only narrower. The egress keeps every
tracker and has one CPU port. Each of these units meets setup before placement
at the default size with the margin given above.

.. list-table::
   :header-rows: 1
   :widths: 22 18 30 10 10

   * - Cut
     - Top
     - Parameters
     - Cells
     - Utilization
   * - ``hn_tracker_8x8x2``
     - ``mkc_hn_tracker``
     - 8 home, 8 bridge write, 2 eviction trackers
     - 22,896
     - 40%
   * - ``hn_snoop_16x8x4``
     - ``mkc_hn_snoop``
     - 16 home, 8 bridge write, 4 eviction trackers
     - 15,955
     - 40%
   * - ``hn_data_default``
     - ``mkc_hn_data``
     - the default configuration
     - 10,506
     - 40%
   * - ``hn_memory_default``
     - ``mkc_hn_memory``
     - the default configuration
     - 20,907
     - 40%
   * - ``hn_egress_1port``
     - ``mkc_hn_egress``
     - one CPU port
     - 20,188
     - 12%
   * - ``hn_regs_8x8x2``
     - ``mkc_hn_regs``
     - 8 home, 8 bridge write, 2 eviction trackers
     - not run
     - 40%

The ingress and the pipeline have no cut, and ``make pnr`` reports each as a
failed layout. The ingress keeps 256 tags per port at every size, and it was
about 127,000 cells in the small home (measured before its queues moved behind
the RAM wrapper). The pipeline has not been synthesized alone below the default
size, and at the default size it misses setup by 5.5 ns before placement.

Results
-------

No home cut has a finished layout. The cuts were run side by side, next to
other builds, and the detail routers of the tracker set, snoop unit, data
buffer and memory port cuts and the global router of the egress cut were killed
when the machine ran out of memory. Each had met hold after clock tree
synthesis:

.. list-table::
   :header-rows: 1
   :widths: 22 26 52

   * - Cut
     - Hold after the clock tree
     - Where the run stopped
   * - ``hn_tracker_8x8x2``
     - +0.008 ns, 360 buffers
     - At the start of detail routing
   * - ``hn_snoop_16x8x4``
     - +0.259 ns, 88 buffers
     - In the second pass of detail routing, with 5,031 violations left
       after the first
   * - ``hn_data_default``
     - +0.032 ns, 6,259 buffers
     - Near the end of the first pass of detail routing
   * - ``hn_memory_default``
     - +0.015 ns, 2,119 buffers
     - In the second pass of detail routing, with 2,765 violations left
   * - ``hn_egress_1port``
     - +0.004 ns, 6,120 buffers
     - In global routing
   * - ``hn_regs_8x8x2``
     - not run
     - Stopped in floorplanning to free memory

The data buffer and egress cuts need the larger hold buffer allowance of
*Mackerel-IOCU design*, section "Layout". At the flow's own allowance the data
buffer's repair stopped with 3,169 buffers and 0.108 ns left on the macro data
pins, and the egress's with 5,504 buffers and 0.025 ns left on its TX data
registers.
