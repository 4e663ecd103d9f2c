// LINK RETURN
// Once every bridge transaction has ended and io_link_rst_n is high, the link reset has nothing
// left to abandon, so the first I/O credit must follow as soon as after a link reset that
// found nothing, within 16 cycles.
localparam int unsigned LINK_RETURN_CYCLES = 16;

bit link_quiet;  // no bridge transaction left since link_quiet_at
int unsigned link_quiet_at;
bit link_returned;  // an I/O credit since the link reset began
bit link_late;
int unsigned link_returns;
int unsigned link_return_max;

task automatic link_return_clear();
  link_quiet    = 1'b0;
  link_quiet_at = 0;
  link_returned = 1'b0;
  link_late     = 1'b0;
endtask

task automatic link_return_check();
  bit io_credit;
  bit busy;
  int unsigned waited;

  if (!link_down) begin
    link_return_clear();
    return;
  end

  io_credit = io_rxreq_rd_credit | io_rxreq_wr_credit | io_rxrsp_credit | io_rxdat_credit;
  busy = in_pl_request_q.valid && in_pl_request_q.port == IO_PORT;
  for (int t = 0; t < NT; t++) if (trk[t].phase != 0 && trk[t].port == IO) busy = 1'b1;
  waited = cycle - link_quiet_at;

  if (!link_returned && io_credit) begin
    link_returned = 1'b1;
    if (!link_quiet) begin
      fail("I/O credit while a bridge transaction is still left");
    end else begin
      link_returns++;
      if (waited > link_return_max) link_return_max = waited;
    end
  end
  if (link_returned) return;

  if (busy || !io_link_rst_n) begin
    link_quiet = 1'b0;
  end else if (!link_quiet) begin
    link_quiet    = 1'b1;
    link_quiet_at = cycle;
    waited        = 0;
  end
  if (link_quiet && !link_late && waited > LINK_RETURN_CYCLES) begin
    link_late = 1'b1;
    fail($sformatf("no I/O credit %0d cycles after the last bridge transaction ended", waited));
  end
endtask

task automatic link_return_report();
  if (link_resets != 0 && link_returns == 0) fail("no link return after a link reset was timed");
  $display("RESULT link returns timed %0d, longest %0d cycles", link_returns, link_return_max);
endtask
