==========================
Mackerel-IOCU verification
==========================

We verify the bridge at the top level against one transaction-level reference
model, written from *Mackerel-IOCU interface* without reading the RTL. Where the
model and the RTL disagree, the interface document decides which one is fixed.
Expected values come only from the model, the home model or an independent
calculation, never from the design. Two units that are hard to reach from the
top, the ordering engine and the fabric port, also get benches of their own.

Testbench
=========

The top-level bench ``tb_mkc_iocu`` is plain SystemVerilog classes and tasks
run by Verilator with assertions on.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Piece
     - Contents
   * - AXI masters
     - Issue PCIe-style producer-consumer traffic: a run of data lines, then a
       flag write, per stream. Random IDs, streams, relaxed and no-snoop bits,
       burst types, narrow and unaligned transfers, sparse strobes, W lagging
       AW by 0 to 64 cycles, and random BREADY and RREADY backpressure.
   * - Home and memory model
     - One model per slice with random per-slice latency, out-of-order
       completions, retries, line blocking until the acknowledge, and error
       and poison injection. It checks and keeps every obligation of the home,
       returns credits as the interface document states, and can send a
       credit grant ahead of its retry.
   * - CPU observer
     - Polls flag lines at the home and checks that the data lines written
       before each flag are visible when the flag is.
   * - Reference model
     - Predicts every AXI response, the set of allowed commit orders per
       stream, the opcode, mask and poison of every fabric message, and the
       register values, including the windows the interface document allows.
   * - Scoreboards
     - One per invariant, listed below.
   * - Bound checkers
     - Concurrent assertions on the AXI, fabric and APB handshakes and on the
       internal invariants of each unit, in checker modules bound to the RTL.
   * - Error injection
     - Single and double bit flips written into the RAM wrapper's storage
       through a hierarchical path, for both buffers. A test arms a flip with
       ``u_dut.u_ram_inject.mkc_tb_inject_wbuf(slot, row, bit_a, bit_b)`` or
       ``mkc_tb_inject_rbuf(read_tracker_index, row, bit_a, bit_b)``, and it
       lands on the falling edge after the next write of that row. The usage
       notes are at the top of ``dv/checkers/mkc_ram_inject.sv``.

The three invariants each have a scoreboard:

* Within each stream, the order of commit acknowledges at the homes equals an
  order the reference model allows.
* No acknowledge with commit for a younger write of a stream is at the port in
  cycle F+4 or later after a failure presented in cycle F.
* Every accepted AW gets exactly one B and every accepted AR exactly ARLEN+1 R
  beats, and nothing is answered that was not accepted.

A strict commit may pass an older write of its stream that can have failed, or
been aborted, before the AW of the committing write was accepted. Such a write
may still wait for a late completion after a re-enable. The model remembers
the pass and fails the run if the older write commits after all.

A timeout of a tracker that has not sent its request is checked as a window,
because the ports do not show the cycle t1 in which the tracker became ready.
The model takes the handshake of the op's last W beat, or of its AR (for a
strict read, the cycle its fence cleared), as the earliest t1. From 256·T
cycles later, and while the op has sent nothing, it allows the timeout record
with any tag of the right kind, the failure of a write with its aborts and a
late-mode B SLVERR, and SLVERR beats of a read. A request sent later withdraws
all of this. The timeout is required only where t1 has a known upper bound.
The WLAST line op of an early-mode burst answered OKAY was ready by its B, so
if it is still unsent when the specification's upper bound counted from that B
has passed, its record and its failure become definite.

Every run starts from random initial state (``--x-initial unique
--x-assign unique`` at build time and ``+verilator+rand+reset+2`` at run time)
and uses a fixed seed from ``dv/tests.list``. A run passes when it prints
``TEST PASSED`` and no error, and it reports measured figures on ``RESULT``
lines.

Home model settings
-------------------

The throughput figures assume these home settings, and the throughput tests
use them as given.

.. list-table::
   :header-rows: 1
   :widths: 48 52

   * - Setting
     - Value
   * - Write completion latency after the request reaches the home
     - uniform over 30 to 60 cycles
   * - Data-buffer grant after the request
     - 1 to 4 cycles
   * - Read data latency
     - uniform over 60 to 100 cycles
   * - Refusal (retry) latency
     - within 4 cycles of the request
   * - Credit grant after its retry
     - uniform over 8 to 24 cycles
   * - Initial credits per TX lane and channel
     - 32
   * - Acknowledge reaches its slice after the port
     - 0 to 2 cycles, in port order

The home sends a retry and its credit grant in cycles it reserves for them,
ahead of other messages on their channel, and it checks both figures on every
refusal. A request that finds no free cycle in the window is not refused.
Directed tests can also plan the home's answer to the next request for a line:
a fixed latency, a completion status, a hold until the test releases it, a
dropped answer or a refusal. They can delay acknowledges per slice and let
slices apply them out of port order.

The home model also checks the line hazard from its side: a request for a
line while another operation on that line is in flight is an error. A request
on a tag whose previous write was acknowledged at the port, but whose
acknowledge has not reached the slice yet, waits for it as the home
obligation requires.

Configurations
==============

Every configuration runs the top-level tests. The configurations are named in
``dv/configs.list``.

.. list-table::
   :header-rows: 1
   :widths: 12 14 16 16 14 12 16

   * - Name
     - ``DATA_WIDTH``
     - ``NUM_WR_TRACKERS``
     - ``NUM_RD_TRACKERS``
     - ``NUM_STREAMS``
     - ``NUM_SLICES``
     - Purpose
   * - default
     - 512
     - 64
     - 96
     - 32
     - 8
     - Targets
   * - small
     - 256
     - 8
     - 8
     - 1
     - 2
     - Full queues, lower limits
   * - large
     - 512
     - 128
     - 128
     - 32
     - 8
     - Upper limits, 8-bit tags
   * - mixed
     - 256
     - 32
     - 48
     - 4
     - 4
     - Two rows per line, uneven counts

Cover points
============

Each point is a named cover property in the checker bound to the unit that
sees it, and each must be hit at least once in the regression. A point counts
as hit when any instance hits it in any run of any configuration, so a point
that exists at one data width only is hit in a configuration of that width.
Verilator does not check the sequence operators ``or``, ``within`` and
``[->N]``, so every point is a plain condition, or a short ``##1`` chain, over
registered helper signals.

A directed test aimed at one of these points also reads a hit count that the
checker keeps for it, and fails when the count is zero. The count is read by
its RTL name, so these tests need ``MKC_TB_RTL_NAMES``, which the RTL builds
define and the gate-level build does not.

Ordering engine:

* A write allocates in the cycle an older write of its stream retires, and in
  the cycle one is picked.
* A strict read snapshots its fence in the cycle a write it would wait on
  completes or retires.
* The fence queue is full and a strict read waits in the FIFO.
* Strict writes of one stream commit in consecutive cycles.
* Commit and abort picks alternate.
* A new op looks up its line in the cycle the tail of that line leaves, and
  in the cycle a read that is the tail leaves.
* A write and a read of one line are allocated in one cycle.
* A relaxed read burst joins the strict FIFO behind a fenced burst of its ID.
* A strict read enters the fence FIFO in the abort cycle of its stream.
* A relaxed younger write holds an OK completion when an older write fails.
* A write fails after every younger write of its stream has completed.
* A three-deep same-line chain spans three streams and the middle write is
  aborted by containment.
* Every write tracker is live, and every read tracker is live.
* An acknowledge waits while the response credit counter is zero.

Trackers:

* A request of an aborted write is resent.
* A write times out in the cycle its completion arrives, and a read in the
  cycle its last flit arrives.
* A write times out before its grant, and, at 256 bits, a read times out
  with one flit of its line already in.
* A dropped write waits for its W data, and one waits for its predecessor on
  the line.
* A retried write is older than strict writes of its stream that already hold
  OK completions.
* A second untagged op of a read burst arrives before the burst is picked
  for R.
* A write burst allocates in the other B mode while an older burst of its ID
  still waits for its B.

Fabric port:

* A credit grant arrives after its retry, and one arrives before its retry.
* A retry finds an unmatched credit grant and its resend follows in the next
  cycle.
* The write lane, read lane and data credit counters each reach zero with
  work waiting.

Front end:

* An abort broadcast marks an op in the cycle it is split.
* An abort reaches a burst that has been accepted but has not started to
  split.
* A stream is re-enabled while a marked burst of it is still being split.
* A partial line is read from the write buffer with a double-bit error in a
  strobed chunk, and a line is read with one in a chunk with no strobed byte.

Containment:

* Every stream state transition: NORMAL to CONTAINED, NORMAL to DRAINING,
  DRAINING to CONTAINED, CONTAINED to NORMAL and DRAINING to NORMAL.
* A failure arrives in a CONTAINED stream.
* A stream is re-enabled while it has reads in flight.
* A log record is lost, and a log pop meets a new record.
* A fabric protocol error names a write tag in the tracker range.

Ports:

* Every burst type (FIXED, INCR and WRAP) is accepted on AW and on AR.
* Every narrow size is accepted on AW and on AR, 1 to 16 bytes at 256 bits
  and 1 to 32 bytes at 512 bits.
* A WRAP burst wraps inside one line, at both widths.
* An INCR burst crosses 4 KB.
* An AW and an AR on one line are accepted in one cycle.
* R beats of different IDs interleave under RREADY backpressure.
* Every request opcode is sent, and every completion and read flit status
  (OK, data error, non-data error) is received.
* Reset arrives while the home holds blocked lines and reserved credits.

Requirements and tests
======================

.. list-table::
   :header-rows: 1
   :widths: 34 46 20

   * - Requirement
     - Check
     - Test
   * - Writes in a stream commit in arrival order, relaxed writes skip
     - Commit order scoreboard against the model's allowed orders
     - ``top_rand_*``, ``top_wr_throughput_default``
   * - Strict writes wait for older relaxed writes
     - Commit order scoreboard with mixed relaxed bits in one stream
     - ``top_rand_*``
   * - A strict read waits for earlier writes of its stream
     - Model checks no read request before the fence clears
     - ``top_rand_*``, ``top_mixed_throughput_default``, ``order_engine_*``
   * - Two operations on one line are never in flight at once
     - Home model assertion per line
     - every ``top_*`` run, ``top_same_line_*``
   * - Per-ID order of B and R
     - Reference model response queues per ID
     - ``top_rand_*``
   * - Early and late B per stream
     - Reference model B timing and BRESP, mode changed under traffic
     - ``top_early_b_*``, ``top_late_b_*``, ``top_regs_basic_*``
   * - Every accepted transaction gets exactly one response
     - Response scoreboard
     - every ``top_*`` run
   * - Narrow, unaligned, WRAP and FIXED bursts
     - Model line split, masks and R lane data
     - ``frontend_*``, ``top_rand_*``, ``top_axi_bursts_*``, ``top_axi_limits_*``
   * - Device poison forwarded
     - Model flit poison and ``EVT_DEV_POISON`` count
     - ``frontend_*``, ``top_rand_*``
   * - Fabric poison and data errors returned with SLVERR
     - Model RRESP and RUSER per row
     - ``top_rand_errors_*``, ``top_fabric_status_*`` (every opcode and status, poison on each chunk)
   * - Buffer SECDED, single and double bit errors
     - Injected flips, model responses and counters
     - ``frontend_*`` and ``top_wbuf_ded_*`` (write buffer), ``top_rbuf_errors_*`` (read buffer, both widths, narrow beats)
   * - A failure aborts every younger uncommitted write
     - Failure scoreboard, F+4 rule
     - ``top_rand_errors_*``, ``top_fail_after_completed_*``, ``top_relaxed_fence_*``
   * - Contained stream answers SLVERR without the fabric
     - Model responses, no fabric message for the stream
     - ``top_fail_after_completed_*``, ``top_rand_errors_*``
   * - Error logged and interrupt within 16 cycles
     - Log records against the model, ``irq`` by F+16
     - ``top_fail_after_completed_*``, ``top_rand_errors_*``
   * - Records of one type enter the log in event order
     - Model matches each record to the earliest expected event of its type,
       and the order tests pop the log after pairs and triples of events from
       different sources
     - ``top_protocol_order_*``, ``top_log_order_*``
   * - Drain and re-enable without reset
     - Register sequence under traffic
     - ``top_drain_reenable_*``, ``top_fail_after_completed_*``
   * - Timeouts
     - Model window, late messages, abort acknowledge
     - ``top_rand_errors_late_*``, ``top_rand_errors_drop_*``, ``top_timeout_race_*``, ``top_fabric_timeouts_*`` (each phase)
   * - Unexpected fabric messages
     - Injected messages, ``ERR_PROTOCOL`` records
     - ``fabric_port_*``, ``top_fabric_bad_grant_*``, ``top_fabric_unexpected_write_tag_*``
       (each phase of a waiting write, with its stream, tag and line)
   * - Saturation of ``COUNTER`` and of the stream error count
     - Counts preset a few events below their tops by a force on the RTL
       register, then counted up by protocol and read data errors
     - ``top_count_saturation_*``
   * - Register map, reset values and PSLVERR
     - Register walk against the map
     - ``regs_header*``, ``top_regs_basic_*``, ``top_regs_walk_*``, ``top_log_full_*``, ``top_int_mask_reserved_small``, ``top_int_clear_race_*``
   * - Retried write older than successors holding completions
     - Directed case, commit order scoreboard
     - ``top_retry_older_*``
   * - Failure after every successor has completed
     - Directed case, failure scoreboard
     - ``top_fail_after_completed_*``
   * - Timeout in the cycle its late completion arrives
     - Directed case, both outcomes
     - ``top_timeout_race_*``
   * - Partial write with a double-bit buffer error
     - Directed case, flit poison and abort
     - ``top_wbuf_ded_*``
   * - Re-enable while reads are in flight
     - Directed case, decided outcomes kept
     - ``top_reenable_reads_*``
   * - Strict writes, one stream, 0.9 lines per cycle
     - Throughput test, default configuration, ``RESULT`` with tracker lifetime
     - ``top_wr_throughput_default``
   * - The same with 10% retries, 0.75 lines per cycle
     - Throughput test with retries
     - ``top_wr_throughput_retry_default``
   * - Reads over 16 IDs, 0.9 lines per cycle
     - Throughput test, reads
     - ``top_rd_throughput_default``
   * - Strict reads and writes in one stream, 0.66 lines per cycle each way
     - Mixed throughput test
     - ``top_mixed_throughput_default``
   * - Failing completion to interrupt within 16 cycles
     - Latency measured per failure, ``RESULT irq_latency_max``
     - every ``top_*`` run with a failing completion
   * - Reset alone, in mid-traffic, and access in cycle 1 after reset
     - Reset tests with AW, AR and APB in cycle 1, then traffic to the same
       lines
     - ``top_reset_mid_*``, ``top_first_cycle_*``, ``frontend_rand_reset``
   * - A fenced strict read still gets a read tag when relaxed reads of its
       ID ask for every tag
     - Directed case with a slow write in the fence (long completion, late W
       data, refusal), cycle watchdog
     - ``top_fence_read_tags_default``
   * - A second failure in a contained stream keeps its commit block
     - Completions directed per line by the home model, F+4 rule
     - ``top_second_failure_mixed``, ``top_second_failure_small``
   * - Reset with a commit acknowledge still on its way to a slice
     - Acknowledges held per slice, CPU observer across the reset
     - ``top_reset_ack_transit_mixed``, ``top_reset_ack_transit_small``
   * - An operation queued behind a timed-out line gets exactly one response
     - Dropped home answer, short ``S_TIMEOUT``, response scoreboard and
       watchdog, with the write ahead of a read and the read ahead of a write
     - ``top_timeout_behind_write_mixed``, ``top_timeout_behind_read_mixed``
   * - A tracker sent after it waited unsent past its ready deadline is timed
       from its first send
     - Lane credit placed one cycle earlier per trial, so the first send meets
       every phase of the deadline scan, port cycles of the request and the
       answer against the bound, responses, counters and log; random error
       traffic with one slowly returned request lane credit
     - ``top_timeout_first_send_*``, ``top_rand_timeout_send_*``
   * - A strict read after a re-enable does not wait on a dropped write
     - Dropped write queued behind a read that never finishes, watchdog
     - ``top_reenable_fence_mixed``
   * - A request on a reused tag reaches the home before the previous
       acknowledge
     - Acknowledges delayed at one slice, the home holds the request and
       counts the holds
     - ``top_tag_reuse_ack_small``, ``top_tag_reuse_ack_mixed``
   * - The home model keeps the retry and credit grant figures above
     - The home checks every retry and credit grant in every run, and the
       test prints the measured range
     - ``top_retry_timing_mixed``, ``top_retry_timing_grant_first_mixed``
   * - Every credit counter at zero with work waiting, and one credit per counter
     - Home holds each counter in turn, model order and data checks
     - ``top_fabric_credit_starve_*``, ``top_fabric_one_credit_*``, ``top_rand_one_credit_mixed``
   * - Full tracker pools of each kind
     - Home holds grants and completions until every tracker is busy
     - ``top_fabric_trackers_full_*``
   * - Every stream state transition, drain and re-enable racing a failure
     - ``S_STATUS`` against the model's allowed states
     - ``top_fabric_stream_states_*``
   * - Reset with lines blocked and credits reserved, access in cycle 1
     - Home abandons and restores, model responses after reset
     - ``top_fabric_reset_busy_*``, ``top_reset_mid_*``, ``top_first_cycle_*``
   * - A new op looks its line up in the cycle a read that is the line's
       tail leaves
     - Sweep of the read's last flit around the new op's arrival, home line
       check, latency on both sides of the leaving cycle
     - ``top_read_leave_lookup_*``
   * - W data ahead of its AW, also while every write tag is held
     - Model data and commit checks, no request while the tags are held
     - ``top_w_ahead_of_aw_*``
   * - Several untagged read ops of one burst behind an older burst of its ID
     - SLVERR beats with RDATA zero and RUSER all ones, beat count and RLAST
       against the model
     - ``top_untagged_read_lines_*``
   * - Every row of the design review
     - See *Design review*
     - see *Design review*

Formal proofs
=============

The bridge's proofs in ``make formal`` run SymbiYosys at 4 write and 4 read
trackers and 2 streams, and at the top level also at 2 slices and 256 bits. A proof counts
only when it ends in PASS, and a bounded proof says nothing past its depth. The
times below were measured on the shared development machine at a load average
between 20 and 30.

Commit order, responses and the acknowledge bound
-------------------------------------------------

The top-level proofs drive the bridge from ``mkc_top_env``, which holds only
assumptions:

* a legal AXI master with bursts of 1 or 2 beats of every type and size and
  any ID, address and user bits, whose W beats follow their AW (narrower than
  AXI4) with at most 4 AWs waiting for W data (the response proof also keeps
  at most 4 reads of its watched ID open),
* an idle APB port, so no stream is re-enabled or drained and no timeout fires
  within the depth,
* a home that keeps the credit rules and is otherwise free, so it can send any
  grant, completion, retry or data flit, unexpected ones included.

The write and read buffers are replaced by a RAM of the same name whose read
data is free (``formal/mkc_ram_1r1w_free.sv``). No property below depends on
line data, so a pass holds for the real buffers too, and every SECDED outcome
of the buffers can happen, including double-bit errors that fail a write. The
narrower RAMs, which hold burst and line fields, stay real.

.. list-table::
   :header-rows: 1
   :widths: 22 44 10 14 10

   * - Proof
     - Property
     - Level
     - Method
     - Time
   * - ``formal_mkc_top_order``
     - A strict commit acknowledge finds every older write of its stream
       acknowledged, dropped, or failed or aborted before it was allocated. No
       write younger than a failure seen in cycle F commits in F+4 or later.
       Every acknowledge names a live write. A ready write is acknowledged
       within the bound of *Mackerel-IOCU interface*, section "Write commit
       order"
     - top
     - BMC, depth 24
     - 82 s
   * - ``formal_mkc_top_order_cover``
     - A second failure in one stream (step 18), the first commit (20), a
       commit within F+3 of a failure and an abort acknowledge (21), and a
       strict commit after an older write of its stream (22) are reached, with
       reads left out
     - top
     - cover, depth 23
     - 178 s
   * - ``formal_mkc_top_resp_b``
     - For one watched write ID: a B only for a burst past its WLAST in an
       earlier cycle, and a B held until taken
     - top
     - BMC, depth 15
     - 58 s
   * - ``formal_mkc_top_resp_r``
     - For one watched read ID: an R beat only for an AR accepted in an
       earlier cycle, RLAST exactly on the last beat of the oldest open burst,
       and an R beat held until taken
     - top
     - BMC, depth 17
     - 66 s
   * - ``formal_mkc_top_resp_cover``
     - A B taken with two B of the ID owed (step 9), a multi-beat R burst
       ending with another one open (14) and an OKAY R beat from the fabric
       (16) are reached
     - top
     - cover, depth 17
     - 53 s
   * - ``formal_mkc_oe_progress``
     - A commit candidate of ``mkc_oe_commit_select`` goes unpicked for at
       most 2·``NUM_WR_TRACKERS`` - 1 cycles of a run in which it stays a
       candidate and the response credit is available
     - unit
     - k-induction, depth 8
     - 1 s
   * - ``formal_mkc_oe_progress_cover``
     - The pick comes in the last cycle of the bound
     - unit
     - cover, depth 12
     - 2 s

Notes on the top-level order proof:

* Age, stream and relaxed bit of a write come from its allocation inside the
  top, and so do drops and abort marks, which no port shows. Acknowledges,
  completions and data flits are taken at the ports.
* A failure counts from cycle F as defined in *Mackerel-IOCU interface*,
  section "Write failure", for an error completion. The tracker's own failure
  event covers buffer double-bit errors (in cycle F as well) and any failure
  the port view misses.
* The exception for a write that failed or was aborted before the younger AW
  was accepted is checked at the younger write's allocation, which comes later.
  The F+4 rule covers the writes in between.

The acknowledge bound is proved in two parts. ``formal_mkc_oe_progress``
proves the arbitration by k-induction on the commit selection alone. It
assumes that a candidate stays one until its pick or a hold of its stream, and
the bound checker asserts this on the ordering engine in every
simulation (assume-guarantee). The top-level BMC checks the whole bound at the
ports within its depth, which is too short for four writes to compete.

Every property has a concurrent SVA twin in
``dv/checkers/mkc_iocu_order_props.sv``, bound at the top. The twins check the
response rules for every ID rather than a watched one and let W lead AW. They
restart the failure clock of a stream when it returns to NORMAL, because the
simulations re-enable streams. We ran 21 top-level runs with them on and all
passed: ``top_rand`` on the default, small and mixed configurations, four
``top_rand_errors_*`` runs, ``top_second_failure_*``,
``top_reenable_fence_mixed``, ``top_split_abort_flag_mixed``,
``top_chain_contained_mixed``, ``top_relaxed_fence_*``, ``top_early_b_default``,
``top_late_b_default`` and five runs with retries, drops, timeouts or a reset.
With the two bounds tightened, relaxed writes put under the order rule and the
B and RLAST expectations shifted by one, ``top_rand_small`` fails on each of
those assertions, so the twins do see the events they check.

Not proved here: that every accepted burst gets its B or R burst at all (the
proofs rule out extra, early and misplaced responses only), longer bursts,
drain, re-enable and timeouts at the top level, and anything past the BMC
depths. Design review rows R9 and R14 name the property that no write commits
after a failure in its stream, which ``formal_mkc_top_order`` checks. Its
covers reach a commit next to a failure and a second failure in one stream
within the depth.

Line ownership, tags, credits and resend
----------------------------------------

These proofs run at 4 write and 4 read trackers, 2 streams and 2 slices (256
bits where the data width matters). At the top level a second operation on a
line can send only about 20 cycles after reset (AW and W, split, request,
grant, data, completion and acknowledge). A BMC of line ownership through
``mkc_top_env``, with the master kept to four lines, took 2 minutes to reach
step 13, and a BMC of the fabric port alone takes over a minute for step 16.
We therefore prove each property on the unit that implements it. The other
units are replaced by assumptions that the specification or the neighbouring
unit guarantees. Every such assumption is also a concurrent assertion in
``mkc_iocu_ownership_props``, bound to the top level, so the top-level tests
check it. The same checker holds the simulation
twin of each property, stated at the ports where the property is visible
there.

.. list-table::
   :header-rows: 1
   :widths: 18 38 16 14 14

   * - Proof
     - Property
     - Level
     - Method
     - Time
   * - ``formal_mkc_own_line``
     - A watched line has at most one operation holding it on the fabric, of
       either kind. A write holds it from the cycle its request is at the
       port until the cycle its acknowledge is, a read through its last data
       flit. Every holder is live and unblocked in the line CAM.
     - ordering engine
     - k-induction, depth 1
     - 18 s
   * - ``formal_mkc_own_cover``
     - The ownership proof reaches a write and then a read taking one line
       in turn, and two writes doing so.
     - ordering engine
     - cover, depth 7
     - 170 s
   * - ``formal_mkc_tags``
     - The front end is offered only free tags. A write tag is freed once per
       allocation, by its acknowledge or by its drop retire, never both, and
       the trackers hold exactly the allocated tags. A read tag leaves its
       line chain once and is read out once before it is free again.
     - write tracker, read tag table
     - k-induction, depth 4
     - 2 s
   * - ``formal_mkc_fp_credit``
     - On each request lane, the response and the data channel, the credits
       the home has handed out equal the bridge's counter, its registered
       credit wire and the messages picked but not yet past the port. On each
       RX channel, the home's credits, the message in the input register and
       the credits owed back add up to ``RX_CREDITS``.
     - fabric port
     - k-induction, depth 2
     - 4 s
   * - ``formal_mkc_fp_resend``
     - A watched refused request is resent by the bound in *Mackerel-IOCU
       interface*, section "Retry and credit grant", and never resent without
       its retry and its grant.
     - fabric port
     - BMC, depth 14
     - 19 s
   * - ``formal_mkc_fp_cover``
     - The resend proof reaches a grant ahead of its retry, a resend in the
       cycle after its grant and a resend in the last cycle of the bound.
     - fabric port
     - cover, depth 14
     - 156 s

The times were taken on the shared development machine at a load of about
20. At a load of about 45 the resend proof at depth 15 and the fabric port
cover run went past their 300 s limit.

The unit harnesses assume the following of their neighbours:

* The front end allocates the tag offered in that cycle.
* The ordering engine acknowledges a write that offered itself in the
  previous cycle and was not acknowledged then, and only with a response
  credit.
* The fabric port sends a new request only for a tracker asking for it
  unblocked, once per allocation, and a resend only after a retry.
* A write is dropped only unsent and unblocked. A read is released unsent or
  from the second cycle after its last data flit, and the R path reads a read
  line out once.
* The home keeps its obligations and sends nothing without a credit.

The ownership proof runs over the ordering engine harness and takes that
harness's model and line CAM checks as assumptions, because
``formal_mkc_oe_cam`` proves them in a wider environment. In that harness a
write fails only after it has sent its request, so a write dropped after a
timeout before its request is left to the simulation twin.

The resend proof is bounded. It holds the line address to its low three bits,
because the lanes use an address only through its slice. The cover run
reaches a resend in the last cycle of the bound at step 13, after three other
resends of its lane, so the bound is tight at this size and depth 14 includes
that case. The port-level twin checks the bound for every tag in every
top-level run.

We ran ``top_rand`` on the default, small and mixed configurations,
``top_rand_retry_small``, ``top_rand_retry_mixed``,
``top_rand_grant_first_default``, ``top_rand_errors_default``,
``top_rand_errors_mixed``, ``top_rand_errors_late_default``,
``top_rand_errors_late_mixed`` and ``top_rand_errors_drop_default`` with the
checker on, and all passed. So did 23 runs on the small and mixed
configurations with resets, timeouts, drops and heavy retries:
``top_reset_mid_*``, ``top_reset_ack_transit_*``, ``top_alloc_retire_race_*``,
``top_same_line_*``, ``top_tag_reuse_ack_*``, ``top_timeout_behind_write_mixed``,
``top_timeout_behind_read_mixed``, ``top_timeout_race_mixed``,
``top_chain_contained_mixed``, ``top_reenable_fence_mixed``,
``top_drop_w_lag_mixed``, ``top_rand_drop_mixed``,
``top_rand_errors_drop_mixed``, ``top_retry_timing_mixed``,
``top_retry_timing_grant_first_mixed``, ``top_retry_older_mixed``,
``top_rand_retry_heavy_mixed`` and ``top_wbuf_ded_mixed``. With the resend bound shortened by N,
``top_rand_retry_small`` fails on it, and with a read released at its first
flit instead of its last, ``top_rand_small`` fails on the release assertion.

The proofs cover the design review's rows R3 (``formal_mkc_fp_resend`` and
``formal_mkc_fp_cover``, grant ahead of its retry) and R7
(``formal_mkc_own_line``, two operations in flight on one line).

Hazard CAM of the home
----------------------

The home's proofs drive ``mkc_hn_hazard_cam`` from ``mkc_hn_cam_formal`` at 2
home trackers, 1 bridge write tracker, 1 eviction tracker, 4 sets of 2 ways
and the lines 0 to 11, so each set has three lines for two ways. The harness
copies the pipeline's hazard register and release path, the read, correct,
compare and decide stages with their orphans and stall, and the eviction
tracker's busy bit. Of the trackers it assumes that:

* a new request takes a home or bridge write tracker that is not busy,
* only a busy tracker frees, and at most one waiting entry frees in a cycle,
* a tracker makes at most one filter update, to the way it was given at
  decide (its hit, a free way or the victim),
* the eviction tracker writes its way invalid before it frees, and the
  victim's requester neither writes nor frees before that. Only requests of
  the CPU ports allocate, and those are never abandoned.

In the chain proof the lookup result is free, and the victim line is assumed
to have no transaction other than one freeing in the decide cycle, and to
differ from the line of every item in the hazard, read, correct and compare
stages. The victim proofs take the lookup from ``mkc_hn_sf_compare`` over a
model of the filter with every taken update applied, and check that rule
instead.

.. list-table::
   :header-rows: 1
   :widths: 26 44 16 14

   * - Proof
     - Property
     - Method
     - Time
   * - ``formal_mkc_hn_cam_chain``
     - Every waiter's predecessor is busy and on its line, and every entry
       reaches its line's holder without a cycle. No two entries hold one
       line or wait behind one entry. The tail bit is set exactly on the last
       entry of each chain, so a line with a transaction has one tail. A new
       request on a line with a transaction waits.
     - k-induction, depth 8
     - 9 s
   * - ``formal_mkc_hn_cam_cover``
     - The chain proof reaches a waiter behind a waiter, a request giving up
       with a waiter behind it, a join behind a tail unlinked in the same
       cycle and a new request joining behind the request that gives up.
     - cover, depth 20
     - 6 s
   * - ``formal_mkc_hn_cam_victim``
     - No victim candidate of a live item in compare has a transaction on its
       line, and no free way is held. The victim line of an eviction has no
       transaction and is not the line of the hazard item.
     - BMC, depth 12
     - 63 s
   * - ``formal_mkc_hn_cam_victim_oneway``
     - The same at 1 way and the lines 0 to 7.
     - BMC, depth 13
     - 100 s
   * - ``formal_mkc_hn_cam_victim_cover``
     - The victim proof reaches an eviction in a set with a waiter, one in a
       set with a released waiter that has not re-entered, the decide stage
       taking the next candidate because the victim line enters the hazard
       stage, and a give-up for want of a next candidate.
     - cover, depth 20
     - 79 s

The victim proofs are bounded. Their cover run reaches the eviction beside a
released waiter at step 10 and the next-candidate case at step 11, so the
bound includes those cases. At depth 13 the two-way proof passes in 199 s.
Induction does not close on the victim properties without invariants that
tie the filter model to the way records, which the harness does not have.

The chain properties have SVA twins in the CAM's bound checker, which every
run of the pipeline's unit bench evaluates at its full size.

System testbench
================

The system bench ``tb_system`` (``dv/system/``) connects the bridge to one
``mkc_home`` per slice, with ``slice_id`` strapped to the slice number and the
I/O link reset tied to the main reset. It reuses the bridge bench's traffic,
burst and configuration classes from ``dv/top/`` and adds its own models of
the fabric, the memories and the CPU caches. Expected values come from a line
history kept by the bench, never from either design.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Piece
     - Contents
   * - Fabric
     - Splits the bridge's fabric port by the slice field and merges the
       eight I/O ports back, with credits on both sides. The bridge gets 32
       credits per counter and each home 16 per tx channel. Requests and
       data keep their order per slice, and acknowledges keep one queue in
       bridge order. Every hop takes 2 cycles.
   * - Memories
     - One AXI4 slave per home, one line per burst, each answered after 40 to
       70 cycles, R and B in any order across IDs. A region of lines that
       only the error run reads answers SLVERR or poison.
   * - Caching agent
     - One cache on CPU port 0 of every home. It loads, upgrades, stores to
       lines of its own, writes back and evicts at random, holds the
       bridge's data and flag lines in S or UC, and answers snoops after 10
       to 30 cycles.
   * - Observer
     - A second cache on the last CPU port. It reads flag lines, and once it
       sees a flag set it reads every data line written before that flag in
       the stream, through its cache.

The bench checks:

* Every data flit a home sends, to an agent or to the bridge, holds the
  line's latest value, where a bridge write becomes the latest value when
  its commit acknowledge is at the home's port and a store when the owner
  makes it. Snoop data is checked the same way.
* Every OKAY R beat holds a value the line had from the AR handshake on, and
  beats of the failing memory lines are SLVERR with the right RUSER.
* Write requests, data and acknowledges at each home match the bridge's
  line ops, and each home applies the commits of a stream in the order the
  bridge sent them.
* A strict write commits only after every older write of its stream was
  acknowledged in an earlier cycle, and no younger write commits from F+4
  after a failure in cycle F.
* Every AW gets one B and every AR its beats, in ID order.
* A data line read after its flag is at a version no older than the write
  made before the flag.
* At the end, memory holds the latest value of every line that no cache
  holds dirty.

The homes are built with two CPU ports, 32 home trackers, two eviction
trackers and a 256-set, 4-way snoop filter (configuration ``system_default``),
because eight homes at the default sizes take too long to build with
Verilator. The bridge keeps its default size.
The configuration ``system_small`` shrinks both blocks (eight write and eight
read trackers, eight home and write trackers, a 16-set, 2-way filter) and runs
the producer-consumer and error tests only, with far more evictions.

.. list-table::
   :header-rows: 1
   :widths: 30 14 56

   * - Run
     - Target
     - Traffic
   * - ``system_wr_throughput_nocopy``
     - 0.9
     - Strict full-line writes of one stream, no CPU copies
   * - ``system_wr_throughput_snoop``
     - 0.9
     - The same, with every line first read by the agent, so every write
       snoops it
   * - ``system_rd_throughput``
     - 0.9
     - Full-line reads over 16 IDs
   * - ``system_producer_consumer``
     - \-
     - Random producer-consumer traffic over four streams with the agent and
       the observer active
   * - ``system_errors``
     - \-
     - The same, with bridge reads of memory lines that fail
   * - ``system_producer_consumer_small``, ``system_errors_small``
     - \-
     - The two runs above at ``system_small``

Throughput is measured as lines per cycle between the 10th and the 90th
percentile of the commit acknowledges (writes) or of the last R beats of the
line ops (reads), and printed on a ``RESULT`` line.

Mutants
=======

Each block keeps one table of one-line RTL faults (deliberate test bugs),
``dv/mutants/table.tsv`` for the bridge and ``dv/mutants/home_table.tsv`` for
the home. ``dv/mutants/draw.sh`` drew 30 lines of each with ``shuf`` and picked
each fault from a fixed list of operators. A row keeps its fault and is found
by its old text when other edits move it. ``make mutants`` applies every row of
both tables to a copy of the tree, runs the tests the row names, and prints each
table's counts. A survivor passes only if its eqy proof in
``dv/mutants/equiv/`` passes in the same run (rows listed in
``dv/mutants/equivalent.tsv`` and ``dv/mutants/home_equivalent.tsv``) or if it
is one of at most two waived rows of its table, each with a reason.

The bridge's table has 31 rows. Rows m009, m025, m028 and m029 left it when
their lines were rewritten, after each had been killed, and m031 to m034 were
drawn in their place. Row m035 was added by hand from a probe of the untagged
read count. Every row is killed except m013, which is proved equivalent at 8
write and 8 read trackers and one stream.

The home's table has 33 rows. Rows h014, h017, h023 and h024 left it when
their lines were rewritten, before they had been run, and h031 to h034 were
drawn in their place. Three of them came back under their own numbers, with
the same fault on the line that now does the same job:

- h014, the pick of the ingress's error record (``error_first``), which used
  to be the round-robin read of ``error_q``
- h017, the I/O write lane's tag on the second read port of the tag table,
  now taken from the arrival registers instead of the queue heads
- h023, the live term of a refusal candidate (``candidate_live``), which took
  over from the single refusal order's ``head_live`` when each port got its own
  queue

Row h024 stays out. Its line cleared the refusal list's overflow flag, and the
flag left the design when each queue got one place per tag. The pipeline rows
are killed by ``home_pipeline_rand_oneway`` and the ECC run, since the
pipeline bench ends a run that takes no request and frees no tracker for a
bound of cycles. Rows h006, h010 and h030 (tracker) are proved equivalent,
h018 (ingress) is waived, and every other row is killed by one run at the
smallest size that catches it.

Make targets
============

.. list-table::
   :header-rows: 1
   :widths: 16 16 68

   * - Target
     - Runs
     - Contents
   * - ``lint``
     - CI
     - Verilator ``-Wall`` and slang on every configuration, each waiver
       with its reason, and ``verible-verilog-format --verify`` on every RTL
       file
   * - ``test``
     - CI
     - Unit and top-level tests from ``dv/tests.list``
   * - ``elab``
     - CI
     - Yosys reads the design through slang and finds no latch, loop,
       undriven or multiply driven net
   * - ``model``
     - outside CI
     - The rumur protocol models, see *Protocol models*
   * - ``synth``
     - outside CI
     - Synthesis and timing of the default configuration
   * - ``pnr``
     - outside CI
     - Layout of the reduced cuts of *Mackerel-IOCU design*, section
       "Layout", their report, and the gate-level checks of ``dv/gate`` on
       the synthesized netlist of the small configuration
   * - ``coverage``
     - CI
     - The runs of ``test``, built with Verilator line and user coverage.
       At least 90% of the lines and of the branches under ``rtl/``, every
       exclusion of ``dv/coverage/exclusions.list`` with its reason, and
       every cover point of ``dv/coverage/cover_points.list`` hit
   * - ``formal``
     - CI
     - The SymbiYosys proofs listed above
   * - ``mutants``
     - CI
     - Every row of the bridge's and the home's one-line RTL fault tables,
       each run against the tests its row names, and the eqy proofs of the
       rows that are equivalent to the design

When ``test`` and ``coverage`` are given together, the tests run once,
instrumented, inside ``coverage``, with the same PASS and FAIL lines.

Coverage
========

Coverage per unit from ``make coverage``. Verilator counts procedural lines and
the arms of every ``if``, ``case`` and ``?:``, and continuous assignments carry
no points. A point counts when any run of any configuration hits it. The home
node is printed apart and is not in the total until every home unit runs at the
home's top level.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Unit
     - Lines
     - Branches
   * - Front end
     - 100.0% (298/298)
     - 100.0% (124/124)
   * - Ordering engine
     - 99.4% (314/316)
     - 99.3% (145/146)
   * - Write tracker
     - 100.0% (162/162)
     - 98.6% (69/70)
   * - Read tracker
     - 100.0% (366/366)
     - 100.0% (150/150)
   * - Fabric port
     - 100.0% (323/323)
     - 100.0% (112/112)
   * - Containment
     - 94.2% (323/343)
     - 100.0% (112/112)
   * - Registers
     - 100.0% (118/118)
     - 100.0% (53/53)
   * - Common
     - 100.0% (72/72)
     - 100.0% (40/40)
   * - Bridge total
     - 98.9% (1,976/1,998)
     - 99.8% (805/807)
   * - Home node
     - 98.5% (2,911/2,956)
     - 96.0% (972/1,012)

The 20 containment lines that no run reaches are the bodies of four constant
functions that build the source masks of the log lookups and of the log order.
They are evaluated at elaboration, so Verilator never counts them as executed.
No cover point or directed test yet reaches the new cases in which a record is
lost for want of a line lookup (two events on one lookup within two cycles).

Status
======

Every run in ``dv/tests.list`` passes except those listed in
``dv/known_failures.list``, and the README gives the measured figures, the
known issues and the make target of each figure.
