// Transaction-level model of the ordering rules for the ordering engine testbench.
package mkc_oe_tb_pkg;

  import mkc_pkg::MAX_STREAMS;
  import mkc_pkg::MAX_TRACKERS;

  typedef bit [MAX_TRACKERS-1:0] tag_vec_t;

  typedef class oe_wburst;
  typedef class oe_rburst;

  // STIMULUS OBJECTS
  class oe_write;
    int       uid;            // allocation order over every stream
    int       tag;
    int       stream;
    bit       relaxed;
    longint   line;
    int       alloc_cycle;
    oe_wburst burst;
    bit       sent;
    bit       done;           // completion received
    bit       ok_seen;        // cmp_ok seen by the engine
    bit       failed;
    bit       aborted;
    bit       retired;
    bit       committed;
    bit       dropped;
    bit       hold_completion;
    int       force_status = -1;  // -1 random, 0 error, 1 OK
    bit       hold_drop;
    bit       fail_request;   // fail while waiting, in the next cycle
    int       ack_cycle = -1; // cycle its acknowledge is out
    int       dead_cycle = -1;  // broadcast that aborted it or carried its own failure
  endclass

  class oe_read;
    int       tag;
    longint   line;
    oe_rburst burst;
    bit       sent;
    bit       hold_data;
    bit       released;
    bit       freed;          // R beats sent, tag back with the read tracker
  endclass

  class oe_wburst;
    int      uid;
    int      stream;
    bit      relaxed;
    bit      err;
    bit      marked;
    longint  lines[$];
    int      split_count;
    oe_write ops[$];
    bit      hold_completion;
    bit      hold_drop;
    int      accept_cycle;

    function bit fully_split();
      return split_count == lines.size();
    endfunction

    // Nothing of this burst can hold back a later read any more.
    function bit resolved();
      if (!fully_split()) return 0;
      foreach (ops[k]) begin
        if (!ops[k].ok_seen && !ops[k].retired) return 0;
      end
      return 1;
    endfunction
  endclass

  class oe_rburst;
    int       uid;
    int       index;
    int       id;             // AXI ID
    int       stream;
    bit       relaxed;
    bit       err;
    bit       fenced;         // released through the fence path
    bit       settled;        // path known
    bit       marked;         // marked by the front end while held there
    longint   lines[$];
    int       split_count;
    int       accept_cycle;
    oe_wburst earlier[$];     // write bursts of the stream accepted before it
    bit       released;
    bit       release_err;
    int       release_cycle;
    bit       hold_data;
    oe_read   ops[$];
  endclass

  class oe_failure;
    int      stream;
    oe_write write;
    int      fail_cycle;
    int      broadcast_cycle = -1;
  endclass

  // REFERENCE MODEL
  class oe_ref_model;
    int        num_wr;
    int        num_rd;
    oe_write   wr_by_tag[MAX_TRACKERS];
    oe_read    rd_by_tag[MAX_TRACKERS];
    oe_write   stream_writes[MAX_STREAMS][$];
    int        line_ops[longint][$];        // op ids in allocation order: tag, or num_wr + read tag
    oe_wburst  open_wbursts[MAX_STREAMS][$];
    oe_failure failures[MAX_STREAMS][$];
    int        broadcasts[MAX_STREAMS][$];
    oe_rburst  pending_reads[int];
    oe_rburst  relaxed_order[$];
    oe_rburst  id_pending[int][$];              // unreleased bursts per AXI ID
    int        next_uid;
    string     errors[$];

    function new(int num_wr, int num_rd);
      this.num_wr = num_wr;
      this.num_rd = num_rd;
    endfunction

    function void error(string text);
      errors.push_back(text);
    endfunction

    // ALLOCATION AND RETIREMENT
    function void alloc_write(oe_write w, int cycle);
      w.uid         = next_uid++;
      w.alloc_cycle = cycle;
      if (wr_by_tag[w.tag] != null) error($sformatf("write tag %0d allocated while live", w.tag));
      wr_by_tag[w.tag] = w;
      stream_writes[w.stream].push_back(w);
      line_ops[w.line].push_back(w.tag);
    endfunction

    function void alloc_read(oe_read r);
      if (rd_by_tag[r.tag] != null) error($sformatf("read tag %0d allocated while live", r.tag));
      rd_by_tag[r.tag] = r;
      line_ops[r.line].push_back(num_wr + r.tag);
    endfunction

    function void remove_line_op(longint line, int id);
      int found[$];
      found = line_ops[line].find_first_index(x) with (x == id);
      if (found.size() == 0) begin
        error($sformatf("op %0d missing from line %0h", id, line));
        return;
      end
      line_ops[line].delete(found[0]);
      if (line_ops[line].size() == 0) line_ops.delete(line);
    endfunction

    function void retire_write(int tag, bit committed);
      oe_write w;
      int found[$];
      w = wr_by_tag[tag];
      if (w == null) begin
        error($sformatf("retire of free write tag %0d", tag));
        return;
      end
      w.retired   = 1;
      w.committed = committed;
      found = stream_writes[w.stream].find_first_index(x) with (x == w);
      stream_writes[w.stream].delete(found[0]);
      remove_line_op(w.line, tag);
      wr_by_tag[tag] = null;
    endfunction

    function void release_read(int tag);
      oe_read r;
      r = rd_by_tag[tag];
      if (r == null) begin
        error($sformatf("release of free read tag %0d", tag));
        return;
      end
      r.released = 1;
      remove_line_op(r.line, num_wr + tag);
      rd_by_tag[tag] = null;
    endfunction

    // BURSTS
    function void accept_wburst(oe_wburst b);
      if (b.stream < MAX_STREAMS && !b.err) open_wbursts[b.stream].push_back(b);
    endfunction

    // A strict read waits for every write of every write burst of its stream accepted
    // before it; bursts already resolved are dropped from the list. Every read burst also
    // waits for the older bursts of its AXI ID.
    function void accept_rburst(oe_rburst b);
      oe_wburst keep[$];
      if (pending_reads.exists(b.index)) error($sformatf("read burst %0d accepted twice", b.index));
      pending_reads[b.index] = b;
      id_pending[b.id].push_back(b);
      if (b.relaxed || b.err) return;
      b.fenced  = 1;
      b.settled = 1;
      foreach (open_wbursts[b.stream][k]) begin
        if (!open_wbursts[b.stream][k].resolved()) keep.push_back(open_wbursts[b.stream][k]);
      end
      open_wbursts[b.stream] = keep;
      b.earlier = keep;
    endfunction

    // Called once the releases of the acceptance cycle are known. A relaxed or error burst
    // goes the fence path when the youngest older unreleased burst of its ID went that way,
    // and otherwise joins the relaxed order.
    function void settle_rburst(oe_rburst b);
      oe_rburst older;
      int       found[$];
      if (b.settled) return;
      b.settled = 1;
      found = id_pending[b.id].find_first_index(x) with (x == b);
      older = (found.size() > 0 && found[0] > 0) ? id_pending[b.id][found[0] - 1] : null;
      if (older != null && older.fenced) begin
        b.fenced = 1;
      end else begin
        relaxed_order.push_back(b);
      end
    endfunction

    function void add_failure(oe_failure f);
      failures[f.stream].push_back(f);
    endfunction

    function void add_broadcast(int stream, int cycle);
      broadcasts[stream].push_back(cycle);
    endfunction

    // QUERIES
    function bit is_head(int id, longint line);
      return line_ops.exists(line) && (line_ops[line][0] == id);
    endfunction

    function bit is_tail(int id, longint line);
      return line_ops.exists(line) && (line_ops[line][$] == id);
    endfunction

    // Only the oldest op on a line may be in flight.
    function void check_blocked(tag_vec_t wr_blocked, tag_vec_t rd_blocked, int cycle);
      for (int t = 0; t < num_wr; t++) begin
        if (wr_by_tag[t] != null && wr_blocked[t] == is_head(t, wr_by_tag[t].line)) begin
          error($sformatf(
                "cycle %0d write %0d blocked=%0b, expected %0b",
                cycle,
                t,
                wr_blocked[t],
                !is_head(
                    t, wr_by_tag[t].line
                )
                ));
        end
      end
      for (int t = 0; t < num_rd; t++) begin
        if (rd_by_tag[t] != null && rd_blocked[t] == is_head(num_wr + t, rd_by_tag[t].line)) begin
          error($sformatf(
                "cycle %0d read %0d blocked=%0b, expected %0b",
                cycle,
                t,
                rd_blocked[t],
                !is_head(
                    num_wr + t, rd_by_tag[t].line
                )
                ));
        end
      end
    endfunction

    // Younger live writes of the failing write's stream that are not being acknowledged.
    function tag_vec_t expected_abort(int fail_tag, int ack_tag);
      tag_vec_t expect_vec;
      oe_write  f;
      expect_vec = '0;
      f = wr_by_tag[fail_tag];
      if (f == null) begin
        error($sformatf("abort broadcast for free write tag %0d", fail_tag));
        return expect_vec;
      end
      foreach (stream_writes[f.stream][k]) begin
        oe_write w;
        w = stream_writes[f.stream][k];
        if (w.uid > f.uid && w.tag != ack_tag) expect_vec[w.tag] = 1;
      end
      return expect_vec;
    endfunction

    // A strict write is next in its stream at a pick in cycle pick_cycle once every older
    // write is gone, is the one being acknowledged now, or died before that cycle.
    function bit next_in_stream(oe_write w, int ack_tag, int pick_cycle);
      foreach (stream_writes[w.stream][k]) begin
        oe_write older;
        older = stream_writes[w.stream][k];
        if (older == w) return 1;
        if (older.tag != ack_tag && !(older.dead_cycle >= 0 && older.dead_cycle < pick_cycle)) begin
          return 0;
        end
      end
      return 0;
    endfunction

    // A failure seen in cycle D counts from D+1: no younger write of its stream allocated
    // before its broadcast may be picked for commit in D+1 or later.
    function void check_commit_failures(oe_write w, int pick_cycle);
      foreach (failures[w.stream][k]) begin
        oe_failure f;
        f = failures[w.stream][k];
        if (f.write.uid < w.uid && f.fail_cycle < pick_cycle) begin
          if (f.broadcast_cycle < 0 || w.alloc_cycle <= f.broadcast_cycle) begin
            error($sformatf(
                  "write %0d (uid %0d) committed after older write uid %0d failed in cycle %0d",
                  w.tag,
                  w.uid,
                  f.write.uid,
                  f.fail_cycle
                  ));
          end
        end
      end
    endfunction

    function bit broadcast_between(int stream, int first, int last);
      foreach (broadcasts[stream][k]) begin
        if (broadcasts[stream][k] >= first && broadcasts[stream][k] <= last) return 1;
      end
      return 0;
    endfunction

    // Release of a read burst picked in cycle pick_cycle.
    function void check_release(int index, bit err, int pick_cycle);
      oe_rburst b;
      bit       expect_err;
      int       found[$];
      if (!pending_reads.exists(index)) begin
        error($sformatf("release of read burst %0d that is not waiting", index));
        return;
      end
      b = pending_reads[index];
      pending_reads.delete(index);
      b.released      = 1;
      b.release_err   = err;
      b.release_cycle = pick_cycle + 1;
      if (!b.settled) error($sformatf("read burst %0d released in its acceptance cycle", index));
      found = id_pending[b.id].find_first_index(x) with (x == b);
      if (found.size() == 0 || found[0] != 0) begin
        error($sformatf(
              "read burst %0d (ID %0h) released ahead of an older burst of its ID", index, b.id));
      end
      if (found.size() > 0) id_pending[b.id].delete(found[0]);
      if (id_pending[b.id].size() == 0) id_pending.delete(b.id);
      if ((b.relaxed || b.err) && b.fenced) begin
        if (err != b.err) begin
          error($sformatf(
                "unfenced read burst %0d released from the fence path with err=%0b", index, err));
        end
        return;
      end
      if (b.relaxed || b.err) begin
        if (relaxed_order.size() == 0 || relaxed_order[0] != b) begin
          error($sformatf("relaxed read burst %0d released out of order", index));
        end else begin
          void'(relaxed_order.pop_front());
        end
        if (err != b.err)
          error($sformatf("relaxed read burst %0d released with err=%0b", index, err));
        return;
      end
      expect_err = broadcast_between(b.stream, b.accept_cycle, pick_cycle);
      if (err != expect_err) begin
        error($sformatf(
              "strict read burst %0d released with err=%0b, expected %0b", index, err, expect_err));
      end
      if (err) return;
      foreach (b.earlier[k]) begin
        oe_wburst wb;
        wb = b.earlier[k];
        if (!wb.fully_split()) begin
          error($sformatf(
                "read burst %0d released before write burst uid %0d was split", index, wb.uid));
        end
        foreach (wb.ops[m]) begin
          if (!wb.ops[m].ok_seen && !wb.ops[m].retired
              && !(wb.ops[m].dead_cycle >= 0 && wb.ops[m].dead_cycle <= pick_cycle)) begin
            error($sformatf(
                  "read burst %0d released before write tag %0d (uid %0d) completed",
                  index,
                  wb.ops[m].tag,
                  wb.ops[m].uid
                  ));
          end
        end
      end
    endfunction

    function bit strict_waiting(int stream);
      foreach (pending_reads[index]) begin
        oe_rburst b;
        b = pending_reads[index];
        if (b.stream == stream && !b.relaxed && !b.err) return 1;
      end
      return 0;
    endfunction

    function int live_writes();
      int count;
      count = 0;
      for (int t = 0; t < num_wr; t++) if (wr_by_tag[t] != null) count++;
      return count;
    endfunction

    function int live_reads();
      int count;
      count = 0;
      for (int t = 0; t < num_rd; t++) if (rd_by_tag[t] != null) count++;
      return count;
    endfunction
  endclass

endpackage
