// TIMEOUT TEST SETUP
// The home hands out no request lane credit after a reset, so a test places each one.
function automatic void configure_timeout_test();
  if (cfg.test != "timeout_first_send") return;
  cfg.aw_valid_percent = 100;
  cfg.w_valid_percent  = 100;
  cfg.ar_valid_percent = 100;
  cfg.bready_percent   = 100;
  cfg.rready_percent   = 100;
  cfg.w_lag_max        = 0;
  cfg.cpu_poll_percent = 0;
  cfg.grant_delay_min  = 2;
  cfg.grant_delay_max  = 4;
  cfg.set_wr_latency(24, 30);
  cfg.set_rd_latency(21, 21);
  home.handout[0] = 0;
  home.handout[1] = 0;
endfunction

// PORT RECORD
// Lane 0 is the read lane and lane 1 the write lane, numbered as the home's credit counters.
// Cycles are those of the cycle engine, and -1 means not seen.
bit     first_send_watch;
longint first_send_line[2];
int     first_send_id[2];
longint first_send_credit[2];    // first lane credit
longint first_send_request[2];   // first request of the line, t0
int     first_send_tag[2];
longint first_send_answer[2];    // completion, or last read flit
int     first_send_status;       // completion status
int     first_send_flits;
int     first_send_ack;          // 1 commit, 0 abort
longint first_send_response[2];  // B, or last R beat
longint first_send_first_beat;
int     first_send_bresp;
int     first_send_beats_okay;
int     first_send_beats_error;
int     first_send_beats_blank;  // SLVERR with RDATA zero and RUSER all ones

function automatic void first_send_clear();
  for (int lane = 0; lane < 2; lane++) begin
    first_send_line[lane]     = -1;
    first_send_id[lane]       = -1;
    first_send_credit[lane]   = -1;
    first_send_request[lane]  = -1;
    first_send_tag[lane]      = -1;
    first_send_answer[lane]   = -1;
    first_send_response[lane] = -1;
  end
  first_send_status      = -1;
  first_send_flits       = 0;
  first_send_ack         = -1;
  first_send_first_beat  = -1;
  first_send_bresp       = -1;
  first_send_beats_okay  = 0;
  first_send_beats_error = 0;
  first_send_beats_blank = 0;
endfunction

function automatic void first_send_lane(int lane, logic credit, logic valid, mkc_fab_req_t request);
  if (credit && first_send_credit[lane] < 0) first_send_credit[lane] = edge_count;
  if (!valid || request.reserved || first_send_request[lane] >= 0) return;
  if (longint'(request.line_addr) != first_send_line[lane]) return;
  first_send_request[lane] = edge_count;
  first_send_tag[lane]     = int'(request.tag);
endfunction

always @(posedge clk) begin
  if (rst_n && first_send_watch) begin
    first_send_lane(0, fab_txreq_rd_credit, fab_txreq_rd_valid, fab_txreq_rd);
    first_send_lane(1, fab_txreq_wr_credit, fab_txreq_wr_valid, fab_txreq_wr);
    if (fab_rxrsp_valid && fab_rxrsp.kind == FAB_COMPLETION && first_send_tag[1] >= 0 &&
        int'(fab_rxrsp.tag) == first_send_tag[1] && first_send_answer[1] < 0) begin
      first_send_answer[1] = edge_count;
      first_send_status    = int'(fab_rxrsp.status);
    end
    if (fab_rxdat_valid && first_send_tag[0] >= 0 && int'(fab_rxdat.tag) == first_send_tag[0]) begin
      first_send_flits++;
      if (first_send_flits == cfg.rows_per_line) first_send_answer[0] = edge_count;
    end
    if (fab_txrsp_valid && first_send_tag[1] >= 0 && int'(fab_txrsp.tag) == first_send_tag[1])
      first_send_ack = int'(fab_txrsp.commit);
    if (axi_bvalid && axi_bready && int'(axi_bid) == first_send_id[1]) begin
      first_send_response[1] = edge_count;
      first_send_bresp       = int'(axi_bresp);
    end
    if (axi_rvalid && axi_rready && int'(axi_rid) == first_send_id[0]) begin
      if (first_send_first_beat < 0) first_send_first_beat = edge_count;
      if (axi_rresp == 2'b00) begin
        first_send_beats_okay++;
      end else begin
        first_send_beats_error++;
        if (axi_rdata == '0 && axi_ruser == '1) first_send_beats_blank++;
      end
      if (axi_rlast) first_send_response[0] = edge_count;
    end
  end
end

// TIMEOUT FROM THE FIRST SEND
// A write or read waits for its lane credit past the deadline of its ready arming, with
// S_TIMEOUT = 1. A tracker is armed again in the cycle its request is first sent, so one whose
// answer comes before t0 + 256 T never times out, while one not yet sent may time out from
// t1 + 256 T and is then dropped. Every trial starts from a reset, so the ready cycle keeps one
// phase. A first trial gets no credit and shows where the unsent timeout lands. The sweep then
// places the credit one cycle earlier per trial, from just after that point down to N + 4
// consecutive sends, so the first send meets every phase of the deadline scan. With more than
// one stream a write of stream 0 and a read of stream 1 run in each trial, otherwise the lanes
// are swept one after the other.
localparam int FIRST_SEND_TICKS = 1;
localparam int FIRST_SEND_START = 24;  // AW and AR this many cycles after cycle 1
localparam int FIRST_SEND_ABOVE = 4;  // first credit after the calibration's timeout response

int     first_send_sent[2];
int     first_send_unsent[2];
int     first_send_checked[2];
longint first_send_latest[2] = '{-1, -1};  // latest first send after the last W beat or the AR

task automatic first_send_trial(input bit run[2], input longint credit[2], input bit counted,
                                input string what, output bit sent[2], output longint response[2]);
  string            names[2] = '{"read", "write"};
  string            ready_names[2] = '{"AR", "last W beat"};
  string            answer_names[2] = '{"last flit", "completion OK"};
  string            response_names[2] = '{"last R beat", "B"};
  int               kinds[2] = '{int'(ERR_RD_TIMEOUT), int'(ERR_WR_TIMEOUT)};
  int               stream[2];
  mkc_tb_burst      bursts[2];
  logic [31:0]      counter[2];
  logic [31:0]      int_status;
  int               state[2];
  bit               idle;
  int               errors[2];
  int               logged[2] = '{0, 0};
  mkc_tb_log_record records[$];
  longint           limit;
  longint           deadline;
  longint           ready;
  string            label;
  stream[1] = 0;
  stream[0] = (run[1] && NUM_STREAMS > 1) ? 1 : 0;

  // reset and registers
  assert_reset(4);
  log_popped = 0;
  first_send_clear();
  first_send_watch = 1;
  for (int lane = 0; lane < 2; lane++) begin
    sent[lane]     = 0;
    response[lane] = -1;
    if (!run[lane]) continue;
    first_send_line[lane] = fresh_line();
    first_send_id[lane]   = 20 + lane;
    set_timeout(stream[lane], FIRST_SEND_TICKS);
    if (credit[lane] >= 0) home.give_credit(lane, reset_release_cycle + credit[lane]);
  end
  if (run[1]) write_late_mode(stream[1], 1);
  write_register(int'(REG_INT_MASK), 32'h0, "INT_MASK");

  // one line per lane
  while (edge_count < reset_release_cycle + FIRST_SEND_START) wait_cycles(1);
  if (run[1]) begin
    bursts[1] = traffic.make_full_write(stream[1], first_send_line[1], 1, first_send_id[1], 0);
    traffic.aw_queue.push_back(bursts[1]);
  end
  if (run[0]) begin
    bursts[0] = traffic.make_full_read(stream[0], first_send_line[0], 1, first_send_id[0], 0);
    traffic.ar_queue.push_back(bursts[0]);
  end
  limit = edge_count + 256 * (FIRST_SEND_TICKS + 2) + NUM_WR_TRACKERS + NUM_RD_TRACKERS + 300;
  while ((run[1] && first_send_response[1] < 0 || run[0] && first_send_response[0] < 0) &&
         edge_count < limit) begin
    wait_cycles(1);
  end
  wait_quiet();

  // registers and log
  for (int lane = 0; lane < 2; lane++) begin
    if (run[lane]) read_register(int'(REG_COUNTER_BASE) + 4 * kinds[lane], counter[lane]);
  end
  read_register(int'(REG_INT_STATUS), int_status);
  order_pop_all(records);
  foreach (records[position]) begin
    for (int lane = 0; lane < 2; lane++) if (records[position].kind == kinds[lane]) logged[lane]++;
  end
  for (int lane = 0; lane < 2; lane++) begin
    if (run[lane]) read_stream_status(stream[lane], state[lane], idle, errors[lane]);
  end
  first_send_watch = 0;

  for (int lane = 0; lane < 2; lane++) begin
    longint t0 = first_send_request[lane];
    if (!run[lane]) continue;
    ready = (lane == 1) ? bursts[1].wlast_cycle : bursts[0].addr_cycle;
    label = $sformatf("%s, %s of stream %0d", what, names[lane], stream[lane]);
    if (credit[lane] >= 0) begin
      label = $sformatf(
          "%s with its lane credit %0d cycles after its %s",
          label,
          reset_release_cycle + credit[lane] - ready,
          ready_names[lane]
      );
      if (first_send_credit[lane] != reset_release_cycle + credit[lane]) begin
        mkc_tb_error($sformatf(
                     "%s: the credit planned for cycle %0d reached the port in cycle %0d",
                     label,
                     reset_release_cycle + credit[lane],
                     first_send_credit[lane]
                     ));
      end
    end
    if (first_send_response[lane] < 0) begin
      mkc_tb_error($sformatf("%s: no %s by cycle %0d", label, response_names[lane], limit));
      continue;
    end

    // dropped before its request
    if (t0 < 0) begin
      longint timed_out = (lane == 1) ? first_send_response[1] : first_send_first_beat;
      response[lane] = timed_out - reset_release_cycle;
      if (counted) first_send_unsent[lane]++;
      if (lane == 1 && first_send_bresp != 2) begin
        mkc_tb_error($sformatf(
                     "%s: never sent, B response %0d, expected SLVERR", label, first_send_bresp));
      end
      if (lane == 0 && (first_send_beats_okay != 0 || first_send_beats_blank != bursts[0].beats()))
      begin
        mkc_tb_error($sformatf(
                     "%s: never sent, %0d of %0d R beats SLVERR with RDATA zero and RUSER all ones",
                     label,
                     first_send_beats_blank,
                     bursts[0].beats()
                     ));
      end
      if (counter[lane] != 1) begin
        mkc_tb_error(
            $sformatf(
            "%s: never sent, COUNTER[%0d] is %0d, expected 1", label, kinds[lane], counter[lane]));
      end
      if (lane == 1 && state[1] != int'(STREAM_CONTAINED)) begin
        mkc_tb_error($sformatf(
                     "%s: never sent, stream state %0d, expected CONTAINED", label, state[1]));
      end
      if (timed_out < ready + 256 * FIRST_SEND_TICKS) begin
        mkc_tb_error($sformatf(
                     "%s: timed out unsent by cycle %0d, before %0d cycles from cycle %0d",
                     label,
                     timed_out,
                     256 * FIRST_SEND_TICKS,
                     ready
                     ));
      end
      continue;
    end

    // sent and answered in time
    sent[lane] = 1;
    if (counted) begin
      first_send_sent[lane]++;
      if (t0 - ready > first_send_latest[lane]) first_send_latest[lane] = t0 - ready;
    end
    if (bursts[lane].ops[0].req_cycle != t0) begin
      mkc_tb_error($sformatf(
                   "%s: request at the port in cycle %0d, the model took it in cycle %0d",
                   label,
                   t0,
                   bursts[lane].ops[0].req_cycle
                   ));
    end
    deadline = t0 + 256 * FIRST_SEND_TICKS;
    if (first_send_answer[lane] < 0 || first_send_answer[lane] >= deadline ||
        lane == 1 && first_send_status != int'(FAB_OK)) begin
      mkc_tb_note($sformatf(
                  "%s: request in cycle %0d, answer in cycle %0d status %0d, not checked",
                  label,
                  t0,
                  first_send_answer[lane],
                  first_send_status
                  ));
      continue;
    end
    if (counted) first_send_checked[lane]++;
    label = $sformatf(
        "%s, request in cycle %0d and %s in cycle %0d, before %0d",
        label,
        t0,
        answer_names[lane],
        first_send_answer[lane],
        deadline
    );
    if (lane == 1 && first_send_ack == 0) begin
      mkc_tb_error($sformatf("%s: acknowledged abort, expected commit", label));
    end else if (lane == 1 && first_send_ack != 1) begin
      mkc_tb_error($sformatf("%s: never acknowledged, expected commit", label));
    end
    if (lane == 1 && first_send_bresp != 0) begin
      mkc_tb_error($sformatf("%s: B response %0d, expected OKAY", label, first_send_bresp));
    end
    if (lane == 0 && (first_send_beats_error != 0 || first_send_beats_okay != bursts[0].beats()))
    begin
      mkc_tb_error($sformatf(
                   "%s: %0d of %0d R beats SLVERR, expected OKAY",
                   label,
                   first_send_beats_error,
                   bursts[0].beats()
                   ));
    end
    if (counter[lane] != 0 || logged[lane] != 0 || int_status[kinds[lane]]) begin
      mkc_tb_error($sformatf(
                   "%s: timed out, COUNTER[%0d] is %0d, %0d records logged, INT_STATUS 0x%08h",
                   label,
                   kinds[lane],
                   counter[lane],
                   logged[lane],
                   int_status
                   ));
    end
    if (state[lane] != int'(STREAM_NORMAL) || errors[lane] != 0) begin
      mkc_tb_error($sformatf(
                   "%s: stream state %0d and error count %0d, expected NORMAL and 0",
                   label,
                   state[lane],
                   errors[lane]
                   ));
    end
  end
endtask

task automatic first_send_sweep(input bit run[2]);
  string  names[2] = '{"read", "write"};
  int     needed[2] = '{NUM_RD_TRACKERS + 4, NUM_WR_TRACKERS + 4};
  int     limit = ((NUM_RD_TRACKERS > NUM_WR_TRACKERS) ? NUM_RD_TRACKERS : NUM_WR_TRACKERS) + 64;
  longint none[2] = '{-1, -1};
  longint calibration[2];
  longint credit[2];
  longint response[2];
  bit     sent[2];
  bit     seen_unsent[2] = '{0, 0};
  int     in_a_row[2] = '{0, 0};
  bit     done;

  // calibration without a lane credit
  first_send_trial(run, none, 0, "calibration", sent, calibration);
  for (int lane = 0; lane < 2; lane++) begin
    if (run[lane] && (sent[lane] || calibration[lane] < 0)) begin
      mkc_tb_error($sformatf("the %s without a lane credit did not time out unsent", names[lane]));
      return;
    end
  end

  // one cycle earlier per trial
  for (int step = 0; step < limit; step++) begin
    for (int lane = 0; lane < 2; lane++) begin
      credit[lane] = run[lane] ? calibration[lane] + FIRST_SEND_ABOVE - step : -1;
    end
    first_send_trial(run, credit, 1, $sformatf("trial %0d", step), sent, response);
    done = 1;
    for (int lane = 0; lane < 2; lane++) begin
      if (!run[lane]) continue;
      if (sent[lane] && !seen_unsent[lane]) begin
        mkc_tb_error($sformatf(
                     "the %s with its credit %0d cycles after the calibration's timeout was sent",
                     names[lane],
                     FIRST_SEND_ABOVE - step
                     ));
        return;
      end
      if (sent[lane]) begin
        in_a_row[lane]++;
      end else begin
        if (in_a_row[lane] > 0) begin
          mkc_tb_note($sformatf(
                      "the %s timed out unsent in trial %0d after %0d sends",
                      names[lane],
                      step,
                      in_a_row[lane]
                      ));
        end
        seen_unsent[lane] = 1;
        in_a_row[lane]    = 0;
      end
      if (in_a_row[lane] < needed[lane]) done = 0;
    end
    if (done) break;
  end
  for (int lane = 0; lane < 2; lane++) begin
    if (run[lane] && in_a_row[lane] < needed[lane]) begin
      mkc_tb_error($sformatf(
                   "the %s sweep ended with %0d sends in a row, %0d needed",
                   names[lane],
                   in_a_row[lane],
                   needed[lane]
                   ));
    end
  end
endtask

task automatic test_timeout_first_send();
  bit both[2] = '{1, 1};
  bit writes[2] = '{0, 1};
  bit reads[2] = '{1, 0};
  start_up();
  if (NUM_STREAMS > 1) begin
    first_send_sweep(both);
  end else begin
    first_send_sweep(writes);
    first_send_sweep(reads);
  end
  check_counters();
  $display(
      "RESULT timeout_first_send write_sent=%0d write_unsent=%0d write_checked=%0d read_sent=%0d read_unsent=%0d read_checked=%0d",
      first_send_sent[1], first_send_unsent[1], first_send_checked[1], first_send_sent[0],
      first_send_unsent[0], first_send_checked[0]);
  $display("RESULT timeout_first_send latest_send write=%0d read=%0d", first_send_latest[1],
           first_send_latest[0]);
endtask
