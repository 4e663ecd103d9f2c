// WRITE LIFETIMES
// Write line ops of the throughput tests, followed at the ports by their fabric tag. A line op
// starts at the later of its AW handshake and the previous acknowledge on its tag, since it can
// hold the tag no earlier. The op ends when the tag starts its next line op.
typedef struct {
  longint aw;
  longint start;
  longint request;
  longint retry;          // first retry
  longint credit_grant;   // the grant its last resend used
  longint resend;         // last resend
  longint completion;
  longint ack;
  longint reuse;
  int     retries;
} lifetime_write_t;

localparam int LIFETIME_TAGS = 1 << TAG_W;

lifetime_write_t lifetime_writes[$];
int              lifetime_acked[$];                  // records in acknowledge order
int              lifetime_open[LIFETIME_TAGS];       // record of the line op on each tag
longint          lifetime_last_ack[LIFETIME_TAGS];
longint          lifetime_aw[longint][$];            // AW cycles of line ops not yet requested
longint          lifetime_credit_grants[MAX_SLICES][$];
bit              lifetime_on;

function automatic bit lifetime_test();
  return cfg != null && (cfg.test == "wr_throughput" || cfg.test == "rd_throughput" ||
                         cfg.test == "mixed_throughput");
endfunction

function automatic void lifetime_clear();
  lifetime_writes.delete();
  lifetime_acked.delete();
  lifetime_aw.delete();
  for (int tag = 0; tag < LIFETIME_TAGS; tag++) begin
    lifetime_open[tag]     = -1;
    lifetime_last_ack[tag] = -1;
  end
  for (int slice = 0; slice < MAX_SLICES; slice++) lifetime_credit_grants[slice].delete();
endfunction

// One entry per line op, split as the front end splits: at a change of line and at the wrap
// point of an unaligned WRAP, with a FIXED burst always one op.
function automatic void lifetime_aw_accepted(longint now);
  longint bytes_per_beat = longint'(1) << axi_awsize;
  longint addr           = longint'(axi_awaddr);
  longint aligned        = addr & ~(bytes_per_beat - 1);
  longint container      = bytes_per_beat * (longint'(axi_awlen) + 1);
  longint wrap_base      = (addr / container) * container;
  longint previous_line  = -1;
  for (int beat = 0; beat <= int'(axi_awlen); beat++) begin
    longint address;
    bit     start_op;
    if (axi_awburst == 2'(AXI_BURST_FIXED)) begin
      address = addr;
    end else if (axi_awburst == 2'(AXI_BURST_INCR)) begin
      address = (beat == 0) ? addr : aligned + beat * bytes_per_beat;
    end else begin
      address = addr + beat * bytes_per_beat;
      if (address >= wrap_base + container) address -= container;
    end
    start_op = (beat == 0);
    if (axi_awburst != 2'(AXI_BURST_FIXED) && (address >> OFFSET_W) != previous_line) start_op = 1;
    if (axi_awburst == 2'(AXI_BURST_WRAP) && beat > 0 && address == wrap_base && addr != wrap_base)
      start_op = 1;
    if (start_op) lifetime_aw[address>>OFFSET_W].push_back(now);
    previous_line = address >> OFFSET_W;
  end
endfunction

function automatic void lifetime_write_request(longint now);
  int     tag   = int'(fab_txreq_wr.tag);
  int     slice = int'(fab_txreq_wr.slice);
  longint line  = longint'(fab_txreq_wr.line_addr);
  if (fab_txreq_wr.reserved) begin
    if (lifetime_open[tag] < 0) return;
    lifetime_writes[lifetime_open[tag]].resend = now;
    if (lifetime_credit_grants[slice].size() > 0) begin
      lifetime_writes[lifetime_open[tag]].credit_grant = lifetime_credit_grants[slice].pop_front();
    end
    return;
  end
  begin
    lifetime_write_t record = '{default: -1};
    record.retries = 0;
    record.request = now;
    if (lifetime_aw.exists(line) && lifetime_aw[line].size() > 0)
      record.aw = lifetime_aw[line].pop_front();
    record.start = record.aw;
    if (lifetime_last_ack[tag] >= 0 && (record.start < 0 || lifetime_last_ack[tag] > record.start)) begin
      record.start = lifetime_last_ack[tag];
    end
    if (lifetime_open[tag] >= 0 && lifetime_writes[lifetime_open[tag]].ack >= 0) begin
      lifetime_writes[lifetime_open[tag]].reuse = record.start;
    end
    lifetime_writes.push_back(record);
    lifetime_open[tag] = lifetime_writes.size() - 1;
  end
endfunction

// Resends of one slice use its credit grants in arrival order.
function automatic void lifetime_write_resend_slice(longint now);
  if (fab_txreq_rd_valid && fab_txreq_rd.reserved) begin
    int slice = int'(fab_txreq_rd.slice);
    if (lifetime_credit_grants[slice].size() > 0) void'(lifetime_credit_grants[slice].pop_front());
  end
endfunction

function automatic void lifetime_step(longint now);
  if (!rst_n) begin
    lifetime_on = lifetime_test();
    lifetime_clear();
    return;
  end
  if (!lifetime_on) return;
  if (axi_awvalid && axi_awready) lifetime_aw_accepted(now);
  if (fab_rxreq_valid && fab_rxreq.kind == FAB_CREDIT_GRANT) begin
    lifetime_credit_grants[int'(fab_rxreq.slice)].push_back(now);
  end
  lifetime_write_resend_slice(now);
  if (fab_txreq_wr_valid) lifetime_write_request(now);
  if (fab_rxrsp_valid && int'(fab_rxrsp.tag) < NUM_WR_TRACKERS) begin
    int tag = int'(fab_rxrsp.tag);
    if (lifetime_open[tag] >= 0) begin
      if (fab_rxrsp.kind == FAB_RETRY) begin
        lifetime_writes[lifetime_open[tag]].retries++;
        if (lifetime_writes[lifetime_open[tag]].retry < 0)
          lifetime_writes[lifetime_open[tag]].retry = now;
      end else begin
        lifetime_writes[lifetime_open[tag]].completion = now;
      end
    end
  end
  if (fab_txrsp_valid) begin
    int tag = int'(fab_txrsp.tag);
    if (lifetime_open[tag] >= 0 && lifetime_writes[lifetime_open[tag]].ack < 0) begin
      lifetime_writes[lifetime_open[tag]].ack = now;
      lifetime_acked.push_back(lifetime_open[tag]);
    end
    lifetime_last_ack[tag] = now;
  end
endfunction

always @(posedge clk) lifetime_step(edge_count);

// REPORT
// Averages over the line ops acknowledged between the 10th and 90th percentile, the window the
// rates are taken over.
function automatic string lifetime_average(longint sum, int count);
  return (count == 0) ? "n/a" : $sformatf("%0.1f", real'(sum) / real'(count));
endfunction

function automatic void lifetime_report();
  int first;
  int last;
  if (!lifetime_on) return;
  first = lifetime_acked.size() / 10;
  last  = lifetime_acked.size() * 9 / 10;
  for (int retried = 0; retried < 2; retried++) begin
    string  name                 = retried ? "retried" : "unretried";
    int     count                = 0;
    int     reused               = 0;
    int     matched              = 0;
    longint to_request           = 0;
    longint to_completion        = 0;
    longint to_ack               = 0;
    longint to_reuse             = 0;
    longint to_retry             = 0;
    longint retry_to_grant       = 0;
    longint grant_to_resend      = 0;
    longint resend_to_completion = 0;
    for (int position = first; position < last; position++) begin
      lifetime_write_t record = lifetime_writes[lifetime_acked[position]];
      if ((record.retries > 0) != retried[0] || record.start < 0 || record.completion < 0) continue;
      count++;
      to_request += record.request - record.start;
      to_completion += record.completion - record.request;
      to_ack += record.ack - record.completion;
      if (record.reuse >= 0) begin
        reused++;
        to_reuse += record.reuse - record.ack;
      end
      if (retried && record.resend >= 0 && record.credit_grant >= 0) begin
        longint ready = (record.credit_grant > record.retry) ? record.credit_grant : record.retry;
        matched++;
        to_retry += record.retry - record.request;
        retry_to_grant += ready - record.retry;
        grant_to_resend += record.resend - ready;
        resend_to_completion += record.completion - record.resend;
      end
    end
    if (count == 0) continue;
    $display(
        "RESULT lifetime_%s lines=%0d start_to_request=%s request_to_completion=%s completion_to_ack=%s ack_to_reuse=%s",
        name, count, lifetime_average(to_request, count), lifetime_average(to_completion, count),
        lifetime_average(to_ack, count), lifetime_average(to_reuse, reused));
    if (retried) begin
      $display(
          "RESULT lifetime_retry_path lines=%0d request_to_retry=%s retry_to_credit_grant=%s credit_grant_to_resend=%s resend_to_completion=%s",
          matched, lifetime_average(to_retry, matched), lifetime_average(retry_to_grant, matched),
          lifetime_average(grant_to_resend, matched), lifetime_average(
          resend_to_completion, matched));
    end
  end
endfunction

final lifetime_report();
