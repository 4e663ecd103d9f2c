// Directed read fence cases, placed as one block in the test sequence of the bench.
begin : fence_cases
  int cov_drop_at_snapshot;
  int cov_drop_after_snapshot;

  // ID ORDER WITH LONG RELAXED READS
  // Strict read A (stream 0, ID 5) waits on a write that has not completed. Relaxed reads B
  // (64 lines) and C (32 lines) of ID 5 follow. Released first, they would take every read tag
  // while the read tracker keeps their data back behind A, so neither may leave before A.
  begin : fence_id_long_relaxed
    oe_wburst w;
    oe_rburst a;
    oe_rburst b;
    oe_rburst c;
    longint   lines_b[$];
    longint   lines_c[$];
    announce("fence_id_long_relaxed: relaxed reads of one ID behind a fenced read");
    knobs_quiet();
    w = dir_aw(0, 1'b0, {pick_line()});
    w.hold_completion = 1;
    wait_allocated(w);
    if (w.ops.size() == w.lines.size()) begin
      wait_until_sent(w.ops[0]);
      a = dir_ar(0, 1'b0, {pick_line()}, 5);
      for (int k = 0; k < 64; k++) lines_b.push_back(pick_line());
      for (int k = 0; k < 32; k++) lines_c.push_back(pick_line());
      b = dir_ar(0, 1'b1, lines_b, 5);
      c = dir_ar(0, 1'b1, lines_c, 5);
      step(80);
      if (a.released) fail("fence_id_long_relaxed: strict read released before its write completed");
      if (b.released || c.released || b.ops.size() != 0 || c.ops.size() != 0) begin
        fail("fence_id_long_relaxed: relaxed read of the ID released ahead of the fenced read");
      end
      w.ops[0].hold_completion  = 0;
      w_cmp_cycle[w.ops[0].tag] = cycle + 1;
      wait_idle("fence_id_long_relaxed");
      if (!a.released || !b.released || !c.released) begin
        fail("fence_id_long_relaxed: a read burst was never released");
      end else begin
        if (a.release_err || b.release_err || c.release_err) begin
          fail("fence_id_long_relaxed: read burst released with err");
        end
        if (!(a.release_cycle < b.release_cycle && b.release_cycle < c.release_cycle)) begin
          fail($sformatf("fence_id_long_relaxed: releases in cycles %0d %0d %0d, not in ID order",
                         a.release_cycle, b.release_cycle, c.release_cycle));
        end
      end
    end
  end

  // FENCE ON A DROPPED WRITE AFTER RE-ENABLE
  // Write D of stream 0 is blocked on its line behind write X, so it never issues. Write F of
  // stream 0 fails, the abort marks D, and the stream is re-enabled. A new strict read R then
  // takes its fence while D still holds its tag. D is dropped on wt_oe_drop_retire at offsets
  // around the snapshot of R, and R must be released without err. D is dead before R's
  // fence, so R need not wait for the drop, and a bit kept for a tag dropped in the snapshot
  // cycle would never clear and R would hang.
  cov_drop_at_snapshot    = 0;
  cov_drop_after_snapshot = 0;
  for (int offset = 0; offset < 6; offset++) begin : fence_drop_after_reenable
    oe_wburst x;
    oe_wburst f;
    oe_wburst d;
    oe_rburst r;
    longint   line;
    int       start;
    int       drop_cycle;
    int       snapshot_cycle;
    announce($sformatf("fence_drop_after_reenable: drop at offset %0d", offset));
    knobs_quiet();
    bcast_min = 3;
    line      = pick_line();
    x         = dir_aw(3 % NS, 1'b0, {line});
    x.hold_completion = 1;
    f         = dir_aw(0, 1'b0, {pick_line()});
    f.hold_completion = 1;
    wait_allocated(x);
    wait_allocated(f);
    if (x.ops.size() < x.lines.size() || f.ops.size() < f.lines.size()) break;
    wait_until_sent(x.ops[0]);
    wait_until_sent(f.ops[0]);
    d           = dir_aw(0, 1'b0, {line});
    d.hold_drop = 1;
    wait_allocated(d);
    if (d.ops.size() < d.lines.size()) break;

    // F fails, the broadcast aborts D
    f.ops[0].force_status    = 0;
    f.ops[0].hold_completion = 0;
    start = cycle;
    while (!d.ops[0].aborted && cycle - start < 100) step();
    if (!d.ops[0].aborted) begin
      fail("fence_drop_after_reenable: write D was not aborted");
      break;
    end
    step(2);
    contained[0] = 0;

    // X leaves, so D is unblocked but held back from its drop
    x.ops[0].hold_completion = 0;
    start = cycle;
    while ((!x.ops[0].retired || oe_wt_blocked[d.ops[0].tag]) && cycle - start < 200) step();
    if (d.ops[0].dropped || d.ops[0].retired) begin
      fail("fence_drop_after_reenable: write D left before its drop was allowed");
      break;
    end

    // R takes its fence, D drops around that cycle
    r              = dir_ar(0, 1'b0, {pick_line()});
    drop_cycle     = -1;
    snapshot_cycle = -1;
    start          = cycle;
    for (int k = 0; k < offset; k++) begin
      step();
      if (u_dut.u_fence.u_fence_queue.insert && r.index >= 0
          && u_dut.u_fence.u_fence_queue.insert_burst == mkc_idx_t'(r.index)) begin
        snapshot_cycle = cycle;
      end
    end
    d.ops[0].hold_drop = 0;
    while ((drop_cycle < 0 || snapshot_cycle < 0) && cycle - start < 200) begin
      step();
      if (wt_oe_drop_retire.valid && int'(wt_oe_drop_retire.tag) == d.ops[0].tag
          && drop_cycle < 0) begin
        drop_cycle = cycle;
      end
      if (u_dut.u_fence.u_fence_queue.insert
          && u_dut.u_fence.u_fence_queue.insert_burst == mkc_idx_t'(r.index) && snapshot_cycle < 0) begin
        snapshot_cycle = cycle;
      end
    end
    if (drop_cycle == snapshot_cycle) cov_drop_at_snapshot++;
    if (drop_cycle > snapshot_cycle) cov_drop_after_snapshot++;
    $display("  drop in cycle %0d, snapshot in cycle %0d", drop_cycle, snapshot_cycle);

    wait_idle("fence_drop_after_reenable");
    if (!d.ops[0].dropped) fail("fence_drop_after_reenable: write D was not dropped");
    if (!r.released || r.release_err) begin
      fail("fence_drop_after_reenable: strict read not released cleanly");
    end
  end
  $display("COVER fence_drop_at_snapshot %0d fence_drop_after_snapshot %0d", cov_drop_at_snapshot,
           cov_drop_after_snapshot);
  if (cov_drop_at_snapshot == 0 || cov_drop_after_snapshot == 0) begin
    fail("fence_drop_after_reenable: drop not seen in and after the snapshot cycle");
  end
end
