=============
Design review
=============

Before design work began, the architecture plan was given, with the
requirements, to reviewers who had no part in it. They worked concrete cases
through the plan cycle by cycle and recomputed its budgets. Every fault below
comes with the case that breaks it. The plan was changed as stated in the fix
column, and the interface and design documents describe the fixed design. The
last column names the test or run that covers each row.

.. list-table::
   :header-rows: 1
   :widths: 5 8 35 32 20

   * - Row
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - R1
     - high
     - An AW takes write tag 5 while the master holds its W beats back for 40
       cycles. The line requests the fabric as write-full straight away, the
       grant reads slot 5 while it still holds the previous line, and stale
       data commits. Sparse strobes break it the same way.
     - A write line requests the fabric only after its last W beat is in the
       write buffer, which is also when full or partial is known.
     - ``top_rand_*`` (W lags AW by 0 to 64 cycles, sparse strobes, tags reused) and ``frontend_rand``
   * - R2
     - high
     - Tag 3 retires in the cycle in which tag 9 of the same stream allocates.
       Row 9 copies bit 3, nothing ever clears it, tag 3 is reused by a younger
       write and the two writes wait on each other. Fence vectors, the line CAM
       and the ID CAMs have the same race.
     - Every new entry is built from next-cycle state. Writes that retire,
       complete or leave in the allocation cycle are masked out.
     - ``order_engine_*`` directed cases, the bound checker's row and fence properties, the ordering engine proofs of ``make formal``, and ``top_alloc_retire_race_*``
   * - R3
     - high
     - Slice 2 refuses tag 7 and sends its credit grant at once. The grant
       overtakes the retry, finds an empty retry list and is lost, so tag 7 is
       never resent.
     - Each slice counts grants that have no refusal yet. A retry that finds
       the count above zero is resent at once.
     - ``fabric_port_s1`` and ``fabric_port_s2`` (both orders), ``top_rand_grant_first_default``, and the proofs ``formal_mkc_fp_resend`` and ``formal_mkc_fp_cover`` of ``make formal`` (grant before retry, resend bound)
   * - R4
     - high
     - W1 (flag 1) is acknowledged and W2 (flag 2, same line) is released in
       the same cycle. W2's request reaches the home before W1's acknowledge,
       is merged, and the CPU sees flag 2 before the data write between them
       has completed.
     - A home obligation: a bridge request for a line the bridge holds blocked
       waits for that line's acknowledge.
     - the home model's assertion in every ``top_*`` run, and the message model in *Protocol models*
   * - R5
     - high
     - The commit pick is registered and the age column clears a cycle later,
       so the next write of a stream is eligible only every second cycle and
       one stream commits 0.5 lines per cycle.
     - A picked write counts as acknowledged in the next cycle's row test, and
       the response credit is taken at pick time.
     - ``top_wr_throughput_default``, the commit rate of ``order_engine_*``, and the cycle model in *Protocol models*
   * - R6
     - high
     - A data burst and its flag burst of stream 3 wait in the splitter when an
       older write of the stream fails. The abort reaches only lines that hold
       tags, the rest split later as normal writes, and after a re-enable the
       flag commits over the lost data.
     - The abort marks every burst of the stream that is not fully split. Its
       remaining lines take no tag and answer SLVERR, and the mark survives a
       re-enable.
     - ``top_split_abort_flag_mixed``
   * - R7
     - high
     - T1 (stream 5) holds line L, T2 (stream 3) waits on T1 and T3 waits on
       T2. Stream 3 is contained, T2 is dropped and releases T3 while T1 is
       still in flight, so two operations are in flight on L.
     - A dropped write stays in its line's hazard chain until its predecessor
       releases it.
     - ``top_chain_contained_mixed``, with the home model's line check in every ``top_*`` run, and the proof ``formal_mkc_own_line`` of ``make formal`` (one operation per line across both tracker kinds)
   * - R8
     - high
     - A dropped write frees tag 20 before its W beat arrives. Tag 20 goes to
       a line of another stream, the late W beat overwrites slot 20, and the
       other stream commits the wrong data. The B also leaves before WLAST.
     - A dropped write keeps its tag until its W data has been taken and
       discarded, and no B is sent before WLAST.
     - ``top_drop_w_lag_mixed``
   * - R9
     - high
     - Write F completes with an error. The error clears a strict read's
       fence bit, and a relaxed younger write is picked for commit in the
       next cycle, both before the abort marks them. The read returns OKAY
       over a failed write and the relaxed write commits after the failure.
     - One failure-pending bit per failed write holds the stream's commit
       picks and fence releases until the marks are in place. The hold is a
       flop set in the cycle after the failure is decoded, and the failing
       write shows no abort acknowledge earlier, so a strict younger write
       cannot be picked in between. Error completions never clear fence bits.
     - the ``order_engine_*`` directed cases (``test_failure_gap``), the proofs ``formal_mkc_oe_age``, ``formal_mkc_cu_hold`` and ``formal_mkc_top_order`` (bounded) of ``make formal``, the cycle model in *Protocol models* and ``top_relaxed_fence_*``
   * - R10
     - medium
     - The bridge is reset while the home blocks lines for it and holds
       reserved credits. The lines stay blocked for good, and a reused tag
       deadlocks after reset.
     - A home obligation: on a link reset the home applies every acknowledge
       the bridge has already sent, then abandons every other outstanding
       transaction of the bridge before it returns its initial credits.
     - ``top_reset_mid_*`` (reset with lines blocked and a refused request owed its resend, then traffic to the same lines) and ``top_reset_ack_transit_*``
   * - R11
     - medium
     - Strict reads and writes in one stream at 14 GB/s each way. Each read
       holds its tag through a fence wait of about 60 cycles, so a slot lives
       about 158 cycles and 96 slots carry 0.61 of the 0.66 lines per cycle
       needed.
     - Strict read bursts wait in a fence queue before they are split, so a
       fenced read holds no tag and no buffer slot.
     - ``top_mixed_throughput_default``
   * - R12
     - medium
     - The budget figures were optimistic. A write tracker lives about 66
       cycles rather than 60 and a read slot about 104 rather than 95, and the
       retry figure drops below 0.75 lines per cycle if the home refuses later
       than about 7 cycles.
     - Budgets corrected, tracker overhead outside the home latency limited to
       10 cycles, and the home model's refusal and grant latencies fixed in
       *Mackerel-IOCU verification*.
     - ``top_wr_throughput_default``, ``top_rd_throughput_default`` and ``top_mixed_throughput_default`` print the tracker lifetime they measure

Second review
=============

A later reading of the plan against the requirements, with nothing run, gave
the cases below. We wrote a directed test for each and ran it on the design as
it stood. Two cases were already handled by the design and three needed a
change, in the specification, the home obligations or the RTL.

.. list-table::
   :header-rows: 1
   :widths: 5 8 35 32 20

   * - Row
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - R13
     - high
     - Strict read A (stream 0, ID 5) waits on its fence behind a slow write.
       Relaxed reads B (64 lines) and C (32 lines) of ID 5 skip the fence and
       take all 96 read tags. Their data cannot leave before A's, and A, never
       sent, waits for a tag with no deadline, so every read hangs.
     - None needed. A read burst is released to the splitter only after the
       older burst of its ID, and a relaxed burst whose ID predecessor is on
       the fence path follows it through the strict FIFO with an empty fence.
     - ``fence_id_long_relaxed`` in ``order_engine_*`` and ``top_fence_read_tags_default``
   * - R14
     - high
     - W2 of stream 0 fails, and a cycle later the older W0 fails too. If the
       hold clears once W2's abort marks are in place, W0's broadcast comes a
       cycle or more later and relaxed W1 (younger than W0, older than W2)
       commits in between.
     - None needed. The hold of a stream is the OR of one pending bit per
       failed write, so it stays until every failure seen in the stream has
       had its marks applied.
     - ``test_second_failure`` in ``order_engine_*``, ``formal_mkc_cu_hold`` and ``formal_mkc_top_order`` (bounded) of ``make formal`` and ``top_second_failure_*``
   * - R15
     - high
     - W0 (data, slice 0) and W1 (flag, slice 1) of one stream are
       acknowledged with commit. Slice 1 applies its acknowledge and the flag
       is visible, while W0's acknowledge still waits at slice 0 when the link
       resets. Slice 0 abandons W0 and restores the old data, and the CPUs
       read the new flag over old data.
     - A home obligation in *Mackerel-IOCU interface*: on a link reset the
       home first applies every acknowledge the bridge sent before the reset,
       then abandons and restores the rest.
     - ``top_reset_ack_transit_*``
   * - R16
     - high
     - Write W0 to line X is sent and its completion is lost. Read R of a
       healthy stream waits on W0 in the hazard chain. W0 times out but never
       leaves, and R is armed only when first sent, so R never gets a response
       and its ID is stuck behind it. A lost read blocks a later write the same
       way.
     - A tracker is armed when its line op is ready (write data in, or read
       split), even while a hazard holds it. One that times out unsent is
       answered (a read SLVERR, a write fails) and never sent, and it keeps its
       place in its line's chain.
     - ``top_timeout_behind_write_mixed``, ``top_timeout_behind_read_mixed`` and ``top_rand_drop_mixed``
   * - R17
     - high
     - Unissued write D of stream 0 is dropped by an abort and keeps its tag
       while it waits in its hazard chain behind a read that never finishes.
       The stream is re-enabled at once and a strict read snapshots D into its
       fence, which clears only on an OK completion or on D's retire, so the
       read never goes out. A failed write whose completion is lost holds new
       strict writes of the stream the same way through its age column.
     - A write that failed or was aborted is dead. A dead write holds no
       commit turn of a later strict write (its age bits stay, so a late
       failure still aborts writes accepted after a re-enable), a new fence
       leaves it out, and a fence bit clears when its write dies, in the same
       cycle that the abort marks every read fenced on it.
     - ``fence_drop_after_reenable``, ``dead_in_snapshot``, ``dead_in_age_row`` and ``dead_alloc_around_broadcast`` in ``order_engine_*``, the proofs ``formal_mkc_oe_age`` and ``formal_mkc_oe_fence`` of ``make formal``, and ``top_reenable_fence_mixed``

Home node plan
==============

The plan of the directory home node was given, with the requirements and the
bridge's fabric port specification, to a reviewer who had no part in it. The
reviewer worked ordinary traffic, limits, errors and the budgets through it.
The plan was changed as stated in the fix column, and *Mackerel home
interface* describes the fixed design. The runs named below are in
``dv/tests.list`` or ``make model``; a run listed in ``dv/known_failures.list``
is named as failing.

.. list-table::
   :header-rows: 1
   :widths: 5 8 35 32 20

   * - Row
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - H1
     - high
     - Set S is full and its oldest way holds line V. The bridge sends W1
       (write Y, Y in set S) and then W2 (write V), and W2 completes and
       blocks V until its acknowledge. A CPU ReadShared of Y, ahead of W1 on
       Y, picks V as victim and its eviction waits on V. W1 waits on the
       ReadShared, which waits on the eviction, which waits on the
       acknowledge of W2, which waits on W1.
     - A victim is never a line with a transaction in the hazard CAM,
       entries written in the same cycle counted. A request that finds no
       victim or no eviction tracker gives its line to the next waiter and
       goes to the tail of the line's wait chain.
     - ``home_h1_victim_blocked_oneway`` and ``_default`` (this sequence),
       scenario 2 of the message model ``home_message`` (``make model``),
       the victim runs and ``race_flight`` runs of the pipeline unit
       bench, ``home_victim_waiter_default``, ``_oneway`` and
       ``home_victim_ack_*`` (a released waiter's line offered as a
       victim), ``home_victim_arrival_*`` and
       ``home_evict_every_miss_oneway`` (a request for the victim line
       arriving in every cycle around the victim's decide),
       ``home_victim_give_up_*`` (a request that gives up and goes to the
       tail), ``home_victim_rand_oneway``, and the hazard CAM proofs
       ``mkc_hn_cam_chain`` and ``mkc_hn_cam_victim`` (``make formal``)
   * - H2
     - high
     - Eight home trackers and four CPU ports leave three shared trackers
       and one I/O reserve. Younger bridge writes W2 to W5 take all four and
       wait for acknowledges that need W1, which was refused behind W5 and
       never gets a tracker.
     - Bridge writes get a pool of their own, at least as large as the
       bridge's write tag count. Trackers past their acknowledge free
       without waiting, so a refused write always gets one. Reads and
       caching requests keep the shared pool with a reserve per port.
     - ``home_h2_min_pools_minpool`` (failing, listed), the ingress unit
       runs at the smallest pools (``home_ingress_3``, ``_5``), and the
       message model ``home_message`` at the smallest pool sizes
   * - H3
     - high
     - A CPU holds X dirty. The bridge's write-partial of X snoops it, and
       the dirty data moves into the write's old line. The I/O link reset
       comes before the completion, the write drops its data, and the dirty
       line is lost.
     - On a link reset a write that has snooped collects every response and
       makes its snoop filter update, then rolls back as an abort would,
       writing the old line when it is dirty.
     - The tracker unit runs ``home_tracker_*`` (the link reset in each
       phase of a snooping write), scenario 1 of ``home_message``, and
       ``home_h3_link_phases_default`` and ``_small`` and the link reset
       sweeps ``home_link_reset_sweep_default`` and ``_small`` (a write over
       a dirty line) at the home's top level
   * - H4
     - medium
     - A bridge write is acknowledged and its tag reused. Its memory B then
       times out and the home sends a non-data completion on the tag, which
       the bridge takes as the new write's completion and contains the
       stream. A freed tracker would also route the late B to its next
       transaction.
     - A timeout after the requester has its answer is only logged as
       fatal, with ``irq_fatal``. A timed-out tracker keeps its index and
       line until its missing responses arrive and are dropped.
     - The tracker unit runs ``home_tracker_*`` (a missing B after a
       commit, a missing R and a missing snoop response, each followed by
       reuse of the tag), and ``home_h4_timeouts_default`` at the home's top
       level (failing, listed)
   * - H5
     - medium
     - Every caching request reads and writes the snoop filter once. With two
       one-port banks and writes winning, alternating allocating misses reach
       0.8 requests per cycle and random ones about 0.67, short of one per
       cycle.
     - Four banks by the two low set bits, update writes queued per bank
       (twelve deep) and written in free cycles, lookups forwarded from the
       queue.
     - Runs ``home_pipeline_h5_throughput_default`` and
       ``home_pipeline_h5_throughput_2_default`` (allocating misses over
       random sets, reporting requests per cycle and the deepest bank queue),
       ``home_h5_alloc_rate_default`` at the home's top level, and the
       pipeline model ``home_pipeline`` of ``make model``
