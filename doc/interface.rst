=================================
Mackerel-IOCU interface
=================================

Mackerel-IOCU is an I/O coherence bridge. It takes AXI4 bursts from a PCIe root
port, splits them into 64-byte line operations and runs each line as one
transaction on a sliced coherent fabric toward the CPU home nodes. The bridge
holds no coherent state. What it keeps is order: the writes of a stream become
visible at the homes in arrival order, and a write that fails takes every later
uncommitted write of its stream down with it.

This document gives everything that can be seen at the ports and registers. A
reference model written from it alone must predict every AXI response, every
fabric message and every register value, or name the set of outcomes that are
allowed. Where a rule leaves a choice to the bridge, the text says so.

Parameters
==========

.. list-table::
   :header-rows: 1
   :widths: 22 10 18 50

   * - Parameter
     - Default
     - Tested range
     - Meaning
   * - ``DATA_WIDTH``
     - 512
     - 256, 512
     - AXI data width and width of one fabric data flit
   * - ``NUM_WR_TRACKERS``
     - 64
     - 8 to 128
     - Write lines in flight, and write bursts accepted
   * - ``NUM_RD_TRACKERS``
     - 96
     - 8 to 128
     - Read lines in flight, and read bursts accepted
   * - ``NUM_STREAMS``
     - 32
     - 1 to 32
     - Ordering streams
   * - ``NUM_SLICES``
     - 8
     - 1, 2, 4, 8
     - Home slices addressed by the fabric port

The AXI address is 48 bits and the AXI ID 10 bits in every configuration. A
line is 64 bytes, so it is one beat (one flit) at 512 bits and two at 256 bits.
We call each ``DATA_WIDTH`` part of a line a row. At 256 bits row 0 holds bytes
0 to 31 of the line and row 1 holds bytes 32 to 63. A poison bit covers one
64-bit chunk (8 bytes), so a row carries ``DATA_WIDTH/64`` poison bits and a
line eight.

The line address is the byte address shifted right by 6 (address bits
[47:6], 42 bits).

Clock, reset and cycles
=======================

The block has one clock, ``clk`` (333 MHz), and one active-low asynchronous
reset, ``rst_n``. All three ports run on ``clk``. The reset must be released
synchronously to ``clk``. When a home keeps running through it, ``rst_n`` must
also be asserted synchronously to ``clk``, and the home's ``io_link_rst_n`` must
be low in every cycle in which ``rst_n`` is low.

We count time in cycles of ``clk``. A signal is at the port in cycle n when it
holds its value through cycle n and is sampled at the rising edge that ends
that cycle. A handshake completes in the cycle in which valid and ready are
both high. Cycle 1 after reset is the cycle that begins with the first rising
edge at which ``rst_n`` is high. Section `Reset`_ gives what reset does.

Ports
=====

``STRB_W`` is ``DATA_WIDTH/8`` and ``POISON_W`` is ``DATA_WIDTH/64``. The
fabric struct types are defined in the package ``mkc_pkg`` and their fields are
given in `Messages`_.

.. list-table:: Clock, reset and interrupt
   :header-rows: 1
   :widths: 28 10 16 46

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - Clock
   * - ``rst_n``
     - in
     - 1
     - Asynchronous reset, active low
   * - ``irq``
     - out
     - 1
     - Interrupt, active-high level

.. list-table:: AXI4 slave
   :header-rows: 1
   :widths: 28 10 16 46

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``axi_awvalid``
     - in
     - 1
     - Write address valid
   * - ``axi_awready``
     - out
     - 1
     - Write address ready
   * - ``axi_awid``
     - in
     - 10
     - Write ID
   * - ``axi_awaddr``
     - in
     - 48
     - Write byte address
   * - ``axi_awlen``
     - in
     - 8
     - Beats minus one
   * - ``axi_awsize``
     - in
     - 3
     - Bytes per beat, log2
   * - ``axi_awburst``
     - in
     - 2
     - FIXED 0, INCR 1, WRAP 2
   * - ``axi_awuser``
     - in
     - 7
     - Stream, relaxed ordering, no-snoop
   * - ``axi_wvalid``
     - in
     - 1
     - Write data valid
   * - ``axi_wready``
     - out
     - 1
     - Write data ready
   * - ``axi_wdata``
     - in
     - ``DATA_WIDTH``
     - Write data
   * - ``axi_wstrb``
     - in
     - ``STRB_W``
     - Byte strobes
   * - ``axi_wlast``
     - in
     - 1
     - Last beat of the burst
   * - ``axi_wuser``
     - in
     - ``POISON_W``
     - Device poison, one bit per 8 bytes
   * - ``axi_bvalid``
     - out
     - 1
     - Write response valid
   * - ``axi_bready``
     - in
     - 1
     - Write response ready
   * - ``axi_bid``
     - out
     - 10
     - Write response ID
   * - ``axi_bresp``
     - out
     - 2
     - OKAY 0 or SLVERR 2
   * - ``axi_arvalid``
     - in
     - 1
     - Read address valid
   * - ``axi_arready``
     - out
     - 1
     - Read address ready
   * - ``axi_arid``
     - in
     - 10
     - Read ID
   * - ``axi_araddr``
     - in
     - 48
     - Read byte address
   * - ``axi_arlen``
     - in
     - 8
     - Beats minus one
   * - ``axi_arsize``
     - in
     - 3
     - Bytes per beat, log2
   * - ``axi_arburst``
     - in
     - 2
     - FIXED 0, INCR 1, WRAP 2
   * - ``axi_aruser``
     - in
     - 7
     - Stream, relaxed ordering, no-snoop
   * - ``axi_rvalid``
     - out
     - 1
     - Read data valid
   * - ``axi_rready``
     - in
     - 1
     - Read data ready
   * - ``axi_rid``
     - out
     - 10
     - Read ID
   * - ``axi_rdata``
     - out
     - ``DATA_WIDTH``
     - Read data
   * - ``axi_rresp``
     - out
     - 2
     - OKAY 0 or SLVERR 2
   * - ``axi_rlast``
     - out
     - 1
     - Last beat of the burst
   * - ``axi_ruser``
     - out
     - ``POISON_W``
     - Poison, one bit per 8 bytes

.. list-table:: Fabric port, bridge to home
   :header-rows: 1
   :widths: 28 10 16 46

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``fab_txreq_rd_valid``
     - out
     - 1
     - Request, read lane
   * - ``fab_txreq_rd``
     - out
     - 58 (``mkc_fab_req_t``)
     - Read request
   * - ``fab_txreq_rd_credit``
     - in
     - 1
     - One read lane credit returned
   * - ``fab_txreq_wr_valid``
     - out
     - 1
     - Request, write lane
   * - ``fab_txreq_wr``
     - out
     - 58 (``mkc_fab_req_t``)
     - Write request
   * - ``fab_txreq_wr_credit``
     - in
     - 1
     - One write lane credit returned
   * - ``fab_txrsp_valid``
     - out
     - 1
     - Response (completion acknowledge)
   * - ``fab_txrsp``
     - out
     - 12 (``mkc_fab_ack_t``)
     - Acknowledge
   * - ``fab_txrsp_credit``
     - in
     - 1
     - One response credit returned
   * - ``fab_txdat_valid``
     - out
     - 1
     - Write data flit
   * - ``fab_txdat``
     - out
     - 13 (``mkc_fab_wdat_t``)
     - Flit header
   * - ``fab_txdat_data``
     - out
     - ``DATA_WIDTH``
     - One row of the line
   * - ``fab_txdat_mask``
     - out
     - ``STRB_W``
     - Byte mask of the row
   * - ``fab_txdat_poison``
     - out
     - ``POISON_W``
     - Poison per 8 bytes of the row
   * - ``fab_txdat_credit``
     - in
     - 1
     - One data credit returned

.. list-table:: Fabric port, home to bridge
   :header-rows: 1
   :widths: 28 10 16 46

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``fab_rxreq_valid``
     - in
     - 1
     - Request from a home
   * - ``fab_rxreq``
     - in
     - 12 (``mkc_fab_rxreq_t``)
     - Data-buffer grant or credit grant
   * - ``fab_rxreq_credit``
     - out
     - 1
     - One request credit returned to the home
   * - ``fab_rxrsp_valid``
     - in
     - 1
     - Response from a home
   * - ``fab_rxrsp``
     - in
     - 14 (``mkc_fab_rxrsp_t``)
     - Completion or retry
   * - ``fab_rxrsp_credit``
     - out
     - 1
     - One response credit returned to the home
   * - ``fab_rxdat_valid``
     - in
     - 1
     - Read data flit
   * - ``fab_rxdat``
     - in
     - 11 (``mkc_fab_rdat_t``)
     - Flit header
   * - ``fab_rxdat_data``
     - in
     - ``DATA_WIDTH``
     - One row of the line
   * - ``fab_rxdat_poison``
     - in
     - ``POISON_W``
     - Poison per 8 bytes of the row
   * - ``fab_rxdat_credit``
     - out
     - 1
     - One data credit returned to the home

.. list-table:: APB4 slave
   :header-rows: 1
   :widths: 28 10 16 46

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``apb_psel``
     - in
     - 1
     - Select
   * - ``apb_penable``
     - in
     - 1
     - Access phase
   * - ``apb_pwrite``
     - in
     - 1
     - Write
   * - ``apb_paddr``
     - in
     - 12
     - Byte address
   * - ``apb_pwdata``
     - in
     - 32
     - Write data
   * - ``apb_pstrb``
     - in
     - 4
     - Write byte strobes
   * - ``apb_pprot``
     - in
     - 3
     - Ignored
   * - ``apb_pready``
     - out
     - 1
     - Ready
   * - ``apb_prdata``
     - out
     - 32
     - Read data
   * - ``apb_pslverr``
     - out
     - 1
     - Error

AXI4 slave
==========

The slave supports INCR bursts of 1 to 256 beats, WRAP bursts of 2, 4, 8 or 16
beats and FIXED bursts of up to 16 beats, narrow transfers and unaligned start
addresses. It has no AxLOCK, AxCACHE, AxPROT, AxQOS or AxREGION input.
Exclusive access does not exist, so EXOKAY is never returned, and every address
is decoded, so DECERR is never returned. The only responses are OKAY and
SLVERR.

The master must follow the AXI4 rules. The one exception is the 4 KB boundary,
which the bridge does not check: an INCR burst that crosses it simply continues
into the next lines. The outcome of any other illegal request (a reserved
AxBURST value, AxSIZE wider than the bus, an unaligned WRAP, a FIXED or WRAP
burst longer than 16 beats, or WLAST on the wrong beat) is not specified. The
bridge counts W beats from AWLEN, and the bound AXI checker flags a WLAST that
disagrees.

AxUSER
------

.. list-table::
   :header-rows: 1
   :widths: 14 20 66

   * - Bits
     - Field
     - Meaning
   * - [4:0]
     - stream
     - Ordering stream, 0 to 31. A value of ``NUM_STREAMS`` or more is out of
       range (see `Requests answered without the fabric`_).
   * - [5]
     - relaxed
     - Relaxed ordering. The request skips the stream order (see `Ordering`_).
   * - [6]
     - no-snoop
     - The fabric request uses the no-snoop opcode.

WUSER holds one device poison bit per 8 bytes of the beat, and RUSER one poison
bit per 8 bytes of the beat. Bit k covers data bits [64k+63:64k].

Line operations
---------------

A burst is turned into line operations (line ops). Beat addresses follow the
AXI4 rules. A new line op starts at the first beat, at every beat whose line
address differs from that of the previous beat, and, for a WRAP burst whose
start address is not aligned to its wrap boundary, at the beat that wraps to
the low end of the boundary. The last rule also applies when the whole wrap
container lies inside one line, so such a burst becomes two line ops on the
same line. A FIXED burst is always one line op holding all its beats.

Examples at 512 bits:

* INCR, 16-byte beats, 8 beats from 0x1030 gives three line ops: 0x1000 (1
  beat), 0x1040 (4 beats), 0x1080 (3 beats).
* WRAP, 16-byte beats, 8 beats from 0x2050 (a 128-byte container at 0x2000)
  gives three line ops: 0x2040 (3 beats), 0x2000 (4 beats), 0x2040 (1 beat).
* WRAP, 8-byte beats, 4 beats from 0x3008 gives two line ops on line 0x3000:
  3 beats, then 1 beat.
* FIXED, 4 beats at 0x4010 gives one line op of 4 beats.

The line ops of a burst are handled in burst order, and the bursts in order of
acceptance. Two line ops on the same line, even of one burst, are two separate
operations and are ordered as in `Line hazard`_.

Write data
----------

Every W beat writes the byte lanes whose WSTRB bit is set. At 512 bits lane i is
byte i of the line. At 256 bits lane i is byte i of the row selected by bit 5
of the beat address. The bridge takes WSTRB as given and does not compare it
with the beat address. When several beats of one line op write the same byte
(a FIXED burst, for example), the later beat wins.

The poison of chunk k of the line is the OR of WUSER bit k over the beats of
the line op that strobe at least one byte of that chunk. A WUSER bit for a
chunk with no strobed byte in that beat is ignored.

The byte mask of the line op is the OR of its strobes. A line op with every
one of the 64 bytes strobed is full, any other is partial. A line op with no
strobe at all is still sent as a partial write with an empty mask.

W beats may be presented before their AW. WREADY may stay low until the line
op a beat belongs to has been split, so no amount of W buffering ahead of the
AW is promised.

Read data
---------

Every R beat carries a whole row: the row of the line that holds the beat
address (the whole line at 512 bits). Byte lanes outside a narrow transfer
therefore carry line data as well. For a beat answered OKAY, RDATA equals the
data the home sent for that row and RUSER is zero.

Responses and ID order
----------------------

Every accepted AW gets exactly one B, and every accepted AR gets exactly
ARLEN+1 R beats with RLAST on the last one.

B responses of one AWID leave in the order in which their AWs were accepted,
across all streams and both B modes. R bursts of one ARID leave in the order in
which their ARs were accepted, across all streams and both ordering modes, and
the beats of one burst are not interleaved with another burst of the same ID.
R beats of different IDs can interleave beat by beat. Write and read IDs are
independent of each other.

A B is never sent before the cycle after the handshake of its burst's WLAST
beat, and an R beat never before the cycle after its AR handshake. BVALID and
RVALID stay high with stable payload until accepted.

Write response modes
--------------------

Each stream has a B mode in ``S_CTRL``. The mode is sampled per burst in the
cycle its AW is accepted, so a later change does not affect bursts already
accepted.

.. list-table::
   :header-rows: 1
   :widths: 12 40 48

   * - Mode
     - When B is sent
     - BRESP
   * - Early (0)
     - Once the line op holding the WLAST beat is in the write buffer. When
       every line op of the burst has found a tracker by the WLAST handshake,
       B is at the port within 8 cycles of that handshake, unless an older
       burst of its ID still owes its B or BREADY is low.
     - SLVERR if the burst was answered without the fabric at acceptance, or
       if any of its line ops was split after an abort marked the burst.
       Otherwise OKAY, even if a line later aborts.
   * - Late (1)
     - Once every line op of the burst has been acknowledged at the fabric
       (commit or abort) or dropped, and the WLAST beat has been taken
     - OKAY only if every line op was acknowledged with commit. Otherwise
       SLVERR.

In late mode the B of a burst whose lines reach the fabric is sent no earlier
than the cycle in which the last of its acknowledges is at the port.

Requests answered without the fabric
------------------------------------

An AW or AR is answered without the fabric when, in the cycle it is accepted,
its stream number is ``NUM_STREAMS`` or more, or its stream is CONTAINED or
DRAINING. The burst sends no fabric message and takes no tracker. For a write,
its W beats are accepted and discarded and its B is SLVERR, sent after WLAST in
ID order. For a read, every beat is SLVERR with RDATA zero and RUSER all ones,
in ID order. An out-of-range stream number also logs ``ERR_STREAM_RANGE`` once
per AW or AR. A CONTAINED or DRAINING stream logs nothing for these requests.

A burst accepted while its stream was NORMAL can be marked later by an abort
of its stream while it is still being split (see `Write failure`_). Every line
op split after the mark is handled in the same way: a write line op takes no
tracker and its data is discarded, and a read line op returns SLVERR beats with
RDATA zero and RUSER all ones. Marks stay on a burst after a re-enable.

Poison and data errors
----------------------

Device poison on WUSER is forwarded on the fabric data flit and counted as
``EVT_DEV_POISON``. It does not make the write fail.

For read data, the status and poison apply per row. A beat is SLVERR when the
flit of its row arrived with a status other than OK (RUSER all ones), when that
flit carried any poison bit (RUSER is the row's poison bits, whichever lanes
the beat uses), or when reading the row back from the read buffer found a
double-bit error (RUSER has the bits of the bad chunks set, ORed with the
row's poison). RDATA of such a beat is the received data, except that a chunk
with a double-bit error is not specified. Single-bit errors in either buffer
are corrected and do not change the response.

Ordering
========

A write line op is older than another when its AW was accepted earlier, or
when both belong to one burst and it comes earlier in the burst. The same holds
for read line ops and ARs. A write line op is a write for the rules below. Line
ops that take no tracker (bursts answered without the fabric, marked line ops)
take no part in ordering.

A write is in flight from the cycle its request is first at the port until the
cycle its acknowledge is at the port. A read is in flight from the cycle its
request is first at the port until the cycle its last data flit is at the port,
or, after a timeout, its last late flit.

Write commit order
------------------

The home makes a write visible when it receives the acknowledge with commit,
so the order of commit acknowledges is the order of visibility. The bridge
sends at most one acknowledge per cycle.

* A strict write (relaxed bit 0) is acknowledged with commit only when it
  holds an OK completion and every older write of its stream has been picked
  for its acknowledge. At the port this means that when its commit acknowledge
  is sent, every older write of the stream has been acknowledged in an earlier
  cycle, never sends a request, or is covered by the next rule. Older relaxed
  writes count too.
* A strict write does not wait for an older write of its stream that failed,
  or was aborted, before the AW of the younger write was accepted. Such a
  write never commits and can stay in flight indefinitely (after a timeout
  whose late completion never comes), so writes accepted after a re-enable
  must not wait for it.
* A relaxed write is acknowledged with commit once it holds an OK completion,
  in any order.
* An abort acknowledge waits for no other write.
* A write that never failed and was never aborted is acknowledged with commit.
  The others are acknowledged with abort (see `Errors and containment`_).

Back-to-back strict writes of one stream can commit in consecutive cycles.

A write that has not failed and has not been aborted is ready for its
acknowledge from the second cycle after its OK completion is at the port. A
strict write is in addition ready no earlier than the cycle after the
acknowledge of each older write of its stream is at the port, except for older
writes that were dropped, failed or were aborted. A ready write is acknowledged
within 2·``NUM_WR_TRACKERS`` + 1 cycles, counted over consecutive cycles in
which the response credit counter is at 2 or more and picks for its stream are
not held after a failure (see `Write failure`_). A cycle that breaks either
condition starts the count again. The same bound holds for a write acknowledged
with abort, which is ready from the second cycle after its completion.

Read fences
-----------

A strict read (relaxed bit 0) of stream s waits for every write line op of
stream s that belongs to a write burst accepted before the AR. An AW and an AR
accepted in the same cycle count the write as the earlier one. The read sends
no request until each of those writes has an OK completion at the port, has
been acknowledged, or has been dropped. If one of them fails, the whole read
burst answers SLVERR without the fabric (see `Write failure`_). A write that
failed, or was aborted, before the AR was accepted counts as dropped for that
read, even while it still waits in its line's hazard chain or for a late
completion. A later failure of such a write answers SLVERR only for strict
reads of the stream that have not been released by then, as any failure does.
The read may also wait for writes of its stream from later bursts that were
split before its fence was taken. A relaxed read waits for no write, but its
request never goes out before an older read burst with the same ARID has been
released from its own fence. Its R beats could not be returned earlier anyway,
because R keeps ARID order.

Line hazard
-----------

Two operations on one line, of either kind and any stream, are never in flight
at once. They run in allocation order. At the port:

* After a write, the next operation on the line sends its request in the cycle
  of the write's acknowledge or later. The home holds such a request until it
  has the acknowledge (see `Obligations of the home`_).
* After a read, the next operation on the line sends its request no earlier
  than the cycle after the read's last data flit (or last late flit) is at the
  port.

Allocation order is fixed for two writes (the older one first) and for a strict
read and the writes it waits for (the writes first). For any other pair the
order is free, but they are never in flight together.

Fabric port
===========

The fabric port has three channels in each direction. Each channel carries at
most one message per cycle, qualified by its valid bit. There is no ready
signal. The sender needs a credit for every message, and the receiver returns
credits on a one-bit wire, one credit per cycle in which the wire is high.

.. list-table::
   :header-rows: 1
   :widths: 18 22 30 30

   * - Direction
     - Channel
     - Messages
     - Ports
   * - Bridge to home
     - Request, read lane
     - read-snapshot, read-no-snoop
     - ``fab_txreq_rd_*``
   * - Bridge to home
     - Request, write lane
     - write-full, write-partial, write-no-snoop
     - ``fab_txreq_wr_*``
   * - Bridge to home
     - Response
     - completion acknowledge
     - ``fab_txrsp_*``
   * - Bridge to home
     - Data
     - write data flit
     - ``fab_txdat_*``
   * - Home to bridge
     - Request
     - data-buffer grant, credit grant
     - ``fab_rxreq_*``
   * - Home to bridge
     - Response
     - completion, retry
     - ``fab_rxrsp_*``
   * - Home to bridge
     - Data
     - read data flit
     - ``fab_rxdat_*``

Credits
-------

After reset both sides hold zero credits. Each receiver then hands out its
initial credits one per cycle.

* Bridge to home. The bridge keeps one counter for each request lane, the
  response channel and the data channel. It adds one for every cycle in which
  the credit input is high, from cycle 1 after reset. A new request takes one
  lane credit, an acknowledge one response credit and a data flit one data
  credit. The home may have at most 255 credits outstanding per counter. A
  resend on a reserved credit takes no lane credit.
* Home to bridge. The bridge hands out ``RX_CREDITS`` (8) credits per RX
  channel and then returns one for every message it consumes. Its credit wire
  is high in every cycle in which it owes the home a credit, starting in cycle
  1 after reset. A message at the port in cycle n is owed back from cycle n+2.
  The bridge consumes every message, so RX never backs up. The home must not
  send without a credit.

Messages
--------

Packed struct fields are listed from the most significant bit. The tables give
the bit positions in the port vector.

.. list-table:: ``mkc_fab_req_t``, 58 bits, both request lanes
   :header-rows: 1
   :widths: 16 12 72

   * - Bits
     - Field
     - Meaning
   * - [57:55]
     - opcode
     - 0 read-snapshot, 1 read-no-snoop, 2 write-full, 3 write-partial,
       4 write-no-snoop
   * - [54]
     - relaxed
     - AxUSER relaxed bit of the burst
   * - [53]
     - reserved
     - 1 for a resend on a credit the home reserved
   * - [52:50]
     - slice
     - Home slice, from the slice hash
   * - [49:42]
     - tag
     - Fabric tag
   * - [41:0]
     - line_addr
     - Line address (byte address bits [47:6])

A write request is write-no-snoop when AxUSER no-snoop is set, otherwise
write-full for a full line op and write-partial for any other. A read request
is read-no-snoop when no-snoop is set, otherwise read-snapshot.

.. list-table:: ``mkc_fab_ack_t``, 12 bits, response channel
   :header-rows: 1
   :widths: 16 12 72

   * - Bits
     - Field
     - Meaning
   * - [11]
     - commit
     - 1 commit, 0 abort
   * - [10:8]
     - slice
     - Slice of the write
   * - [7:0]
     - tag
     - Fabric tag of the write

.. list-table:: ``mkc_fab_wdat_t``, 13 bits, data channel header
   :header-rows: 1
   :widths: 16 12 72

   * - Bits
     - Field
     - Meaning
   * - [12:10]
     - slice
     - Slice of the write
   * - [9:2]
     - tag
     - Fabric tag of the write
   * - [1]
     - beat
     - Row of the line, always 0 at 512 bits
   * - [0]
     - last
     - Last flit of the line

Beside the header, ``fab_txdat_data`` carries the row, ``fab_txdat_mask`` the
byte mask of the row and ``fab_txdat_poison`` its poison bits. Bytes with a
mask bit of 0 carry data that is not specified and must be ignored.

.. list-table:: ``mkc_fab_rxreq_t``, 12 bits, home request channel
   :header-rows: 1
   :widths: 16 12 72

   * - Bits
     - Field
     - Meaning
   * - [11]
     - kind
     - 0 data-buffer grant, 1 credit grant
   * - [10:8]
     - slice
     - Slice sending the message
   * - [7:0]
     - tag
     - Fabric tag of the write (not used by a credit grant)

.. list-table:: ``mkc_fab_rxrsp_t``, 14 bits, home response channel
   :header-rows: 1
   :widths: 16 12 72

   * - Bits
     - Field
     - Meaning
   * - [13]
     - kind
     - 0 completion, 1 retry
   * - [12:11]
     - status
     - 0 OK, 1 data error, 2 non-data error (not used by a retry)
   * - [10:8]
     - slice
     - Slice sending the message
   * - [7:0]
     - tag
     - Fabric tag of the request

.. list-table:: ``mkc_fab_rdat_t``, 11 bits, home data channel header
   :header-rows: 1
   :widths: 16 12 72

   * - Bits
     - Field
     - Meaning
   * - [10:9]
     - status
     - 0 OK, 1 data error, 2 non-data error
   * - [8:1]
     - tag
     - Fabric tag of the read
   * - [0]
     - beat
     - Row of the line, always 0 at 512 bits

Beside the header, ``fab_rxdat_data`` carries the row and ``fab_rxdat_poison``
its poison bits.

The home never sends status 3. The bridge treats it as a non-data error in a
completion and as an error status in a read flit.

The home sets the slice field of every message it sends to the slice the
request went to. The bridge reads the slice field only in credit grants. It
files a retry under the slice its own request went to.

Slice hash
----------

The slice of a line is an XOR fold of its 42-bit line address ``L`` into three
bits, masked to the slice count (``mkc_slice_hash`` in the package)::

   fold  = L[2:0] ^ L[5:3] ^ L[8:6] ^ ... ^ L[38:36] ^ L[41:39]
   slice = fold & (NUM_SLICES - 1)

The fold has fourteen 3-bit groups. Examples for byte addresses 0x40, 0x1C0 and
0x1234_5678_9ABC give folds 1, 7 and 6, so slices 1, 7 and 6 with eight slices
and 1, 3 and 2 with four. With one slice every line goes to slice 0.

Every message of one transaction carries the same slice, and a resend goes to
the same slice as the request.

Tags
----

Write line op w uses fabric tag w (0 to ``NUM_WR_TRACKERS``-1). Read line op r
uses tag ``NUM_WR_TRACKERS`` + r. A tag belongs to one line op from its
allocation until the op leaves (after its acknowledge or drop for a write,
after its last data flit for a read, even while some of its R beats still wait
for RREADY) and is then reused.
Which free tag a new line op takes is not specified.

Write transaction
-----------------

A write request is sent once the line op's last W beat is in the write buffer
and every older operation on the line has finished (a write acknowledged or
dropped, a read with all its data in). The transaction then runs:

1. The bridge sends the request on the write lane.
2. The home answers with a data-buffer grant on its request channel, or with a
   retry on its response channel (see `Retry and credit grant`_).
3. After the grant the bridge sends the line on the data channel: one flit at
   512 bits, two at 256 bits (beat 0 first, last set on beat 1). Both flits
   are sent even if a row has no strobed byte. Flits of one line are not
   interleaved with those of another line. The mask is the line op's byte mask
   (all ones for write-full) and the poison is the stored device poison, ORed
   with the chunks that had a write buffer double-bit error.
4. The home answers with a completion: OK, data error or non-data error. From
   then on it blocks the line to every other requester.
5. The bridge sends exactly one acknowledge for every completion, with commit
   set or clear as given in `Write commit order`_ and `Errors and containment`_.
   Abort makes the home restore the line's previous contents.

The bridge sends data for every grant, and an acknowledge for every
completion, even for a write it has already aborted or timed out.

Read transaction
----------------

A read request is sent once every older operation on the line has finished
and, for a strict read, its fence has cleared. The home answers with the line's
data flits (one at 512 bits, two at 256 bits, in either order and possibly
interleaved with other reads), each with its own status and poison, or with a
retry. A read has no acknowledge.

Retry and credit grant
----------------------

A home may refuse a request with a retry. It then owes the bridge exactly one
credit grant from the refusing slice, which reserves room for a resend. The
grant and the retry travel on different channels, so either can arrive first.

The bridge keeps one list of refused tags per slice in refusal order, and a
count of unmatched credit grants per slice. A retry appends its tag to the list
of the slice its request went to. A credit grant resends the head of the list,
or adds to the count when the list is empty. A retry that finds the count above
zero is resent at once and takes one from the count. So grants match refusals
per slice in refusal order, whichever comes first.

A resend is a copy of the original request with reserved set to 1. It takes
no lane credit, and a resend goes ahead of new requests on its lane. The home
must accept every resend. A refused request is resent even if the bridge has
since aborted it or it has timed out, because the home holds a credit for it.

A resend is at the port (``fab_txreq_wr`` or ``fab_txreq_rd``) no later than
cycle max(r + 2, g + 1) + N. Here r is the cycle its retry is at ``fab_rxrsp``
and g the cycle its credit grant is at ``fab_rxreq``. The k-th retry filed
under a slice is matched by the k-th credit grant from that slice, and a grant
in the same cycle as a retry counts first. N is ``NUM_WR_TRACKERS`` for a write
and ``NUM_RD_TRACKERS`` for a read, because the other refused requests of the
lane may go first. From cycle max(r + 2, g + 1) + 1 until the resend has been
sent, no new request is sent on its lane.

Unexpected messages
-------------------

A message that no transaction of the bridge expects is dropped, has no other
effect, and is logged as ``ERR_PROTOCOL``. These are:

* a data-buffer grant or a retry for a tag with no request outstanding, or a
  data-buffer grant naming a read tag,
* a completion for a write that has not sent its data, or that already has a
  completion, or a completion naming a read tag (a completion at the port in
  the cycle the write's last data flit is at ``fab_txdat`` is expected),
* a read data flit for a write tag, for a row that has already arrived, for a
  read with no request outstanding, or with beat 1 at 512 bits,
* any message with a tag of ``NUM_WR_TRACKERS + NUM_RD_TRACKERS`` or more.

A credit grant is unexpected only when its slice is ``NUM_SLICES`` or more.
Late messages of a timed-out tracker are expected and are not logged.

Obligations of the home
-----------------------

The bridge relies on the following. The home model of the testbench checks and
keeps them.

* Each write request gets exactly one data-buffer grant or retry, and each read
  request its data flits or one retry.
* Each retry is followed by exactly one credit grant from the same slice, and a
  resend with reserved set is always accepted.
* After a write completion the line is blocked to every other requester until
  the acknowledge. An abort restores the previous contents.
* A grant or completion for the bridge never waits on a line the bridge holds
  blocked. The one exception is a bridge request for the blocked line itself,
  which waits for that line's acknowledge even if it arrives first.
* A bridge request that carries a tag whose acknowledge the home has not yet
  received waits for that acknowledge. The bridge frees a tag when it sends the
  acknowledge and may reuse it at once, and the acknowledge names only the tag,
  so without this rule the home could unblock or restore the wrong line.
* On a link reset (``rst_n`` low) the home first applies every acknowledge
  the bridge sent before the reset, whether it is still in transit or queued
  at a slice, with commit or abort as sent. It then abandons every other
  outstanding transaction of the bridge, restores the lines those
  transactions blocked and drops its grants and reserved credits before it
  returns its initial credits. An acknowledge that was sent is never undone,
  so a flag committed before the reset never stands over data whose commit
  was still on its way.

Errors and containment
======================

Error events
------------

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Event
     - Type
     - Effect at the ports
   * - Write completion with data error or non-data error
     - ``ERR_WR_CMP_DATA`` (0), ``ERR_WR_CMP_NONDATA`` (1)
     - The write fails. Its acknowledge is abort.
   * - Write buffer double-bit error when the line is read for sending
     - ``ERR_WBUF_DED`` (3)
     - The flit goes out with poison on the bad chunks and the write fails.
       Its acknowledge, after its completion, is abort.
   * - Write timeout
     - ``ERR_WR_TIMEOUT`` (2)
     - The write fails. It finishes the protocol and acknowledges abort.
   * - Read flit with a status other than OK
     - ``ERR_RD_DATA`` (4)
     - Beats of that row are SLVERR with RUSER all ones.
   * - Read flit with poison
     - ``ERR_RD_POISON`` (5)
     - Beats of that row are SLVERR with RUSER set to the poison.
   * - Read buffer double-bit error when an R beat is read
     - ``ERR_RBUF_DED`` (6)
     - That beat is SLVERR with the bad chunks set in RUSER.
   * - Read timeout
     - ``ERR_RD_TIMEOUT`` (7)
     - Every beat of the line is SLVERR with RDATA zero and RUSER all ones.
   * - Unexpected fabric message
     - ``ERR_PROTOCOL`` (8)
     - The message is dropped.
   * - Stream number out of range
     - ``ERR_STREAM_RANGE`` (9)
     - The burst is answered without the fabric.
   * - Write buffer single-bit error
     - ``EVT_WBUF_SEC`` (10)
     - Corrected.
   * - Read buffer single-bit error
     - ``EVT_RBUF_SEC`` (11)
     - Corrected.
   * - Device poison on WUSER
     - ``EVT_DEV_POISON`` (12)
     - Forwarded on the data flit.

Only the first three rows are failures of a write. Types 0 to 9 are errors and
types 10 to 12 are events that are only counted and logged. Events are counted
as follows:

* ``ERR_RD_DATA`` and ``ERR_RD_POISON`` are logged once per read line, when its
  last flit arrives, and ``ERR_RD_DATA`` wins when both apply.
* ``ERR_RBUF_DED`` and ``EVT_RBUF_SEC`` are counted once per R beat whose row
  read shows the error. ``EVT_WBUF_SEC`` is counted once per data flit whose
  row read corrected a chunk. Buffer errors in a chunk with no strobed byte are
  ignored.
* ``EVT_DEV_POISON`` is counted once per write line op that is written to the
  write buffer with a poison bit set.
* Every error completion is a failure and is logged, even for a write that has
  already failed or been aborted.

Write failure
-------------

When a write of stream s fails, the bridge does the following.

* The stream enters CONTAINED.
* Every write of stream s younger than the failing write that has not been
  acknowledged with commit is aborted. One whose request has been sent
  finishes the protocol (resend, data, completion) and acknowledges abort. One
  whose request has not been sent never reaches the fabric.
* Every burst of stream s that is not yet fully split is marked. Its remaining
  line ops take no tracker. A marked write burst answers B SLVERR after its
  WLAST, and its remaining read line ops answer SLVERR beats with RDATA zero
  and RUSER all ones. This applies to relaxed read bursts too.
* Every strict read burst of stream s that has not yet been released to the
  splitter (it waits for earlier write bursts to be split, or on its fence)
  answers SLVERR on every beat without the fabric. A strict read that waits for the failing write is always in this
  case.
* Older writes, and reads that already hold a tracker, finish normally.

A failure is presented at the port in cycle F, where F is the cycle the
failing completion is at ``fab_rxrsp``, the cycle the last data flit of a write
with a buffer double-bit error is at ``fab_txdat``, or the cycle a timeout
fires (which lies in the window given in `Timeouts`_). The bridge keeps these
limits:

* F+1 is the last cycle in which the bridge can pick an acknowledge of a write
  of the stream, or release a waiting strict read burst of the stream to be
  read from the fabric. Picks and releases for the stream resume only after
  the abort has marked every younger write. The marking is done by cycle F+4,
  one cycle later for each other failure whose abort is applied first, and a
  younger write whose request is not at the port by then never sends it.
* No acknowledge with commit for a younger write of the stream is at the port
  in cycle F+4 or later, until the stream is re-enabled. Commits up to F+3 are
  allowed, because the bridge may already have picked them. Writes accepted
  after the re-enable are not affected.
* An AW or AR of the stream accepted in cycle F+4 or later is answered without
  the fabric. For one accepted between F and F+3 the outcome is free within
  the rules above.
* ``S_STATUS`` reads CONTAINED from cycle F+4.
* ``irq`` is high by cycle F+16 when the failure's type is not masked.

Which younger writes reach the fabric before they are aborted, and whether an
early-mode B of a burst in flight is OKAY or SLVERR, depend on how far the
splitter had got, and the reference model must allow either. A later failure in a stream that is already
CONTAINED is logged and counted in the same way, aborts the writes younger
than itself, and leaves the stream CONTAINED.

Stream states
-------------

.. list-table::
   :header-rows: 1
   :widths: 18 10 72

   * - State
     - Code
     - New requests
   * - NORMAL
     - 0
     - Handled normally
   * - CONTAINED
     - 1
     - Answered without the fabric
   * - DRAINING
     - 2
     - Answered without the fabric, nothing logged

A failure moves a NORMAL or DRAINING stream to CONTAINED. The drain command
moves a NORMAL stream to DRAINING and is ignored in the other states. The
re-enable command moves a CONTAINED or DRAINING stream to NORMAL at once. When
both command bits are written together, re-enable is taken. A failure in the
same cycle as a command wins.

Drain affects only requests accepted from then on. Operations in flight finish
normally. Re-enable does not undo anything already decided: marked bursts,
aborted writes and reads already answered SLVERR keep their outcome. A command
takes effect within 3 cycles of the APB access that writes it, and a request
accepted in that window may see the old or the new state.

Software is expected to wait for the stream's idle bit before re-enabling. A
re-enable before that is allowed, with two consequences: bursts accepted within
16 cycles of a failure can still be marked by its abort, and a late failure of
an older, already aborted write contains the stream again and aborts the
writes accepted after the re-enable.

A stream is idle when it has no accepted burst whose response has not been
completed and no tracker, including a timed-out tracker that waits for late
messages. The idle bit follows this with a delay of up to 4 cycles.

Timeouts
--------

Each stream has a timeout ``S_TIMEOUT`` of T ticks of 256 cycles. T = 0
disables timeouts of the stream. Every tracker is watched from the cycle its
line op is ready to issue. A write is ready once the last W beat of its line op
is in the write buffer, and a read once its line op has been split, which is
after its fence has cleared. The tracker is armed when it becomes ready, even
if an older operation on its line still holds it, and armed again in the cycle
its request is first sent. Each arming takes the value of T at that time, and
a resend does not re-arm. A write is watched until its completion arrives, and
a read until its last data flit arrives. A tracker of a stream whose
``S_TIMEOUT`` is 0 when it is checked does not time out. Neither does a tracker
armed while ``S_TIMEOUT`` was 0, until it is armed again.

With the request first at the port in cycle t0 and T > 0:

* a tracker whose completion (write) or last data flit (read) is at the port
  before cycle t0 + 256·T never times out,
* a tracker still waiting in cycle t0 + 256·(T+2) + N + 2 has timed out, with N
  equal to ``NUM_WR_TRACKERS`` for a write and ``NUM_RD_TRACKERS`` for a read.

A tracker that has not sent its request is timed from the cycle t1 in which it
became ready. It does not time out before t1 + 256·T, and one still unsent in
cycle t1 + 256·(T+2) + N + 3 has timed out. The ports do not show t1 and give
no later bound for it. It is no earlier than the handshake of the line op's
last W beat for a write, or of the AR for a read.

In between, either outcome is allowed. A response that the bridge sees in the
cycle its timeout fires wins, and the timeout is dropped.

A timed-out write fails. If its request was sent, it stays, takes its grant or
retry, sends its data and waits for its completion (of any status), then
acknowledges abort. If not, the request is never sent and the write is dropped
at once, so a late-mode B no longer waits for it and is SLVERR. A timeout of a
write that was already aborted is a failure too, and it contains the stream
again if the stream was re-enabled since.

A timed-out read answers SLVERR on every beat of the line, with RDATA zero and
RUSER all ones, when the line's turn comes. If its request was sent, its
tracker stays until all its late flits have arrived, which are then discarded
without a record, and the line stays in flight until then. If not, the
request is never sent.

A tracker that timed out before its request keeps its place on its line. It
leaves once every older operation on the line has finished, and the next
operation on the line then goes as if it had finished. A tracker whose late
messages never come is never freed, and neither is any tracker queued behind it
on its line, but each of those is answered by its own timeout.

Every timeout is an event of type ``ERR_WR_TIMEOUT`` or ``ERR_RD_TIMEOUT``,
whether the request was sent or not. Its record carries the tracker's stream,
fabric tag and line address.

Error log, counters and interrupt
---------------------------------

Every event of types 0 to 12 sets its ``INT_STATUS`` bit, counts in
``COUNTER[type]`` (32 bits, saturating) and is written as a record into the
error log, a 16-entry FIFO read through ``LOG_HEAD0`` to ``LOG_HEAD2`` and
popped by ``LOG_POP``. Events of types 0 to 9 of a stream below ``NUM_STREAMS``
also count in that stream's error count (16 bits, saturating).

.. list-table:: Log record
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Contents
   * - type
     - Event type, 0 to 12
   * - stream
     - Stream of the request (for ``ERR_STREAM_RANGE`` the AxUSER value)
   * - tag valid
     - 1 when the event belongs to a tracker
   * - fabric tag
     - Fabric tag of that tracker, 0 when tag valid is 0
   * - line address
     - Line address of that tracker, 0 when tag valid is 0

Tag valid is 0 for ``ERR_STREAM_RANGE`` and for a message whose tag is outside
every tracker. Such a message, and a credit grant from a slice of
``NUM_SLICES`` or more, has no stream of its own, so its record carries
stream 0 and it counts in the error count of stream 0. The stream and line address of a record are those the tracker
held when the event happened, even if the record waits and the tracker is
reused before it enters the log. For ``ERR_PROTOCOL`` with a tag inside the
tracker range they are those of the tracker the tag names, which are only
meaningful while that tracker holds a line op.

Records of one type enter the log in event order. The order between records of
different types is free. When events come faster than the log takes them, or
the log is full, a record can be lost. A lost record is counted in
``LOG_OVERFLOW`` and sets ``INT_STATUS`` bit 15, and it is still counted in
``COUNTER`` and the error count. When no counter has saturated, the sum of the
counters equals the records popped, plus those in the log, plus
``LOG_OVERFLOW``. No record is lost while the log has a free entry and error
events are at least 16 cycles apart.

``irq`` is high while any bit of ``INT_STATUS & ~INT_MASK`` is set, one cycle
after the bit changes. For an event caused by a message at a fabric input, the
status bit is set, and ``irq`` is high if the bit is unmasked, no later than 16
cycles after the message is at the port.

Registers
=========

The APB4 slave has zero wait states. PREADY is high in every cycle after reset,
so every access completes in its first access-phase cycle. PRDATA and PSLVERR
are valid in that cycle, and a write takes effect at its end. PPROT is ignored.

Access rules:

* An access to an undefined address, or with PADDR[1:0] not zero, gets PSLVERR
  and has no effect. PRDATA is then zero.
* A write to a read-only register gets PSLVERR and has no effect.
* A read of a write-only register returns zero without an error.
* A write to a read-write register updates only the bytes whose PSTRB bit is
  set. A write to ``INT_CLEAR`` or ``S_CMD`` acts only on bits in enabled
  bytes. Any write to ``LOG_POP`` pops, whatever PSTRB holds.
* Reserved bits read as zero and ignore writes.

.. list-table:: Register map
   :header-rows: 1
   :widths: 14 18 8 14 46

   * - Address
     - Name
     - Access
     - Reset
     - Contents
   * - 0x000
     - ``ID``
     - RO
     - 0x4D4B4301
     - Block identification
   * - 0x004
     - ``PARAM0``
     - RO
     - build
     - [7:0] ``NUM_WR_TRACKERS``, [15:8] ``NUM_RD_TRACKERS``,
       [23:16] ``NUM_STREAMS``, [31:24] ``NUM_SLICES``
   * - 0x008
     - ``PARAM1``
     - RO
     - build
     - [15:0] ``DATA_WIDTH``, [23:16] address width 48, [31:24] ID width 10
   * - 0x010
     - ``INT_STATUS``
     - RO
     - 0
     - [12:0] one bit per event type, [15] log overflow
   * - 0x014
     - ``INT_MASK``
     - RW
     - 0x00001C00
     - [15] and [12:0], a 1 masks the matching status bit. Bits 13 and 14
       have no status bit and read 0
   * - 0x018
     - ``INT_CLEAR``
     - WO
     - \-
     - [15:0] writing 1 clears the status bit
   * - 0x020
     - ``LOG_STATUS``
     - RO
     - 0
     - [0] log not empty, [15:8] records in the log, 0 to 16
   * - 0x024
     - ``LOG_HEAD0``
     - RO
     - 0
     - [3:0] type, [12:8] stream, [16] tag valid, [31:24] fabric tag
   * - 0x028
     - ``LOG_HEAD1``
     - RO
     - 0
     - Line address [31:0]
   * - 0x02C
     - ``LOG_HEAD2``
     - RO
     - 0
     - [9:0] line address [41:32]
   * - 0x030
     - ``LOG_POP``
     - WO
     - \-
     - Any write removes the oldest record
   * - 0x034
     - ``LOG_OVERFLOW``
     - RO
     - 0
     - Records lost, 32 bits, saturating
   * - 0x040 + 4t
     - ``COUNTER[t]``
     - RO
     - 0
     - Events of type t (t = 0 to 12), 32 bits, saturating
   * - 0x100 + 32s
     - ``S_CTRL[s]``
     - RW
     - 0
     - [0] B mode, 0 early, 1 late
   * - 0x104 + 32s
     - ``S_TIMEOUT[s]``
     - RW
     - 64
     - [15:0] timeout in ticks of 256 cycles, 0 disables
   * - 0x108 + 32s
     - ``S_STATUS[s]``
     - RO
     - 0x00000010
     - [1:0] state, [4] idle, [31:16] error count
   * - 0x10C + 32s
     - ``S_ERR_COUNT[s]``
     - RO
     - 0
     - [15:0] error count
   * - 0x110 + 32s
     - ``S_CMD[s]``
     - WO
     - \-
     - [0] drain, [1] re-enable

The stream registers exist for s below ``NUM_STREAMS``. Every other address,
including offsets 0x14 to 0x1C of a stream block, is undefined.

``LOG_HEAD0`` to ``LOG_HEAD2`` read zero while the log is empty, and a pop of an
empty log has no effect. An event that arrives in the same cycle as a write of
1 to its ``INT_CLEAR`` bit leaves the bit set. Bits 13 and 14 of
``INT_STATUS`` are always 0. All counters are cleared only by reset.

Reset
=====

While ``rst_n`` is low:

* AWREADY, WREADY, ARREADY and PREADY are low, and BVALID, RVALID, every
  fabric valid output, every fabric credit output and ``irq`` are low.
* Inputs are ignored, including fabric credit inputs.

Reset clears every tracker and burst, every credit counter and retry list,
returns every stream to NORMAL, sets every register to its reset value, and
empties the error log and clears every counter. Nothing that was in flight is
answered after reset.

The fabric link is reset together with the block, and the home must meet its
link reset obligation (see `Obligations of the home`_). From cycle 1 after
reset:

* AWREADY, ARREADY and PREADY are high, so an AW or AR presented in cycle 1,
  and an APB access phase in cycle 1, complete in cycle 1.
* The bridge starts handing out its RX credits in cycle 1.
* The bridge sends no fabric request until the home has returned a credit for
  its lane, which takes at least one cycle after reset.

Where requests meet
===================

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Outcome
   * - Two writes to one line in one stream
     - The older is acknowledged before the younger sends its request (same
       cycle allowed). With both strict, they commit in age order.
   * - Two writes to one line in different streams
     - AW order. The younger sends its request in the cycle of the older's
       acknowledge or later. Commit order across streams is otherwise free.
   * - A read and a write crossing on one line
     - Never in flight together. A strict read of the same stream from an AR
       accepted after the AW goes after the write, so it returns the new data
       if the write commits. In every other case the order is free.
   * - Same AXI ID across streams and modes
     - B in AW order and R in AR order, whatever the stream, B mode or
       relaxed bit. A fast burst waits for the response of an older burst of
       the same ID.
   * - A retry and its credit grant
     - Either order. The resend goes out once both have arrived, with
       reserved set and no lane credit.
   * - A timeout and its late response in one cycle
     - The response wins. At the port, the window in `Timeouts`_ applies.
   * - A failure while later bursts of the stream are still being split
     - Line ops split after the abort take no tracker and answer SLVERR. Line
       ops split before it are aborted writes or normal reads.
   * - Drain with operations in flight
     - They finish normally. Only new requests are answered SLVERR.
   * - Re-enable with operations in flight
     - The stream is NORMAL at once. Operations keep the outcome already
       decided, and a read answered SLVERR by containment stays SLVERR.
   * - An AW and an AR in one cycle
     - The write counts as earlier for the fence and for the line hazard.
   * - A write fails while a younger relaxed write of its stream holds an OK
       completion
     - The relaxed write commits if its acknowledge is at the port by cycle
       F+3, and otherwise acknowledges abort.
   * - A second failure in a CONTAINED stream
     - Logged and counted. It aborts the writes younger than itself, and the
       stream stays CONTAINED.
   * - A retried write older than successors that already hold completions
     - The successors wait. The resend, its data and completion let the older
       write commit, and the successors commit after it in order.
   * - A failure after every younger write has completed
     - The younger writes are acknowledged with abort, unless committed
       within the limit of `Write failure`_.
   * - A partial write with a write buffer double-bit error
     - Only chunks with strobed bytes are checked. The flit carries poison on
       the bad chunks and the write fails.

Protocol models
===============

The completion, retry and abort protocol and the commit pipeline were
model-checked with rumur. What the models found, what their writer had to
decide, and what they leave out are given in the document *Protocol models*.
