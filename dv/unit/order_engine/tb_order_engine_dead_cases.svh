// Directed cases on failed and aborted writes, placed as one block in the test sequence of the bench.
begin : dead_cases
  int cov_alloc_before_broadcast;
  int cov_alloc_after_broadcast;

  // DEAD WRITE IN A FENCE SNAPSHOT
  // Variant 0: write D of stream 0 waits on line L behind relaxed read X of stream 1, whose
  // data never comes. Older write F of stream 0 fails, the broadcast aborts D, and stream 0 is
  // re-enabled at once. Variant 1: F fails while waiting and never completes. In both, a new
  // strict read R of stream 0 on another line must be released without err while the dead
  // write still holds its tag.
  for (int variant = 0; variant < 2; variant++) begin : dead_in_snapshot
    oe_rburst x;
    oe_wburst f;
    oe_wburst d;
    oe_rburst r;
    oe_write  dead;
    longint   line;
    int       start;
    announce($sformatf("dead_in_snapshot: variant %0d", variant));
    knobs_quiet();
    line = pick_line();
    d    = null;
    if (variant == 0) begin
      x           = dir_ar(1 % NS, 1'b1, {line});
      x.hold_data = 1;
      start       = cycle;
      while ((x.ops.size() == 0 || !x.ops[0].sent) && cycle - start < 100) step();
      if (x.ops.size() == 0 || !x.ops[0].sent) begin
        fail("dead_in_snapshot: read X never sent");
        break;
      end
    end
    f = dir_aw(0, 1'b0, {pick_line()});
    f.hold_completion = 1;
    wait_allocated(f);
    if (f.ops.size() < f.lines.size()) break;
    wait_until_sent(f.ops[0]);
    if (variant == 0) begin
      d = dir_aw(0, 1'b0, {line});
      wait_allocated(d);
      if (d.ops.size() < d.lines.size()) break;
      step(2);
      if (!oe_wt_blocked[d.ops[0].tag]) fail("dead_in_snapshot: write D not blocked behind X");
      f.ops[0].force_status    = 0;
      f.ops[0].hold_completion = 0;
      w_cmp_cycle[f.ops[0].tag] = cycle + 1;
      dead = d.ops[0];
    end else begin
      f.ops[0].fail_request = 1;
      dead = f.ops[0];
    end

    // the broadcast makes the write dead, the stream is re-enabled in the next cycle
    start = cycle;
    while (dead.dead_cycle < 0 && cycle - start < 100) step();
    if (dead.dead_cycle < 0) begin
      fail("dead_in_snapshot: write never marked by a broadcast");
      break;
    end
    step();
    contained[0] = 0;

    r     = dir_ar(0, 1'b0, {pick_line()});
    start = cycle;
    while (!r.released && cycle - start < 200) step();
    if (!r.released || r.release_err) begin
      fail("dead_in_snapshot: strict read after the re-enable not released cleanly");
    end
    if (dead.retired) fail("dead_in_snapshot: dead write left before the read was released");

    // let everything go
    if (variant == 0) begin
      x.ops[0].hold_data           = 0;
      r_data_cycle[x.ops[0].tag]   = cycle + 1;
    end else begin
      f.ops[0].force_status        = 1;
      f.ops[0].hold_completion     = 0;
      w_cmp_cycle[f.ops[0].tag]    = cycle + 1;
    end
    wait_idle("dead_in_snapshot");
    if (variant == 0 && !d.ops[0].dropped) fail("dead_in_snapshot: write D was not dropped");
    if (f.ops[0].committed) fail("dead_in_snapshot: failed write committed");
  end

  // DEAD WRITE IN AN AGE ROW
  // Strict write F of stream 2 fails while waiting and never completes. After the broadcast
  // the stream is re-enabled and strict write W is allocated behind the dead F. Variant 0: W
  // must commit while F still holds its tag. Variant 1: write Y, younger than F and already
  // sent, was aborted by F's broadcast and fails late with an error completion while W waits
  // for its own completion. That failure must abort W, which keeps F's and Y's bits in its row.
  for (int variant = 0; variant < 2; variant++) begin : dead_in_age_row
    oe_wburst f;
    oe_wburst y;
    oe_wburst w;
    int       start;
    announce($sformatf("dead_in_age_row: variant %0d", variant));
    knobs_quiet();
    y = null;
    f = dir_aw(2 % NS, 1'b0, {pick_line()});
    f.hold_completion = 1;
    wait_allocated(f);
    if (f.ops.size() < f.lines.size()) break;
    wait_until_sent(f.ops[0]);
    if (variant == 1) begin
      y = dir_aw(2 % NS, 1'b0, {pick_line()});
      y.hold_completion = 1;
      wait_allocated(y);
      if (y.ops.size() < y.lines.size()) break;
      wait_until_sent(y.ops[0]);
    end
    f.ops[0].fail_request = 1;
    start = cycle;
    while (f.ops[0].dead_cycle < 0 && cycle - start < 100) step();
    if (f.ops[0].dead_cycle < 0) begin
      fail("dead_in_age_row: failing write never broadcast");
      break;
    end
    if (variant == 1 && !y.ops[0].aborted) fail("dead_in_age_row: write Y not aborted");
    step();
    contained[2 % NS] = 0;

    w = dir_aw(2 % NS, 1'b0, {pick_line()});
    w.hold_completion = (variant == 1);
    wait_allocated(w);
    if (w.ops.size() < w.lines.size()) break;
    if (variant == 0) begin
      start = cycle;
      while (!w.ops[0].retired && cycle - start < 200) step();
      if (!w.ops[0].committed) fail("dead_in_age_row: write after the re-enable did not commit");
      if (f.ops[0].retired) fail("dead_in_age_row: failed write left before the younger commit");
    end else begin
      wait_until_sent(w.ops[0]);
      y.ops[0].force_status     = 0;
      y.ops[0].hold_completion  = 0;
      w_cmp_cycle[y.ops[0].tag] = cycle + 1;
      start = cycle;
      while (!w.ops[0].aborted && cycle - start < 100) step();
      if (!w.ops[0].aborted) fail("dead_in_age_row: late failure of Y did not abort W");
      w.ops[0].force_status     = 1;
      w.ops[0].hold_completion  = 0;
      w_cmp_cycle[w.ops[0].tag] = cycle + 1;
    end

    f.ops[0].force_status     = 1;
    f.ops[0].hold_completion  = 0;
    w_cmp_cycle[f.ops[0].tag] = cycle + 1;
    wait_idle("dead_in_age_row");
    if (f.ops[0].committed) fail("dead_in_age_row: failed write committed");
    if (variant == 1 && w.ops[0].committed) fail("dead_in_age_row: write W committed after Y failed");
  end

  // ALLOCATION AROUND THE BROADCAST
  // Write F of stream 3 fails and never completes. Strict burst V of stream 3 is split in the
  // cycles before the broadcast, its last line one or two cycles ahead of it, and every line
  // of V must be aborted by it. The stream is re-enabled in the broadcast cycle, and strict
  // burst W is split from the next cycle, the first in which F and V are dead. W must commit
  // without waiting for them. A tagged write cannot be allocated in the broadcast cycle of
  // its own stream, since the front end marks its burst in that cycle.
  cov_alloc_before_broadcast = 0;
  cov_alloc_after_broadcast  = 0;
  for (int offset = -1; offset <= 0; offset++) begin : dead_alloc_around_broadcast
    oe_wburst f;
    oe_wburst v;
    oe_wburst w;
    oe_write  fw;
    int       start;
    announce($sformatf("dead_alloc_around_broadcast: offset %0d", offset));
    knobs_quiet();
    bcast_min = 4;
    bcast_max = 4;
    f = dir_aw(3 % NS, 1'b0, {pick_line()});
    f.hold_completion = 1;
    wait_allocated(f);
    if (f.ops.size() < f.lines.size()) break;
    wait_until_sent(f.ops[0]);
    fw = f.ops[0];

    // failure in the next cycle, its broadcast four cycles later
    fw.fail_request = 1;
    step(1 + offset);
    v = dir_aw(3 % NS, 1'b0, {pick_line(), pick_line(), pick_line()});
    wait_allocated(v);
    if (v.ops.size() < v.lines.size()) break;
    start = cycle;
    while (fw.dead_cycle < 0 && cycle - start < 100) step();
    if (fw.dead_cycle < 0) begin
      fail("dead_alloc_around_broadcast: failure never broadcast");
      break;
    end
    contained[3 % NS] = 0;
    w = dir_aw(3 % NS, 1'b0, {pick_line(), pick_line()});
    wait_allocated(w);
    if (w.ops.size() < w.lines.size()) break;
    start = cycle;
    while (!(w.ops[1].retired && v.ops[2].retired) && cycle - start < 200) step();

    foreach (v.ops[k]) begin
      if (v.ops[k].alloc_cycle == fw.dead_cycle - 1) cov_alloc_before_broadcast++;
      if (!v.ops[k].aborted || v.ops[k].committed) begin
        fail($sformatf("dead_alloc_around_broadcast: line %0d of V, allocated in cycle %0d before the broadcast in cycle %0d, was not aborted",
                       k, v.ops[k].alloc_cycle, fw.dead_cycle));
      end
    end
    foreach (w.ops[k]) begin
      if (w.ops[k].alloc_cycle == fw.dead_cycle + 1) cov_alloc_after_broadcast++;
      if (w.ops[k].aborted || !w.ops[k].committed) begin
        fail($sformatf("dead_alloc_around_broadcast: line %0d of W, allocated in cycle %0d after the broadcast in cycle %0d, did not commit",
                       k, w.ops[k].alloc_cycle, fw.dead_cycle));
      end
    end
    $display("  V allocated in cycles %0d to %0d, broadcast in cycle %0d, W from cycle %0d",
             v.ops[0].alloc_cycle, v.ops[2].alloc_cycle, fw.dead_cycle, w.ops[0].alloc_cycle);
    if (fw.retired) fail("dead_alloc_around_broadcast: failed write left before the younger commits");

    fw.force_status     = 1;
    fw.hold_completion  = 0;
    w_cmp_cycle[fw.tag] = cycle + 1;
    wait_idle("dead_alloc_around_broadcast");
  end
  $display("COVER dead_alloc_before_broadcast %0d dead_alloc_after_broadcast %0d",
           cov_alloc_before_broadcast, cov_alloc_after_broadcast);
  if (cov_alloc_before_broadcast == 0 || cov_alloc_after_broadcast == 0) begin
    fail("dead_alloc_around_broadcast: allocation not seen in the cycles next to the broadcast");
  end
end
