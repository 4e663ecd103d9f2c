=========================
Mackerel home interface
=========================

Mackerel home (``mkc_home``) is one slice of the point of coherence for the CPU
cluster's memory. It serializes every transaction on a line, tracks in a snoop
filter which CPU caches hold the line, snoops them when another requester needs
the line, and reads and writes memory. Its requesters are up to eight caching
agents on the CPU ports and one I/O coherence bridge on the I/O port. A system
has one home per slice (eight in the default SoC), and each home serves the
lines that the slice hash sends to it.

This document gives what can be seen at the ports and registers. A reference
model written from it alone must predict every message, memory burst and
register value, or name the set of outcomes that are allowed. Where a rule
leaves a choice to the home, the text says so.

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
     - Width of a data flit on every port and of memory AXI data
   * - ``NUM_CPU_PORTS``
     - 4
     - 1 to 8
     - Caching agents, one presence bit each
   * - ``HOME_TRACKERS``
     - 64
     - 8 to 128
     - Trackers for bridge reads and caching requests, at least
       ``NUM_CPU_PORTS`` + 3
   * - ``IO_WRITE_TRACKERS``
     - 64
     - 8 to 128
     - Trackers for bridge writes, at least ``IO_WRITE_TAGS``
   * - ``IO_WRITE_TAGS``
     - 64
     - 8 to 128
     - Write tags of the bridge (its ``NUM_WR_TRACKERS``)
   * - ``EVICT_TRACKERS``
     - 4
     - 1 to 4
     - Trackers for back-invalidation of snoop filter victims
   * - ``SF_SETS``
     - 1024
     - 4 to 2048
     - Snoop filter sets, a power of two
   * - ``SF_WAYS``
     - 8
     - 1 to 16
     - Snoop filter ways
   * - ``NUM_SLICES``
     - 8
     - 1, 2, 8
     - Slices in the system, read back in ``PARAM1`` only

A line is 64 bytes and its line address is the byte address shifted right by
6 (bits [47:6], 42 bits). A line is one flit at 512 bits and two at 256 bits.
We call each ``DATA_WIDTH`` part of a line a row. At 256 bits row 0 holds
bytes 0 to 31 and row 1 bytes 32 to 63. Within a row, byte i is at bits
[8i+7:8i] and mask or strobe bit i covers it, and poison bit k covers the
64-bit chunk at bits [64k+63:64k]. ``STRB_W`` is ``DATA_WIDTH/8`` and
``POISON_W`` is ``DATA_WIDTH/64``.

There is exactly one I/O port. Two bridges on one home could each hold a line
blocked until an acknowledge that waits on the other's line, and only a
timeout would break that. A second bridge needs homes of its own or a change
to the fabric protocol.

Clock, reset and cycles
=======================

The home has one clock, ``clk`` (333 MHz), and one active-low asynchronous
reset, ``rst_n``, which must be released synchronously to ``clk``. The I/O
port has a link reset of its own, ``io_link_rst_n``, synchronous to ``clk``,
which is how the home sees a reset of the bridge. It must be low in every cycle
in which the bridge's ``rst_n`` is low, and the bridge's ``rst_n`` must then be
asserted synchronously to ``clk``. Caching agents have no link reset, because
a cache that loses its contents without writing them back cannot be recovered
by the home.

We count time in cycles of ``clk``. A signal is at the port in cycle n when it
holds its value through cycle n and is sampled at the rising edge that ends
that cycle. Cycle 1 after a reset is the cycle that begins with the first
rising edge at which the reset input is high. Section `Resets`_ gives what
each reset does.

Ports
=====

The message struct types are defined in the package ``mkc_fabric_pkg``, shared
with the bridge, and their fields are given in `Caching port messages`_ and in
*Mackerel-IOCU interface*, section "Messages". Per-port arrays are indexed by
CPU port number p, 0 to ``NUM_CPU_PORTS``-1. Directions are named from the
home: rx is into the home and tx out of it.

.. list-table:: Clock, reset, strap and interrupts
   :header-rows: 1
   :widths: 28 8 22 42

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
     - Main reset, asynchronous, active low
   * - ``io_link_rst_n``
     - in
     - 1
     - Link reset of the I/O port, synchronous to ``clk``, active low
   * - ``slice_id``
     - in
     - 3
     - Slice number of this home, static
   * - ``irq``
     - out
     - 1
     - Error interrupt, active-high level
   * - ``irq_fatal``
     - out
     - 1
     - Fatal error interrupt, active-high level

.. list-table:: I/O port, bridge to home
   :header-rows: 1
   :widths: 28 8 22 42

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``io_rxreq_rd_valid``
     - in
     - 1
     - Request, read lane
   * - ``io_rxreq_rd``
     - in
     - 58 (``mkc_fab_req_t``)
     - read-snapshot or read-no-snoop
   * - ``io_rxreq_rd_credit``
     - out
     - 1
     - One read lane credit returned
   * - ``io_rxreq_wr_valid``
     - in
     - 1
     - Request, write lane
   * - ``io_rxreq_wr``
     - in
     - 58 (``mkc_fab_req_t``)
     - write-full, write-partial or write-no-snoop
   * - ``io_rxreq_wr_credit``
     - out
     - 1
     - One write lane credit returned
   * - ``io_rxrsp_valid``
     - in
     - 1
     - Completion acknowledge
   * - ``io_rxrsp``
     - in
     - 12 (``mkc_fab_ack_t``)
     - Acknowledge, commit or abort
   * - ``io_rxrsp_credit``
     - out
     - 1
     - One response credit returned
   * - ``io_rxdat_valid``
     - in
     - 1
     - Write data flit
   * - ``io_rxdat``
     - in
     - 13 (``mkc_fab_wdat_t``)
     - Flit header
   * - ``io_rxdat_data``
     - in
     - ``DATA_WIDTH``
     - One row of the line
   * - ``io_rxdat_mask``
     - in
     - ``STRB_W``
     - Byte mask of the row
   * - ``io_rxdat_poison``
     - in
     - ``POISON_W``
     - Poison per 8 bytes of the row
   * - ``io_rxdat_credit``
     - out
     - 1
     - One data credit returned

.. list-table:: I/O port, home to bridge
   :header-rows: 1
   :widths: 28 8 22 42

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``io_txreq_valid``
     - out
     - 1
     - Request to the bridge
   * - ``io_txreq``
     - out
     - 12 (``mkc_fab_rxreq_t``)
     - Data-buffer grant or credit grant
   * - ``io_txreq_credit``
     - in
     - 1
     - One request credit returned by the bridge
   * - ``io_txrsp_valid``
     - out
     - 1
     - Response to the bridge
   * - ``io_txrsp``
     - out
     - 14 (``mkc_fab_rxrsp_t``)
     - Completion or retry
   * - ``io_txrsp_credit``
     - in
     - 1
     - One response credit returned by the bridge
   * - ``io_txdat_valid``
     - out
     - 1
     - Read data flit
   * - ``io_txdat``
     - out
     - 11 (``mkc_fab_rdat_t``)
     - Flit header
   * - ``io_txdat_data``
     - out
     - ``DATA_WIDTH``
     - One row of the line
   * - ``io_txdat_poison``
     - out
     - ``POISON_W``
     - Poison per 8 bytes of the row
   * - ``io_txdat_credit``
     - in
     - 1
     - One data credit returned by the bridge

.. list-table:: CPU ports, agent to home (one element per port)
   :header-rows: 1
   :widths: 28 8 22 42

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``cpu_rxreq_valid``
     - in
     - 1 × ``NUM_CPU_PORTS``
     - Request
   * - ``cpu_rxreq``
     - in
     - 57 (``mkc_chi_req_t``) × ``NUM_CPU_PORTS``
     - ReadShared, ReadUnique, CleanUnique, WriteBack or Evict
   * - ``cpu_rxreq_credit``
     - out
     - 1 × ``NUM_CPU_PORTS``
     - One request credit returned
   * - ``cpu_rxrsp_valid``
     - in
     - 1 × ``NUM_CPU_PORTS``
     - Response
   * - ``cpu_rxrsp``
     - in
     - 15 (``mkc_chi_rsp_t``) × ``NUM_CPU_PORTS``
     - Snoop response or completion acknowledge
   * - ``cpu_rxrsp_credit``
     - out
     - 1 × ``NUM_CPU_PORTS``
     - One response credit returned
   * - ``cpu_rxdat_valid``
     - in
     - 1 × ``NUM_CPU_PORTS``
     - Data flit
   * - ``cpu_rxdat``
     - in
     - 15 (``mkc_chi_wdat_t``) × ``NUM_CPU_PORTS``
     - Flit header, snoop data or WriteBack data
   * - ``cpu_rxdat_data``
     - in
     - ``DATA_WIDTH`` × ``NUM_CPU_PORTS``
     - One row of the line
   * - ``cpu_rxdat_poison``
     - in
     - ``POISON_W`` × ``NUM_CPU_PORTS``
     - Poison per 8 bytes of the row
   * - ``cpu_rxdat_credit``
     - out
     - 1 × ``NUM_CPU_PORTS``
     - One data credit returned

.. list-table:: CPU ports, home to agent (one element per port)
   :header-rows: 1
   :widths: 28 8 22 42

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``cpu_txreq_valid``
     - out
     - 1 × ``NUM_CPU_PORTS``
     - Request to the agent
   * - ``cpu_txreq``
     - out
     - 57 (``mkc_chi_rxreq_t``) × ``NUM_CPU_PORTS``
     - Snoop, data-buffer grant or credit grant
   * - ``cpu_txreq_credit``
     - in
     - 1 × ``NUM_CPU_PORTS``
     - One request credit returned by the agent
   * - ``cpu_txrsp_valid``
     - out
     - 1 × ``NUM_CPU_PORTS``
     - Response to the agent
   * - ``cpu_txrsp``
     - out
     - 14 (``mkc_chi_rxrsp_t``) × ``NUM_CPU_PORTS``
     - Completion or retry
   * - ``cpu_txrsp_credit``
     - in
     - 1 × ``NUM_CPU_PORTS``
     - One response credit returned by the agent
   * - ``cpu_txdat_valid``
     - out
     - 1 × ``NUM_CPU_PORTS``
     - Read data flit
   * - ``cpu_txdat``
     - out
     - 16 (``mkc_chi_rdat_t``) × ``NUM_CPU_PORTS``
     - Flit header with status and granted state
   * - ``cpu_txdat_data``
     - out
     - ``DATA_WIDTH`` × ``NUM_CPU_PORTS``
     - One row of the line
   * - ``cpu_txdat_poison``
     - out
     - ``POISON_W`` × ``NUM_CPU_PORTS``
     - Poison per 8 bytes of the row
   * - ``cpu_txdat_credit``
     - in
     - 1 × ``NUM_CPU_PORTS``
     - One data credit returned by the agent

.. list-table:: Memory port, AXI4 master
   :header-rows: 1
   :widths: 28 8 22 42

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``mem_awvalid``
     - out
     - 1
     - Write address valid
   * - ``mem_awready``
     - in
     - 1
     - Write address ready
   * - ``mem_awid``
     - out
     - 9
     - Tracker identity
   * - ``mem_awaddr``
     - out
     - 48
     - Byte address of the line
   * - ``mem_awlen``
     - out
     - 8
     - Beats minus one
   * - ``mem_awsize``
     - out
     - 3
     - Bytes per beat, log2
   * - ``mem_awburst``
     - out
     - 2
     - INCR (1)
   * - ``mem_wvalid``
     - out
     - 1
     - Write data valid
   * - ``mem_wready``
     - in
     - 1
     - Write data ready
   * - ``mem_wdata``
     - out
     - ``DATA_WIDTH``
     - One row of the line
   * - ``mem_wstrb``
     - out
     - ``STRB_W``
     - Byte strobes
   * - ``mem_wlast``
     - out
     - 1
     - Last beat of the burst
   * - ``mem_wuser``
     - out
     - ``POISON_W``
     - Poison per 8 bytes
   * - ``mem_bvalid``
     - in
     - 1
     - Write response valid
   * - ``mem_bready``
     - out
     - 1
     - Write response ready
   * - ``mem_bid``
     - in
     - 9
     - Tracker identity
   * - ``mem_bresp``
     - in
     - 2
     - Write response
   * - ``mem_arvalid``
     - out
     - 1
     - Read address valid
   * - ``mem_arready``
     - in
     - 1
     - Read address ready
   * - ``mem_arid``
     - out
     - 9
     - Tracker identity
   * - ``mem_araddr``
     - out
     - 48
     - Byte address of the line
   * - ``mem_arlen``
     - out
     - 8
     - Beats minus one
   * - ``mem_arsize``
     - out
     - 3
     - Bytes per beat, log2
   * - ``mem_arburst``
     - out
     - 2
     - INCR (1)
   * - ``mem_rvalid``
     - in
     - 1
     - Read data valid
   * - ``mem_rready``
     - out
     - 1
     - Read data ready
   * - ``mem_rid``
     - in
     - 9
     - Tracker identity
   * - ``mem_rdata``
     - in
     - ``DATA_WIDTH``
     - One row of the line
   * - ``mem_rresp``
     - in
     - 2
     - Read response
   * - ``mem_rlast``
     - in
     - 1
     - Last beat of the burst
   * - ``mem_ruser``
     - in
     - ``POISON_W``
     - Poison per 8 bytes

.. list-table:: APB4 slave
   :header-rows: 1
   :widths: 28 8 22 42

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

I/O port
========

The I/O port is the home side of the bridge's fabric port, exactly as given in
*Mackerel-IOCU interface*, section "Fabric port": channels, credits, messages
and bit positions, slice hash, tags, write and read transactions, retry and
credit grant. Names differ only in direction. The bridge's ``fab_txreq_rd`` is
the home's ``io_rxreq_rd``, its ``fab_rxreq`` the home's ``io_txreq``, and so
on. The home ignores the relaxed and slice fields of what it receives and sets
the slice field of every message it sends to ``slice_id``.

The home meets every obligation that section places on it, as follows.

* Each write request gets exactly one data-buffer grant or retry, and each
  read request its data flits or one retry (see `Flows`_ and `Retry and credit
  grant`_).
* Each retry is followed by exactly one credit grant, and a resend is always
  accepted, because a tracker is reserved for it before its grant is sent.
* After a write completion the line is blocked to every other requester until
  the acknowledge, and longer while memory is written. An abort restores the
  previous contents (see `Bridge writes`_).
* A grant or completion for the bridge never waits on a line the bridge holds
  blocked, except that a bridge request for the blocked line waits for that
  line's acknowledge. Bridge writes have a tracker pool of their own, and a
  snoop filter victim is never a line with a transaction (see `Serialization
  and the snoop filter`_).
* A bridge request that carries a tag whose acknowledge the home has not yet
  received waits for that acknowledge before it is served.
* On a link reset the home applies every acknowledge it has received and
  abandons every other transaction of the bridge before it returns its
  initial credits (see `Link reset of the I/O port`_).

The home relies in turn on the bridge keeping the rules of that section. The
requester model of the testbench checks and keeps them:

* It consumes every message the home sends and returns its credit.
* It sends the data flits of every granted write, beat 0 first, and exactly
  one acknowledge for every completion, including writes it has aborted or
  timed out.
* It sends a request for a line only after every earlier operation of its own
  on the line has finished (a write acknowledged, a read with all its data
  in), so it never reads a line it holds blocked.
* Its write tags are below ``IO_WRITE_TAGS``, and it reuses a tag only after
  the tag's transaction has been answered (and acknowledged, for a write).
  Its read tags are ``IO_WRITE_TAGS`` or above, so a read and a write never
  carry the same tag value.
* It resends each refused request, with reserved set, on the credit grant
  that matches it in refusal order.

Caching port
============

A caching port has the same three credited channels in each direction as the
I/O port, with the same credit rules and the same retry and credit grant. Each
channel carries at most one message per cycle, qualified by its valid bit.
There is no ready signal. Requests name the agent's tag, snoops name the
home's tracker, and every other message names one of the two.

.. list-table::
   :header-rows: 1
   :widths: 18 16 66

   * - Direction
     - Channel
     - Messages
   * - Agent to home
     - Request
     - ReadShared, ReadUnique, CleanUnique, WriteBack, Evict
   * - Agent to home
     - Response
     - snoop response (I or S, data follows or not), completion acknowledge
   * - Agent to home
     - Data
     - snoop data, WriteBack data (full line, poison per 8 bytes)
   * - Home to agent
     - Request
     - SnpShared, SnpUnique, SnpOnce, data-buffer grant, credit grant
   * - Home to agent
     - Response
     - completion (OK, data error, non-data error), retry
   * - Home to agent
     - Data
     - read data with the granted state (S, UC, UD) and its status

Caching port messages
---------------------

Packed struct fields are listed from the most significant bit, and the tables
give the bit positions in the port vector.

.. list-table:: ``mkc_chi_req_t``, 57 bits, agent request channel
   :header-rows: 1
   :widths: 16 12 72

   * - Bits
     - Field
     - Meaning
   * - [56:54]
     - opcode
     - 0 ReadShared, 1 ReadUnique, 2 CleanUnique, 3 WriteBack, 4 Evict
   * - [53]
     - reserved
     - 1 for a resend on a credit the home reserved
   * - [52:50]
     - slice
     - Home slice, ignored by the home
   * - [49:42]
     - tag
     - Agent tag of the request
   * - [41:0]
     - line_addr
     - Line address

.. list-table:: ``mkc_chi_rsp_t``, 15 bits, agent response channel
   :header-rows: 1
   :widths: 16 12 72

   * - Bits
     - Field
     - Meaning
   * - [14]
     - kind
     - 0 snoop response, 1 completion acknowledge
   * - [13]
     - shared
     - Snoop response: 1 the agent keeps the line in S, 0 it is left in I.
       Ignored in the response to a SnpOnce
   * - [12]
     - data
     - Snoop response: 1 snoop data follows on the data channel
   * - [11:9]
     - slice
     - Ignored by the home
   * - [8:0]
     - id
     - Snoop response: the tracker named by the snoop. Acknowledge: the
       agent tag in [7:0], with [8] zero

.. list-table:: ``mkc_chi_wdat_t``, 15 bits, agent data channel header
   :header-rows: 1
   :widths: 16 12 72

   * - Bits
     - Field
     - Meaning
   * - [14]
     - kind
     - 0 snoop data, 1 WriteBack data
   * - [13:11]
     - slice
     - Ignored by the home
   * - [10:2]
     - id
     - Snoop data: the tracker named by the snoop. WriteBack data: the
       agent tag in [9:2], with [10] zero
   * - [1]
     - beat
     - Row of the line, always 0 at 512 bits
   * - [0]
     - last
     - Last flit of the line

.. list-table:: ``mkc_chi_rxreq_t``, 57 bits, home request channel
   :header-rows: 1
   :widths: 16 12 72

   * - Bits
     - Field
     - Meaning
   * - [56:54]
     - kind
     - 0 SnpShared, 1 SnpUnique, 2 SnpOnce, 3 data-buffer grant, 4 credit
       grant
   * - [53:51]
     - slice
     - ``slice_id``
   * - [50:42]
     - id
     - Snoop: the home tracker. Data-buffer grant: the agent tag in [49:42],
       with [50] zero. Credit grant: zero
   * - [41:0]
     - line_addr
     - Snoop: line address. Zero in a grant

.. list-table:: ``mkc_chi_rxrsp_t``, 14 bits, home response channel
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
     - 0 OK, 1 data error, 2 non-data error. Zero in a retry
   * - [10:8]
     - slice
     - ``slice_id``
   * - [7:0]
     - tag
     - Agent tag of the request

.. list-table:: ``mkc_chi_rdat_t``, 16 bits, home data channel header
   :header-rows: 1
   :widths: 16 12 72

   * - Bits
     - Field
     - Meaning
   * - [15:14]
     - status
     - 0 OK, 1 data error, 2 non-data error
   * - [13:12]
     - state
     - Granted state: 0 S, 1 unique clean (UC), 2 unique dirty (UD). Zero
       with a non-data error
   * - [11:9]
     - slice
     - ``slice_id``
   * - [8:1]
     - tag
     - Agent tag of the request
   * - [0]
     - beat
     - Row of the line, always 0 at 512 bits

.. list-table:: Tracker identity, 9 bits
   :header-rows: 1
   :widths: 16 12 72

   * - Bits
     - Field
     - Meaning
   * - [8:7]
     - kind
     - 0 home tracker, 1 bridge write tracker, 2 eviction tracker
   * - [6:0]
     - index
     - Tracker number within its pool

A snoop names the tracker by this identity. The memory AXI ID uses the same
encoding, so it is 9 bits wide, because 128 home trackers, 128 bridge write
trackers and 4 eviction trackers do not fit in 8.

Beside each data header travel the row (``*_data``) and its poison
(``*_poison``). An agent sends a line's flits beat 0 first, with last set on
the final flit (beat 0 at 512 bits, beat 1 at 256 bits), and does not
interleave them with another line's flits on its data channel. The home sends
the flits of one line in either order and may interleave them with other
lines' flits, as on the I/O port.

Credits
-------

After ``rst_n`` both sides hold zero credits. Each receiver then hands out its
initial credits, one per cycle in which its credit output is high, and returns
one for every message it takes. The home hands out 8 credits on each of its rx
channels of every port (both request lanes, response and data of the I/O
port, request, response and data of each CPU port), after reset and, on the
I/O port, after each link reset, at the times given in `Resets`_. A resend on
a reserved credit takes no request credit.

The home's tx credit counters are 8 bits per channel and port. The bridge
hands out 8 per channel. A caching agent must hand out at least 1 and at most
255 per channel. The home sends nothing without a credit.

Obligations of a caching agent
------------------------------

The home relies on the following. The agent model of the testbench checks and
keeps them, and the home's outcomes are not specified for an agent that breaks
them.

* It consumes every message the home sends and returns its credit, so the
  home's tx channels never back up.
* It answers every snoop with exactly one snoop response. The response waits
  for nothing but its own credits, never for a request of the agent.
* A snoop response reports the state the agent is left in. SnpShared leaves
  S, SnpUnique leaves I, and SnpOnce leaves the state as it was. An agent that
  no longer holds the line answers I. An agent with a WriteBack or Evict
  outstanding for the line answers SnpShared and SnpUnique with I.
* A dirty line goes with the response as snoop data, including a line whose
  WriteBack is outstanding. After SnpOnce the line stays dirty at the agent.
  Only a dirty line is sent, so an agent in S never sends snoop data. The
  data flits are sent in the cycle of the response or later.
* It sends the completion acknowledge for ReadShared, ReadUnique and
  CleanUnique as soon as the last data flit (or the completion of a
  CleanUnique) has arrived, with no other condition. The acknowledge is sent
  whatever the status.
* It has at most one request outstanding per line, from the request until
  the acknowledge it sends or the completion it receives. Its next request for
  the line comes no earlier than the cycle after that acknowledge. It gives a
  line up only with Evict (clean) or WriteBack (dirty), never silently.
* It sends WriteBack data only after the data-buffer grant for it has
  arrived, and a WriteBack that is completed without a grant sends no data.
* It keeps a refusal list and a grant count for the home as the bridge does.
  A refused request is resent, with reserved set, on the credit grant that
  matches it.
* It installs a line only as the granted state says (see `Answers to a
  caching agent`_).

The home gives the agent in return:

* Every request gets exactly one retry or its answer: data flits for
  ReadShared, ReadUnique and a CleanUnique from a non-holder, a completion
  for a CleanUnique from a holder, Evict and a WriteBack from a non-holder,
  and a data-buffer grant followed by a completion for a WriteBack from a
  holder.
* Each retry is followed by exactly one credit grant, and a resend is always
  accepted.
* At most one agent holds a line unique, and the data handed to an agent is
  the line's latest value in the order of `Line order`_.
* A snoop names a line the agent holds or has just given up, never a line the
  filter does not list for it, and never the requester's own line for its own
  request.

Memory port
-----------

The memory port is an AXI4 master. Every burst is one line: INCR, length 0 at
512 bits and 1 at 256 bits (row 0 first), size log2(``DATA_WIDTH``/8), address
the line address shifted left by 6. The ID is the identity of the tracker that
owns the burst. The port has no AxLOCK, AxCACHE, AxPROT, AxQOS or AxREGION
output, and issues no exclusive access.

* A write sends its W beats in AW order and never before its AW. WSTRB gives
  the bytes written and WUSER the poison of each 8 bytes. A memory is expected
  to keep one poison bit per 8 bytes and take the WUSER bit of every chunk
  with a strobed byte.
* A read takes the line's data and poison (RUSER) from its beats. Beats of
  different IDs may interleave.
* A response of 0 (OKAY) or 1 (EXOKAY) is OK, 2 (SLVERR) is a data error and
  3 (DECERR) a non-data error.
* At most one burst per line is outstanding, and the next transaction on a
  line issues its burst only after the previous burst's last R beat or B has
  been taken. AXI orders nothing between a write and a later read of one
  address with another ID, so the home keeps this order itself.
* ``mem_rready`` and ``mem_bready`` may be low for any number of cycles.
* After a B with SLVERR or DECERR the contents of the line in memory are not
  specified, and neither are those of a line whose write was open when
  ``rst_n`` was asserted.

Flows
=====

Every request becomes one transaction on one tracker. A transaction holds its
line from the cycle it leads the line's wait chain until its end point, and
then the next waiter on the line goes (see `Serialization and the snoop
filter`_). While it holds the line it reads the snoop filter entry, sends its
snoops, collects the responses, updates the entry and reads or writes memory.
Only the transaction that holds a line changes that line's entry, so the
filter never disagrees with a transaction in flight.

The entry lists the agents that hold the line (the presence vector) and a
unique bit. The unique bit is set when exactly one agent holds the line in UC
or UD, so the line may be dirty there. The filter keeps no dirty bit, so a
unique owner that answers a snoop with I and no data is not an error: its
line was clean, and the data comes from memory. An agent in S always holds
clean data, because a SnpShared that moves a dirty line to S writes it to
memory. Snoop data is therefore expected only from the agent that the entry
lists as unique owner. Every snoop response updates the entry with the state
it reports.

The home never snoops a requester for its own request. A holder is an agent
that the entry lists. The cases below are decided after the snoop filter
lookup, when the transaction leads the chain, so a request can change case
while it waits (see `Where requests meet`_).

Caching requests
----------------

.. list-table::
   :header-rows: 1
   :widths: 14 18 14 16 22 16

   * - Request
     - Snoop filter
     - Snoops
     - Memory
     - Answer
     - Ends at
   * - ReadShared, no other holder
     - Allocate an entry if there is none. Requester only, unique
     - None
     - Read
     - Data, UC
     - Acknowledge
   * - ReadShared, another agent unique
     - Add the requester, clear unique. The owner stays if it answers S
     - SnpShared to the owner
     - After the response: write the snoop data, or read if it had none
     - Data from the snoop or from memory, S
     - Acknowledge, and B of the write
   * - ReadShared, shared
     - Add the requester
     - None
     - Read
     - Data, S
     - Acknowledge
   * - ReadUnique
     - Requester only, unique
     - SnpUnique to every other holder
     - Read, unless the owner returned data
     - Data, UD with snoop data, else UC
     - Acknowledge
   * - CleanUnique from a holder
     - Requester only, unique
     - SnpUnique to every other holder
     - None
     - Completion
     - Acknowledge
   * - CleanUnique from a non-holder
     - As ReadUnique
     - As ReadUnique
     - As ReadUnique
     - As ReadUnique (data)
     - Acknowledge
   * - WriteBack from a holder
     - Remove the requester, free the entry when empty
     - None
     - Write the WriteBack data
     - Data-buffer grant, then completion with the status of B
     - Completion
   * - Evict from a holder
     - Remove the requester, free the entry when empty
     - None
     - None
     - Completion
     - Completion
   * - WriteBack or Evict from a non-holder
     - None
     - None
     - None
     - Completion, no grant
     - Completion

The data or completion that answers a ReadUnique or a CleanUnique goes out
only after every SnpUnique response of the transaction has arrived.

A ReadUnique (or CleanUnique from a non-holder) whose other holders are all
in S issues its memory read without waiting for the snoop responses. When
another agent is unique, the read is issued only after that owner's response,
and only if it carried no data. A ReadUnique from an agent already in S is
answered with data like any other. With no other holder it sends no snoop.

The data-buffer grant of a WriteBack is sent once the transaction leads the
chain and the lookup has found the requester listed. The home writes the full
line (every strobe set) with the poison of the WriteBack data, and sends the
completion after B with B's status. The requester is removed whatever the
status.

Answers to a caching agent
--------------------------

Read data goes out as one or two flits, each with its own status and poison
and the granted state. Data from memory carries the status of its beat and the
RUSER poison. Data from a snoop carries status OK and the poison it arrived
with.

* With every flit OK or data error, the line is granted in the given state and
  the filter lists the requester. A flit with data error has data that is not
  specified, and the agent must treat its line as poisoned.
* With any flit at non-data error, the line is not granted. The agent must not
  keep it, and the filter does not list the requester. Other holders are
  updated by their responses as usual. The state field of such a flit is 0.
* Every other flit of the line carries the state the line is granted in if no
  flit has a non-data error. A flit can leave before the status of the other
  row is known, so its state field does not tell the agent that the line is
  granted. The agent decides once every flit of the line is in.
* A CleanUnique completed with a non-data error leaves the requester in S.
* A WriteBack or Evict completion with any status ends the agent's hold on the
  line.

Bridge reads
------------

.. list-table::
   :header-rows: 1
   :widths: 16 18 18 22 12 14

   * - Request
     - Snoop filter
     - Snoops
     - Memory
     - Answer
     - Ends at
   * - read-snapshot, another agent unique
     - Unchanged
     - SnpOnce to the owner
     - Read after the response, unless it carried data
     - Data flits
     - Last data flit
   * - read-snapshot, otherwise
     - Unchanged
     - None
     - Read
     - Data flits
     - Last data flit
   * - read-no-snoop
     - Not read
     - None
     - Read
     - Data flits
     - Last data flit

SnpOnce leaves the owner's state and data as they were, and dirty snoop data is
forwarded to the bridge without a memory write. A read flit carries status and
poison as for a caching agent.

Bridge writes
-------------

A bridge write runs in these steps.

1. The request takes a write tracker (or is refused, see `Retry and credit
   grant`_). The data-buffer grant is sent as soon as the tracker is
   allocated, even while the line is held by another transaction.
2. The bridge sends the line's data flits. The home keeps two lines for the
   write: the new line, with the flit data, mask and poison, and the old line,
   which holds the dirty data a snoop returns and is empty otherwise.
3. When the write leads its line's chain, write-full and write-partial send
   SnpUnique to every holder, take the owner's snoop data into the old line
   and, after the last response, free the entry. Write-no-snoop does not read
   the filter and sends no snoop.
4. The completion (OK) is sent once the data is in, the line is held and every
   snoop has been answered. From then on the line stays blocked.
5. The acknowledge decides the memory write, given below. The line is released
   at that write's B, or at the acknowledge when nothing is written.

.. list-table::
   :header-rows: 1
   :widths: 20 12 16 52

   * - Request
     - Acknowledge
     - Old line
     - Memory write
   * - write-full
     - commit
     - any
     - The new line, WSTRB from the mask (all ones)
   * - write-partial
     - commit
     - empty
     - The new line, WSTRB from the mask
   * - write-partial
     - commit
     - dirty
     - The merged line, every strobe set
   * - write-no-snoop
     - commit
     - empty
     - The new line, WSTRB from the mask
   * - any
     - abort
     - dirty
     - The old line, every strobe set
   * - any
     - abort
     - empty
     - None, because memory still holds the previous contents

A commit always writes, even with an empty mask. In the merged line a byte
comes from the new line where its mask bit is set and from the old line
elsewhere, and chunk k is poisoned when it takes a byte from a poisoned chunk
of either line. With WSTRB from the mask, WUSER bit k is the new line's poison
bit k for a chunk with a masked byte and 0 otherwise. The acknowledge is
applied as sent, whatever the completion's status.

Eviction
--------

A caching request that must allocate an entry in a set whose ways are all
valid takes a victim way (see `Serialization and the snoop filter`_). An
eviction tracker takes the victim line V, which has no transaction, and
back-invalidates it:

1. It sends SnpUnique to every holder of V.
2. It takes snoop data from V's unique owner and writes it to memory, every
   strobe set, with its poison.
3. After the last response it writes the victim way invalid and hands the way
   to the requester, which keeps it until its own update.
4. It ends, and releases V, at the B of its write, or after the last response
   when nothing is written.

The requester sends nothing for its own transaction before the victim way is
written invalid, so its first snoop, memory burst or answer comes after the
last snoop response of the eviction. A request for V that arrives during the
eviction waits on V and then finds no entry.

Serialization and the snoop filter
==================================

Line order
----------

Every request, of any port and kind, read-no-snoop and write-no-snoop
included, enters the request pipeline once, at most one per cycle over all
ports. In the pipeline its line is compared against the line of every tracker
of the three kinds, and its own entry is written in the same cycle, so a
request on the same line one cycle later sees it. If a transaction holds the
line, the request takes its tracker and joins the tail of the line's wait
chain. It does not read the snoop filter until its predecessor ends and it
leads the chain. Requests on one line are therefore served one at a time in
the order in which they entered the pipeline, with one exception given under
`Ways and victims`_.

At the ports, that order is free between requests that arrive at different
ports, and between the two request lanes of the I/O port, even when they
arrive in different cycles. Serialization holds whatever the order: no two
transactions on a line are in flight at once. A transaction's end point is in
the last column of its flow table, and the next transaction on the line sends
nothing for the line in that cycle or before it. A bridge write that waits in a chain
has already had its grant and may have sent its data.

A bridge request that carries a tag whose acknowledge the home has not yet
received waits, before it enters the pipeline, until that acknowledge has been
applied. The same holds for a caching agent's request whose tag has an
acknowledge outstanding. An acknowledge and a request on its tag that arrive
in one cycle count the acknowledge first. Whether later requests of the same
lane pass a waiting one is free.

Snoop filter
------------

The filter has ``SF_SETS`` sets of ``SF_WAYS`` ways. The set of a line is
line address bits [log2(``SF_SETS``)-1:0], and the rest of the line address is
the entry's tag. An entry holds its tag, a presence bit per CPU port, the
unique bit and a valid bit, under SECDED. An entry is freed (its way made
invalid) when its presence vector becomes empty.

The filter is exact while every agent keeps its obligations: an agent is
listed exactly when it holds the line or has a WriteBack or Evict for it that
the home has not yet served.

Ways and victims
----------------

A way is held by a tracker from its lookup until its own update of that way.
A request that needs a new entry takes the lowest-numbered invalid way of its
set that no tracker holds. If every way is valid, it takes a victim: the least
recently allocated way that no tracker holds and whose line has no
transaction in the pipeline's hazard check, entries written in the same cycle
counted. A waiting request is such a transaction, so a line with waiters is
never a victim. A request still at its port is not yet in the hazard check.
It can wait there for any number of cycles, and its line can be taken as a
victim meanwhile. The victim needs a free eviction tracker, and the request
waits for the eviction (see `Eviction`_).

A victim line with a transaction may be held by a bridge write until an
acknowledge that waits, through the bridge's stream order, on the very request
that wants the way. Waiting on it could deadlock, so the request never does.
If no way qualifies, or no eviction tracker is free, the request gives its
line to the next waiter in the chain and goes to the tail of the chain (or, with
no waiter, enters the pipeline again). This is the exception to arrival order.

Which way is the victim depends on same-cycle timing inside the pipeline. A
reference model accepts as victim any valid way of the set whose line had no
transaction when the request took the way, and checks that an eviction is
started only for a request that had to allocate in a full set.

Retry and credit grant
======================

Pools
-----

Bridge writes use ``IO_WRITE_TRACKERS`` trackers. Everything else, bridge reads
and every caching request, uses ``HOME_TRACKERS``. One home tracker per port
(``NUM_CPU_PORTS`` + 1) is that port's reserve and serves only its own
resends, and the rest are shared. Eviction trackers are used only by the home.
A tracker is busy from its request's allocation until its transaction ends,
and longer after a timeout (see `Timeouts`_). A bridge write tracker past its
acknowledge keeps its line until B but no longer counts against the bridge's
tag, which may already carry a new write.

Refusal and grant order
-----------------------

A new request (reserved 0) is refused with a retry when its pool has no free
tracker for it, or when an earlier refused request of the same pool, of any
port, still waits for a tracker. For the home pool a free tracker is a free
shared tracker. A resend (reserved 1) is always accepted on the tracker
reserved for it.

Refused requests of one pool wait in refusal order. A refused home-pool
request whose port's reserve tracker is free is given the reserve at once.
Otherwise each tracker that frees goes to the oldest waiting refusal of its
pool: a freed shared tracker to the oldest of any port, a freed reserve
tracker to its own port's oldest, or back to the reserve when that port has
none. A freed write tracker goes to the oldest refused bridge write.

The credit grant for a refusal is sent once a tracker has been reserved for
it. Grants to one port go out in that port's refusal order, because the
bridge and the agents resend the head of their refusal list for each grant.
For the I/O port this order covers both lanes: a refused write waits for its
grant behind an earlier refused read of the port, even when a write tracker
is already reserved for it. The retry and the grant leave on different
channels and may be at the port in either order.

These rules give every refused request a tracker. A refused bridge write
always gets one, because with ``IO_WRITE_TRACKERS`` at least
``IO_WRITE_TAGS``, at most ``IO_WRITE_TAGS``-1 write trackers can wait on its
acknowledge, and every other write tracker frees without waiting on the
bridge. Bridge reads never wait on an acknowledge, and a caching transaction
ends without depending on any other line, so a port's reserve always frees.

Resets
======

Main reset
----------

While ``rst_n`` is low, every valid and credit output of the I/O and CPU
ports, ``mem_awvalid``, ``mem_wvalid``, ``mem_arvalid``, ``mem_rready``,
``mem_bready``, ``apb_pready``, ``irq`` and ``irq_fatal`` are low, and every
input is ignored. Reset frees every tracker, clears every credit counter,
refusal list and grant count, sets every register to its reset value, empties
the error log and clears every counter. Nothing that was in flight is answered
after reset, and ``io_link_rst_n`` has no effect while ``rst_n`` is low. Every
caching agent must be reset with the home and loses its lines, because the
filter forgets them.

After reset the home writes every snoop filter way invalid. From cycle 1:

* ``apb_pready`` is high, so an APB access phase in cycle 1 completes in
  cycle 1 and reads reset values.
* Credit inputs are counted, so a credit returned in cycle 1 can be used by
  the home from cycle 2.
* The I/O and CPU ports hand out their initial credits once the filter is
  clear, starting no later than cycle ``SF_SETS``/4 + 16. The I/O port also
  waits for ``io_link_rst_n`` to be high. A sender holds no credit before
  that, so nothing can arrive on a request, response or data input before the
  cycle after the first credit.
* The memory port is idle until the first request.

Link reset of the I/O port
--------------------------

While ``io_link_rst_n`` is low, the I/O port's valid and credit outputs are
low and its inputs, credit inputs included, are ignored. The home's tx credit
counters of the I/O port are cleared when the link reset begins, because the
bridge hands out its credits again after its own reset. The CPU ports, the
memory port and the registers run normally throughout.

In the first cycle of the link reset the home takes stock of the bridge's
transactions. It applies every acknowledge that was at ``io_rxrsp`` before
that cycle, with commit or abort as sent. It then abandons every other
transaction of the bridge, as the table below gives, drops the port's
refusals and releases the trackers reserved for them, and sends no grant,
completion or data flit to the bridge. The I/O port hands out its initial
credits only once every bridge transaction has ended and ``io_link_rst_n`` is
high, so the first request after the link reset sees no trace of the old
transactions. With nothing to abandon, the first credit is at the port in
cycle 1 after the link reset at the earliest and cycle 16 at the latest.

.. list-table::
   :header-rows: 1
   :widths: 34 46 20

   * - Bridge transaction at the link reset
     - What the home does
     - Tracker frees at
   * - Refused, not resent
     - Drops the refusal and its reserved tracker
     - At once
   * - Request waiting for its tag's acknowledge
     - Drops the request
     - At once
   * - Write, waiting in its line's chain, any data received or not
     - Leaves the chain without holding the line, filter unchanged
     - At once
   * - Write-full or write-partial holding the line, snoops outstanding
     - Collects every response and its snoop data into the old line, frees
       the entry, then rolls back as an abort
     - B of the old line, or the last response when the old line is empty
   * - Write holding the line, every snoop answered or none sent, no
       acknowledge received
     - Rolls back as an abort
     - B of the old line, or at once when it is empty
   * - Write whose acknowledge was received, or past it
     - Carries the acknowledge out, memory write included
     - B, or at once when nothing is written
   * - Read, waiting or holding the line
     - Sends no more flits. Snoops and the memory read, if issued, complete
       and their data is dropped
     - Last response or R beat, or at once when none is outstanding

Snoops are sent from the lookup, so a write that holds its line has already
queued every snoop it needs, and each of them goes out even during the link
reset. A request whose lookup is made before the first cycle of the link
reset, or in it, is taken into the stock like any other, and the snoops that
its lookup decided still reach their ports, no later than cycle 16 after the
link reset begins. The memory read of an abandoned read, decided by its lookup
or by a snoop response that was at the port before the link reset, is at the
memory port by that cycle, with ``mem_arready`` high, or is never sent. A
write that has snooped keeps going because a snoop may have moved the only
dirty copy of the line into its old line, and dropping it would lose that
data. A link reset that begins while the port still rolls back an earlier one
adds nothing, because every bridge transaction is already being abandoned.

Errors
======

Error events
------------

.. list-table::
   :header-rows: 1
   :widths: 30 22 48

   * - Event
     - Type
     - Effect at the ports
   * - Memory read beat with SLVERR or DECERR
     - ``ERR_MEM_READ`` (0)
     - The flit of that row carries data error or non-data error (see
       `Answers to a caching agent`_).
   * - Memory B with SLVERR or DECERR
     - ``ERR_MEM_WRITE`` (1)
     - A WriteBack's completion carries the status. Any other write is only
       logged.
   * - Data buffer double-bit error
     - ``ERR_DBUF_DED`` (2)
     - The chunk leaves (on a flit or to memory) with its poison bit set.
   * - Requester's data or acknowledge missing past ``REQ_TIMEOUT``
     - ``ERR_REQ_TIMEOUT`` (3)
     - None. The tracker keeps waiting.
   * - Unexpected message
     - ``ERR_PROTOCOL`` (4)
     - The message is dropped and its credit returned.
   * - Memory R or B missing past ``MEM_TIMEOUT``
     - ``ERR_MEM_TIMEOUT`` (5), fatal
     - See `Timeouts`_.
   * - Snoop response or snoop data missing past ``SNOOP_TIMEOUT``
     - ``ERR_SNP_TIMEOUT`` (6), fatal
     - See `Timeouts`_.
   * - Snoop filter double-bit error
     - ``ERR_SF_DED`` (7), fatal
     - The way reads as invalid. The line it tracked may no longer be
       coherent.
   * - Snoop filter single-bit error
     - ``EVT_SF_SEC`` (8)
     - Corrected, and the corrected entry written back.
   * - Data buffer single-bit error
     - ``EVT_DBUF_SEC`` (9)
     - Corrected.
   * - Memory read with poison
     - ``EVT_MEM_POISON`` (10)
     - Forwarded per 8 bytes.
   * - Received data with poison
     - ``EVT_DATA_POISON`` (11)
     - Stored and forwarded per 8 bytes.

Types 0 to 7 are errors and types 8 to 11 events that are only counted and
logged. Poison is never an error of the home. Events are counted as follows:

* ``ERR_MEM_READ`` once per burst with a failing beat, and
  ``EVT_MEM_POISON`` once per burst with any RUSER bit set.
* ``ERR_MEM_WRITE`` once per failing B, whatever the write was for.
* ``ERR_DBUF_DED`` and ``EVT_DBUF_SEC`` once per row read from the data buffer
  that shows the error. Chunks with no byte to be used (an unmasked chunk of a
  partial write) are not checked.
* ``ERR_SF_DED`` and ``EVT_SF_SEC`` once per lookup that reads the bad way.
* ``EVT_DATA_POISON`` once per line of bridge write data, WriteBack data or
  snoop data that arrives with a poison bit set, whether or not the chunk has
  a masked byte.
* A timeout once per tracker and phase.

Unexpected messages
-------------------

A message that no transaction expects is dropped, has no other effect, and is
logged as ``ERR_PROTOCOL`` with the port it arrived on. These are:

* a request whose tag belongs to a transaction of the port that has not been
  answered yet (a refusal not yet resent included), or a bridge write request
  with a tag of ``IO_WRITE_TAGS`` or more,
* a resend when the home has sent the port no credit grant that is still
  unmatched, or an opcode the port does not define,
* a data flit for a tag or tracker with no grant or snoop data outstanding, a
  flit beyond the line's flits, or beat 1 at 512 bits,
* snoop data from an agent before its snoop response, or when the response
  said no data follows,
* an acknowledge for a tag with no transaction waiting for it,
* a snoop response naming a tracker with no snoop outstanding to that agent,
* a memory R or B whose ID has no burst outstanding (port 9).

Two more are logged but kept, taken as the home needs them: a SnpUnique
response with shared set counts as I, and a snoop response with data set from
an agent that is not the entry's unique owner counts as a response without
data, and its data flits are dropped without further records.

Late messages of a timed-out tracker are expected. They are dropped and not
logged.

Timeouts
--------

Each tracker times three phases, each against its own register, in ticks of
256 cycles. A value of 0 disables the phase's timeout.

.. list-table::
   :header-rows: 1
   :widths: 18 42 40

   * - Register
     - Phase starts (cycle t0)
     - Phase ends
   * - ``SNOOP_TIMEOUT``
     - The transaction's first snoop is at ``cpu_txreq``
     - Every snoop response and its snoop data are in
   * - ``MEM_TIMEOUT``
     - ``mem_arvalid`` or ``mem_awvalid`` first high for the burst
     - The last R beat or the B is taken
   * - ``REQ_TIMEOUT``
     - A data-buffer grant is at the port, or the answer that the requester
       acknowledges (completion or last data flit)
     - The last data flit, or the acknowledge, is in

A phase reads its register at t0. With T the value read, a phase that ends
before cycle t0 + 256·T never times out, and one still open in cycle
t0 + 256·(T+2) + N has timed out, with N equal to ``HOME_TRACKERS`` +
``IO_WRITE_TRACKERS`` + ``EVICT_TRACKERS``. In between, either outcome is
allowed. A response at the port in the cycle its timeout fires wins.

A snoop or memory timeout does the following.

* If the requester does not have its answer yet, it gets a non-data error:
  every read flit not yet sent goes out with status non-data error and data
  and poison zero, and a completion (bridge write, WriteBack, CleanUnique)
  carries non-data error. A memory read that would follow the missing snoop
  response is not issued.
* If the requester already has its answer (a bridge write after its
  completion, a ReadShared after its data), nothing is sent, because the
  requester may already have reused its tag.
* An agent that did not answer stays in the presence vector as it was. An
  eviction is the exception: it writes the victim way invalid anyway and
  hands it to its requester.
* The tracker stays busy, with its index and its line, until every missing
  response has arrived. Those responses and their data are then dropped,
  because a freed tracker's index would route them to its next transaction.
  The line is released only then, so a response that never comes holds the
  line, and every request waiting on it, for good.
* The event is fatal: it is logged with ``irq_fatal``, and the record's
  answered bit says whether the requester already had its answer.

A requester timeout is only logged, and the tracker waits on.

Error log, counters and interrupts
----------------------------------

Every event sets its ``INT_STATUS`` bit, counts in ``COUNTER[type]`` (32 bits,
saturating) and is written as a record into the error log, a 16-entry FIFO
read through ``LOG_HEAD0`` to ``LOG_HEAD3`` and popped by ``LOG_POP``.

.. list-table:: Log record
   :header-rows: 1
   :widths: 18 82

   * - Field
     - Contents
   * - type
     - Event type, 0 to 11
   * - port
     - CPU port 0 to 7, 8 the I/O port, 9 the memory port, 15 none. The port
       of the transaction's requester, or the port the message arrived on for
       ``ERR_PROTOCOL``. An eviction has no requester (15).
   * - tag valid, tag
     - The requester's tag, when the event belongs to a request
   * - tracker valid, tracker
     - The tracker identity, when the event belongs to a tracker
   * - line valid, line address
     - The tracker's line, or the line a message named
   * - set valid, set, way
     - For ``ERR_SF_DED`` and ``EVT_SF_SEC``, the set and way of the entry
   * - agents
     - For ``ERR_SNP_TIMEOUT``, a bit per CPU port whose response is missing
   * - answered
     - For a snoop or memory timeout, 1 when the requester already had its
       answer and nothing was sent, 0 for an eviction

A field whose valid bit is 0 reads zero. Each event type has one holding
register in front of the log, and the log takes one record per cycle from the
holding registers in turn. Records of one type enter the log in event order, and the
order between types is free. A record is lost when its holding register is
still full, or when the log is full. A lost record is counted in
``LOG_OVERFLOW`` and sets ``INT_STATUS`` bit 15, and it is still counted in
``COUNTER``. When no counter has saturated, the sum of the counters equals the
records popped, plus those in the log, plus ``LOG_OVERFLOW``. No record is
lost while the log has room for every waiting record and events of one type
are at least 16 cycles apart.

``irq`` is high while any of bits 0 to 4, 8 to 11 and 15 of ``INT_STATUS &
~INT_MASK`` is set, and ``irq_fatal`` while any of bits 5 to 7 is set, each
one cycle after the bit changes. For an event caused by a message or response
at an input port (a failing memory response included), the status bit is set,
and the interrupt high if the bit is unmasked, no later than 16 cycles after
the message is at the port. A timeout sets its bit no later than 16 cycles
after it fires. ``COUNTER`` has no latency bound and can lag the status bit.

Registers
=========

The APB4 slave has zero wait states. ``apb_pready`` is high in every cycle
after reset, so every access completes in its first access-phase cycle.
``apb_prdata`` and ``apb_pslverr`` are valid in that cycle, and a write takes
effect at its end. ``apb_pprot`` is ignored.

Access rules:

* An access to an undefined address, or with ``apb_paddr[1:0]`` not zero,
  gets PSLVERR and has no effect. PRDATA is then zero.
* A write to a read-only register gets PSLVERR and has no effect.
* A read of a write-only register returns zero without an error.
* A write to a read-write register updates only the bytes whose PSTRB bit is
  set, and a write to ``INT_CLEAR`` acts only on bits in enabled bytes. Any
  write to ``LOG_POP`` pops, whatever PSTRB holds.
* Reserved bits read as zero and ignore writes.

The C header ``mkc_home_regs.h`` gives the same offsets, fields and reset
values.

.. list-table:: Register map
   :header-rows: 1
   :widths: 12 20 8 14 46

   * - Offset
     - Name
     - Access
     - Reset
     - Contents
   * - 0x000
     - ``ID``
     - RO
     - 0x4D4B4801
     - Block identification
   * - 0x004
     - ``PARAM0``
     - RO
     - build
     - Tracker counts and CPU ports
   * - 0x008
     - ``PARAM1``
     - RO
     - build
     - Snoop filter size, slices, slice number
   * - 0x00C
     - ``PARAM2``
     - RO
     - build
     - Data, address and memory ID widths
   * - 0x010
     - ``INT_STATUS``
     - RO
     - 0
     - Interrupt status
   * - 0x014
     - ``INT_MASK``
     - RW
     - 0x00000F00
     - Interrupt mask
   * - 0x018
     - ``INT_CLEAR``
     - WO
     - \-
     - Interrupt status clear
   * - 0x020
     - ``LOG_STATUS``
     - RO
     - 0
     - Error log fill
   * - 0x024
     - ``LOG_HEAD0``
     - RO
     - 0
     - Oldest record: type, port, valid bits, tag
   * - 0x028
     - ``LOG_HEAD1``
     - RO
     - 0
     - Oldest record: line address, low bits
   * - 0x02C
     - ``LOG_HEAD2``
     - RO
     - 0
     - Oldest record: line address, high bits, tracker
   * - 0x030
     - ``LOG_HEAD3``
     - RO
     - 0
     - Oldest record: set, way, agents
   * - 0x034
     - ``LOG_POP``
     - WO
     - \-
     - Remove the oldest record
   * - 0x038
     - ``LOG_OVERFLOW``
     - RO
     - 0
     - Records lost
   * - 0x040 + 4t
     - ``COUNTER[t]``
     - RO
     - 0
     - Events of type t, t = 0 to 11
   * - 0x080
     - ``SNOOP_TIMEOUT``
     - RW
     - 0x00000040
     - Snoop phase timeout
   * - 0x084
     - ``MEM_TIMEOUT``
     - RW
     - 0x00000040
     - Memory phase timeout
   * - 0x088
     - ``REQ_TIMEOUT``
     - RW
     - 0x00000100
     - Requester phase timeout

Every other address is undefined. The field tables below give every
register's bits, and bits they do not list are reserved.

.. list-table:: ``ID`` (0x000)
   :header-rows: 1
   :widths: 12 22 8 12 46

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - [31:0]
     - id
     - RO
     - 0x4D4B4801
     - Reads ``MKH`` and version 1

.. list-table:: ``PARAM0`` (0x004)
   :header-rows: 1
   :widths: 12 22 8 12 46

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - [7:0]
     - home_trackers
     - RO
     - build
     - ``HOME_TRACKERS``
   * - [15:8]
     - io_write_trackers
     - RO
     - build
     - ``IO_WRITE_TRACKERS``
   * - [23:16]
     - io_write_tags
     - RO
     - build
     - ``IO_WRITE_TAGS``
   * - [27:24]
     - evict_trackers
     - RO
     - build
     - ``EVICT_TRACKERS``
   * - [31:28]
     - cpu_ports
     - RO
     - build
     - ``NUM_CPU_PORTS``

.. list-table:: ``PARAM1`` (0x008)
   :header-rows: 1
   :widths: 12 22 8 12 46

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - [15:0]
     - sf_sets
     - RO
     - build
     - ``SF_SETS``
   * - [20:16]
     - sf_ways
     - RO
     - build
     - ``SF_WAYS``
   * - [27:24]
     - slices
     - RO
     - build
     - ``NUM_SLICES``
   * - [30:28]
     - slice_id
     - RO
     - strap
     - ``slice_id``

.. list-table:: ``PARAM2`` (0x00C)
   :header-rows: 1
   :widths: 12 22 8 12 46

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - [15:0]
     - data_width
     - RO
     - build
     - ``DATA_WIDTH``
   * - [23:16]
     - addr_width
     - RO
     - 48
     - Memory address width
   * - [31:24]
     - id_width
     - RO
     - 9
     - Memory AXI ID width

.. list-table:: ``INT_STATUS`` (0x010)
   :header-rows: 1
   :widths: 12 22 8 12 46

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - [11:0]
     - event
     - RO
     - 0
     - Bit t is set by an event of type t
   * - [15]
     - overflow
     - RO
     - 0
     - Set when a log record is lost

.. list-table:: ``INT_MASK`` (0x014)
   :header-rows: 1
   :widths: 12 22 8 12 46

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - [11:0]
     - event
     - RW
     - 0xF00
     - 1 masks status bit t from its interrupt
   * - [15]
     - overflow
     - RW
     - 0
     - 1 masks the overflow bit

.. list-table:: ``INT_CLEAR`` (0x018)
   :header-rows: 1
   :widths: 12 22 8 12 46

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - [15:0]
     - clear
     - WO
     - \-
     - Writing 1 clears the status bit. Bits 12 to 14 have no effect

.. list-table:: ``LOG_STATUS`` (0x020)
   :header-rows: 1
   :widths: 12 22 8 12 46

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - [0]
     - not_empty
     - RO
     - 0
     - The log holds a record
   * - [15:8]
     - level
     - RO
     - 0
     - Records in the log, 0 to 16

.. list-table:: ``LOG_HEAD0`` (0x024)
   :header-rows: 1
   :widths: 12 22 8 12 46

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - [3:0]
     - type
     - RO
     - 0
     - Event type
   * - [11:8]
     - port
     - RO
     - 0
     - Port
   * - [16]
     - tag_valid
     - RO
     - 0
     - Tag is valid
   * - [17]
     - tracker_valid
     - RO
     - 0
     - Tracker is valid
   * - [18]
     - line_valid
     - RO
     - 0
     - Line address is valid
   * - [19]
     - set_valid
     - RO
     - 0
     - Set and way are valid
   * - [20]
     - answered
     - RO
     - 0
     - The requester had its answer
   * - [31:24]
     - tag
     - RO
     - 0
     - Requester's tag

.. list-table:: ``LOG_HEAD1`` (0x028)
   :header-rows: 1
   :widths: 12 22 8 12 46

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - [31:0]
     - line_low
     - RO
     - 0
     - Line address [31:0]

.. list-table:: ``LOG_HEAD2`` (0x02C)
   :header-rows: 1
   :widths: 12 22 8 12 46

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - [9:0]
     - line_high
     - RO
     - 0
     - Line address [41:32]
   * - [24:16]
     - tracker
     - RO
     - 0
     - Tracker identity (kind [24:23], index [22:16])

.. list-table:: ``LOG_HEAD3`` (0x030)
   :header-rows: 1
   :widths: 12 22 8 12 46

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - [10:0]
     - set
     - RO
     - 0
     - Snoop filter set
   * - [19:16]
     - way
     - RO
     - 0
     - Snoop filter way
   * - [31:24]
     - agents
     - RO
     - 0
     - CPU ports whose snoop response is missing

.. list-table:: ``LOG_POP`` (0x034)
   :header-rows: 1
   :widths: 12 22 8 12 46

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - [31:0]
     - pop
     - WO
     - \-
     - Any write removes the oldest record

.. list-table:: ``LOG_OVERFLOW`` (0x038)
   :header-rows: 1
   :widths: 12 22 8 12 46

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - [31:0]
     - lost
     - RO
     - 0
     - Records lost, saturating

.. list-table:: ``COUNTER[t]`` (0x040 + 4t)
   :header-rows: 1
   :widths: 12 22 8 12 46

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - [31:0]
     - count
     - RO
     - 0
     - Events of type t, saturating

.. list-table:: ``SNOOP_TIMEOUT`` (0x080)
   :header-rows: 1
   :widths: 12 22 8 12 46

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - [15:0]
     - ticks
     - RW
     - 64
     - Timeout in ticks of 256 cycles, 0 disables

.. list-table:: ``MEM_TIMEOUT`` (0x084)
   :header-rows: 1
   :widths: 12 22 8 12 46

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - [15:0]
     - ticks
     - RW
     - 64
     - Timeout in ticks of 256 cycles, 0 disables

.. list-table:: ``REQ_TIMEOUT`` (0x088)
   :header-rows: 1
   :widths: 12 22 8 12 46

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - [15:0]
     - ticks
     - RW
     - 256
     - Timeout in ticks of 256 cycles, 0 disables

``LOG_HEAD0`` to ``LOG_HEAD3`` read zero while the log is empty, and a pop of
an empty log has no effect. An event in the same cycle as a write of 1 to its
``INT_CLEAR`` bit leaves the bit set. Bits 12 to 14 of ``INT_STATUS`` and
``INT_MASK`` are always 0. Counters are cleared only by reset.

Where requests meet
===================

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Outcome
   * - Two requests on one line from different ports, in one cycle or a few
       cycles apart
     - Served one at a time, in an order the home chooses. A reference model
       accepts either order.
   * - A snoop crossing a WriteBack of the same line (the agent is unique
       dirty and its WriteBack waits behind the snooping transaction)
     - The agent answers I with the dirty data, which goes to the snooping
       requester (and to memory for a ReadShared), and the entry no longer
       lists it. The WriteBack then comes from a non-holder and gets a
       completion without a grant. Its data is never sent or written.
   * - A snoop crossing an Evict of the same line
     - The agent answers I without data and is removed. The Evict then
       completes as from a non-holder.
   * - A SnpOnce crossing a WriteBack
     - The agent sends the dirty data and keeps the line, and the bridge read
       returns it. The WriteBack then comes from a holder, gets its grant and
       writes the line.
   * - A CleanUnique racing a SnpUnique (the agent in S sends CleanUnique
       while another agent's ReadUnique or a bridge write leads the line)
     - The agent answers the snoop with I. Its CleanUnique then comes from a
       non-holder and is answered with data, as a ReadUnique. An agent must
       accept data as the answer to a CleanUnique.
   * - A bridge write behind a CPU transaction on the line
     - The write gets its grant within the budget and may send its data. Its
       completion comes only after the CPU transaction's end point and after
       its own SnpUnique to the agents the CPU transaction left holding the
       line.
   * - A CPU request behind a line the bridge holds blocked
     - The request holds a tracker and waits until the write's acknowledge
       and, when memory is written, its B. It then sees the committed line, or
       the previous contents after an abort.
   * - A request for a line that is a candidate victim, or an eviction of a
       line with waiters
     - A line with any transaction in the hazard check, a request waiting in
       the line's chain included, is never a victim. The requester takes
       another way or gives up its turn. Waiting on such a line could close
       the loop in which the line's holder waits for a bridge acknowledge that
       waits on the requester itself.
   * - A request for the victim line during its eviction
     - It waits on the line and then finds no entry.
   * - A resend on a blocked line
     - Accepted on its reserved tracker, and it joins the line's chain. A
       bridge write resend gets its grant at once.
   * - Two requests of one agent on two lines X and Y of one set with one way
     - X takes the way. Y finds no victim while X's transaction runs and
       enters the pipeline again until X ends at its acknowledge. X is then
       evicted (SnpUnique to the agent) and Y takes the way. The agent's
       acknowledge for X is unconditional, so Y is never stuck.
   * - A refusal racing a freed tracker
     - A new request in the cycle a tracker frees may be accepted or refused.
       If any refusal of its pool is waiting, the tracker goes to the oldest
       one and the new request is refused. Every refusal gets one grant.
   * - A credit grant crossing its retry
     - Either may be at the port first. The receiver matches grants to
       refusals in order and keeps a count of grants that came first.
   * - An acknowledge arriving with a new request on the same tag
     - The acknowledge counts first. A request that arrives before the
       acknowledge of its tag waits for it.
   * - An acknowledge and a link reset
     - An acknowledge at ``io_rxrsp`` before the first cycle of the link
       reset is applied as sent. Every other bridge transaction is abandoned.
   * - The link reset crossing each phase of a bridge write
     - As the table in `Link reset of the I/O port`_. In every phase the line
       ends with either the committed data (acknowledge received) or its
       previous contents, and no dirty data moved by a snoop is lost.
   * - Two ReadUnique of different agents on one line
     - Served in turn. The second snoops the first with SnpUnique after the
       first's acknowledge and gets its dirty data as UD.
   * - A bridge read-snapshot of a line an agent holds unique dirty
     - SnpOnce. The read returns the agent's data, the agent keeps the line
       dirty, and memory is not written.
   * - A response in the cycle its timeout fires
     - The response wins.
   * - Snoop filter update and a lookup of the same set in consecutive cycles
     - The lookup sees the update. Nothing of this is visible at the ports
       beyond the flows.

Latencies
=========

The bounds below are measured at the ports, from the cycle the request (or
memory response) is at its input to the cycle the answer is at its output.
They hold in an otherwise idle home, with a credit on every channel the
message needs, ready high on the memory port, a free tracker, and a line and
tag that nothing else holds.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - From, to
     - Bound
   * - Requests into the pipeline, over all ports, on distinct lines in random
       sets with no eviction, each with its snoop filter update
     - One per cycle, sustained, seen as request credits returned at one per
       cycle
   * - Bridge write request to its data-buffer grant
     - 6 cycles
   * - Request to its retry
     - 6 cycles
   * - Request that needs the lookup to its first message (snoop, completion,
       or the data-buffer grant of a WriteBack)
     - 9 cycles
   * - Request to ``mem_arvalid``, when no snoop response must come first
     - 9 cycles
   * - Last write data flit to the completion, for a bridge write that holds
       its line and sends no snoop
     - 4 cycles
   * - Memory R beat to its data flit
     - 4 cycles
   * - Retry to its credit grant, when the port's reserve tracker is free
     - 6 cycles
   * - End point of a transaction to the credit grant of the oldest refusal
       that gets its tracker
     - 6 cycles
   * - Failing memory response to ``irq``
     - 16 cycles
