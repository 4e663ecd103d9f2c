// Fabric port test with tracker stand-ins and a sliced home model.
module tb_fabric_port
  import mkc_fabric_pkg::*;
  import mkc_pkg::*;
#(
  parameter int unsigned DATA_WIDTH      = 512,
  parameter int unsigned NUM_WR_TRACKERS = 64,
  parameter int unsigned NUM_RD_TRACKERS = 96,
  parameter int unsigned NUM_STREAMS     = 32,
  parameter int unsigned NUM_SLICES      = 8
);

  localparam int NWR = NUM_WR_TRACKERS;
  localparam int NRD = NUM_RD_TRACKERS;
  localparam int NUM_TAGS = NWR + NRD;
  localparam int STRB_W = DATA_WIDTH / 8;
  localparam int POISON_W = DATA_WIDTH / 64;
  localparam int BEATS = LINE_BITS / DATA_WIDTH;
  localparam int CH_REQ = 0;  // home to bridge channels
  localparam int CH_RSP = 1;
  localparam int CH_DAT = 2;
  localparam int TX_WR = 0;  // bridge to home channels
  localparam int TX_RD = 1;
  localparam int TX_RSP = 2;
  localparam int TX_DAT = 3;
  localparam int HOLD_UNTIL_SENT = 1 << 30;

  // DUT SIGNALS
  logic                  clk;
  logic                  rst_n;
  logic                  fab_txreq_rd_valid;
  mkc_fab_req_t          fab_txreq_rd;
  logic                  fab_txreq_rd_credit;
  logic                  fab_txreq_wr_valid;
  mkc_fab_req_t          fab_txreq_wr;
  logic                  fab_txreq_wr_credit;
  logic                  fab_txrsp_valid;
  mkc_fab_ack_t          fab_txrsp;
  logic                  fab_txrsp_credit;
  logic                  fab_txdat_valid;
  mkc_fab_wdat_t         fab_txdat;
  logic [DATA_WIDTH-1:0] fab_txdat_data;
  logic [STRB_W-1:0]     fab_txdat_mask;
  logic [POISON_W-1:0]   fab_txdat_poison;
  logic                  fab_txdat_credit;
  logic                  fab_rxreq_valid;
  mkc_fab_rxreq_t        fab_rxreq;
  logic                  fab_rxreq_credit;
  logic                  fab_rxrsp_valid;
  mkc_fab_rxrsp_t        fab_rxrsp;
  logic                  fab_rxrsp_credit;
  logic                  fab_rxdat_valid;
  mkc_fab_rdat_t         fab_rxdat;
  logic [DATA_WIDTH-1:0] fab_rxdat_data;
  logic [POISON_W-1:0]   fab_rxdat_poison;
  logic                  fab_rxdat_credit;
  logic [NWR-1:0]        wt_fp_req_vec;
  mkc_req_info_t         wt_fp_req_info [NWR];
  logic [NRD-1:0]        rt_fp_req_vec;
  mkc_req_info_t         rt_fp_req_info [NRD];
  mkc_line_addr_t        oe_all_wr_line_addr [NWR];
  mkc_line_addr_t        oe_all_rd_line_addr [NRD];
  mkc_tag_event_t        fp_all_wr_req_sent;
  mkc_tag_event_t        fp_all_rd_req_sent;
  logic [NWR-1:0]        wt_fp_data_vec;
  logic                  fp_fe_wbuf_rd_valid;
  mkc_idx_t              fp_fe_wbuf_rd_tag;
  logic                  fp_fe_wbuf_rd_beat;
  logic                  fe_fp_wbuf_valid_q;
  logic [DATA_WIDTH-1:0] fe_fp_wbuf_data_q;
  logic [STRB_W-1:0]     fe_fp_wbuf_mask_q;
  logic [POISON_W-1:0]   fe_fp_wbuf_poison_q;
  logic [POISON_W-1:0]   fe_fp_wbuf_ded_q;
  mkc_data_sent_t        fp_wt_data_sent;
  mkc_ack_t              oe_all_ack_q;
  logic                  fp_oe_ack_credit_ok;
  mkc_rx_req_t           fp_all_rx_req;
  mkc_rx_rsp_t           fp_all_rx_rsp;
  mkc_rx_dat_t           fp_rt_rx_dat;
  logic [DATA_WIDTH-1:0] fp_rt_rx_data;
  logic [POISON_W-1:0]   fp_rt_rx_poison;
  mkc_err_event_t        fp_cu_err [FP_ERR_PORTS];

  mkc_fabric_port #(
    .DATA_WIDTH      (DATA_WIDTH),
    .NUM_WR_TRACKERS (NWR),
    .NUM_RD_TRACKERS (NRD),
    .NUM_SLICES      (NUM_SLICES)
  ) u_dut (
    .clk                 (clk),
    .rst_n               (rst_n),
    .fab_txreq_rd_valid  (fab_txreq_rd_valid),
    .fab_txreq_rd        (fab_txreq_rd),
    .fab_txreq_rd_credit (fab_txreq_rd_credit),
    .fab_txreq_wr_valid  (fab_txreq_wr_valid),
    .fab_txreq_wr        (fab_txreq_wr),
    .fab_txreq_wr_credit (fab_txreq_wr_credit),
    .fab_txrsp_valid     (fab_txrsp_valid),
    .fab_txrsp           (fab_txrsp),
    .fab_txrsp_credit    (fab_txrsp_credit),
    .fab_txdat_valid     (fab_txdat_valid),
    .fab_txdat           (fab_txdat),
    .fab_txdat_data      (fab_txdat_data),
    .fab_txdat_mask      (fab_txdat_mask),
    .fab_txdat_poison    (fab_txdat_poison),
    .fab_txdat_credit    (fab_txdat_credit),
    .fab_rxreq_valid     (fab_rxreq_valid),
    .fab_rxreq           (fab_rxreq),
    .fab_rxreq_credit    (fab_rxreq_credit),
    .fab_rxrsp_valid     (fab_rxrsp_valid),
    .fab_rxrsp           (fab_rxrsp),
    .fab_rxrsp_credit    (fab_rxrsp_credit),
    .fab_rxdat_valid     (fab_rxdat_valid),
    .fab_rxdat           (fab_rxdat),
    .fab_rxdat_data      (fab_rxdat_data),
    .fab_rxdat_poison    (fab_rxdat_poison),
    .fab_rxdat_credit    (fab_rxdat_credit),
    .wt_fp_req_vec       (wt_fp_req_vec),
    .wt_fp_req_info      (wt_fp_req_info),
    .rt_fp_req_vec       (rt_fp_req_vec),
    .rt_fp_req_info      (rt_fp_req_info),
    .oe_all_wr_line_addr (oe_all_wr_line_addr),
    .oe_all_rd_line_addr (oe_all_rd_line_addr),
    .fp_all_wr_req_sent  (fp_all_wr_req_sent),
    .fp_all_rd_req_sent  (fp_all_rd_req_sent),
    .wt_fp_data_vec      (wt_fp_data_vec),
    .fp_fe_wbuf_rd_valid (fp_fe_wbuf_rd_valid),
    .fp_fe_wbuf_rd_tag   (fp_fe_wbuf_rd_tag),
    .fp_fe_wbuf_rd_beat  (fp_fe_wbuf_rd_beat),
    .fe_fp_wbuf_valid_q  (fe_fp_wbuf_valid_q),
    .fe_fp_wbuf_data_q   (fe_fp_wbuf_data_q),
    .fe_fp_wbuf_mask_q   (fe_fp_wbuf_mask_q),
    .fe_fp_wbuf_poison_q (fe_fp_wbuf_poison_q),
    .fe_fp_wbuf_ded_q    (fe_fp_wbuf_ded_q),
    .fp_wt_data_sent     (fp_wt_data_sent),
    .oe_all_ack_q        (oe_all_ack_q),
    .fp_oe_ack_credit_ok (fp_oe_ack_credit_ok),
    .fp_all_rx_req       (fp_all_rx_req),
    .fp_all_rx_rsp       (fp_all_rx_rsp),
    .fp_rt_rx_dat        (fp_rt_rx_dat),
    .fp_rt_rx_data       (fp_rt_rx_data),
    .fp_rt_rx_poison     (fp_rt_rx_poison),
    .fp_cu_err           (fp_cu_err)
  );

  // BENCH TYPES
  typedef enum int {
    T_IDLE,
    T_READY,
    T_SENT,
    T_RETRY,
    T_GRANTED,
    T_DATA_SENT,
    T_DONE
  } tracker_state_e;

  typedef enum int {
    H_IDLE,
    H_HELD,       // refused, the retry is sent by the test
    H_RETRIED,    // waiting for the reserved resend
    H_WAIT_DATA,
    H_WAIT_ACK,
    H_READING
  } home_state_e;

  typedef struct {
    int                    cycle;     // bench cycle at which the message goes out
    int                    channel;
    mkc_fab_rxreq_t        req;
    mkc_fab_rxrsp_t        rsp;
    mkc_fab_rdat_t         dat;
    logic [DATA_WIDTH-1:0] data;
    logic [POISON_W-1:0]   poison;
    bit                    bad;       // a protocol error the port must drop
    mkc_err_event_t        err;
  } rx_msg_t;

  typedef struct {
    int          cycle;
    mkc_rx_req_t req;
    mkc_rx_rsp_t rsp;
    mkc_rx_dat_t dat;
    logic [DATA_WIDTH-1:0] data;
    logic [POISON_W-1:0]   poison;
  } forward_t;

  typedef struct {
    int             cycle;
    int             channel;  // also the error port
    mkc_err_event_t err;
  } err_expect_t;

  typedef struct {
    int           cycle;
    mkc_fab_req_t req;
  } lane_expect_t;

  typedef struct {
    int       cycle;
    mkc_idx_t tag;
    logic     beat;
  } wbuf_read_t;

  // KNOBS
  bit random_alloc;
  int alloc_percent;
  int retry_percent;
  int cmp_error_percent;
  int poison_percent;
  int ded_percent;
  int inject_percent;
  int ack_skip_percent;
  int drop_percent;
  int latency_min;
  int latency_max;
  int tx_init_credits [4];
  int tx_return_min;
  int tx_return_max;

  // TRACKER MODEL
  tracker_state_e        wr_state [NWR];
  tracker_state_e        rd_state [NRD];
  mkc_line_addr_t        wr_line [NWR];
  mkc_line_addr_t        rd_line [NRD];
  mkc_req_info_t         wr_info [NWR];
  mkc_req_info_t         rd_info [NRD];
  bit                    wr_aborted [NWR];
  bit                    wr_req_driven [NWR];
  bit                    rd_req_driven [NRD];
  int                    wr_gen [NWR];
  int                    wr_hold [NWR];
  int                    rd_hold [NRD];
  int                    rd_beats [NRD];
  logic [STRB_W-1:0]     wr_mask [NWR][BEATS];
  logic [POISON_W-1:0]   wr_poison [NWR][BEATS];
  logic [POISON_W-1:0]   wr_ded [NWR][BEATS];
  bit                    wr_commit [NWR];
  int                    retry_count [NUM_TAGS];
  int                    resend_count [NUM_TAGS];
  int                    resend_base [NUM_TAGS];   // resend count at allocation
  int                    ack_candidates [$];

  // LANE ORDER MODEL
  int                    ready_cycle [NUM_TAGS];   // cycle the request bit was first driven
  bit                    ready_stale [NUM_TAGS];   // a request dropped unsent, its old queue place may remain
  int                    resend_due [NUM_TAGS];    // cycle from which a resend is owed, -1 for none
  int                    model_list [NUM_SLICES][$];
  int                    model_grants [NUM_SLICES];

  // HOME MODEL
  home_state_e           home_state [NUM_TAGS];
  mkc_line_addr_t        home_line [NUM_TAGS];
  int                    home_flits [NUM_TAGS];
  bit                    home_force_retry [NUM_TAGS];
  int                    home_reserved [NUM_SLICES];
  int                    tx_credits [4];        // given to the port and not yet spent
  int                    tx_pending [4];        // credits waiting to be returned
  int                    tx_due [4][$];         // cycles at which credits become returnable
  int                    rx_credits [3];        // credits the port has given the home
  rx_msg_t               rxq [3][$];
  forward_t              fwd_expect [3][$];
  err_expect_t           err_expect [$];
  lane_expect_t          lane_expect [2][$];
  wbuf_read_t            wbuf_reads [$];

  // STATISTICS
  int cycle;
  int errors;
  int sent_count [4];
  int retries_sent;
  int order_checks;
  int resends_checked;
  int resends_at_once;   // sent in the cycle their grant arrived or their retry was decoded
  int drops;
  int errors_injected;
  int errors_seen;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endfunction

  function automatic int rnd(int low, int high);
    return low + int'($urandom_range(high - low));
  endfunction

  // Bit b of the line address folds into slice bit b mod 3.
  function automatic mkc_slice_t slice_of(mkc_line_addr_t line);
    logic [2:0] fold;
    fold = '0;
    for (int b = 0; b < LINE_ADDR_W; b++) begin
      fold[b%3] ^= line[b];
    end
    return mkc_slice_t'(fold & 3'(NUM_SLICES - 1));
  endfunction

  function automatic mkc_line_addr_t line_in_slice(int slice);
    mkc_line_addr_t line;
    do begin
      line = {$urandom, $urandom};
    end while (int'(slice_of(
        line
    )) != slice);
    return line;
  endfunction

  function automatic logic [DATA_WIDTH-1:0] write_data(int tag, int gen, int beat);
    logic [DATA_WIDTH-1:0] data;
    for (int w = 0; w < DATA_WIDTH / 32; w++) begin
      logic [31:0] word;
      word = 32'(tag) * 32'h9E37_79B1 ^ 32'(gen) * 32'h85EB_CA6B ^ 32'(beat) * 32'hC2B2_AE35 ^
             32'(w) * 32'h27D4_EB2F;
      data[32*w+:32] = word ^ (word >> 15);
    end
    return data;
  endfunction

  function automatic logic [POISON_W-1:0] random_chunks(int percent, logic [STRB_W-1:0] mask);
    logic [POISON_W-1:0] chunks;
    chunks = '0;
    for (int c = 0; c < POISON_W; c++) begin
      if (mask[8*c+:8] != 0 && rnd(0, 99) < percent) begin
        chunks[c] = 1'b1;
      end
    end
    return chunks;
  endfunction

  // HOME TO BRIDGE MESSAGES
  function automatic void push_rx(rx_msg_t msg);
    int pos;
    pos = rxq[msg.channel].size();
    while (pos > 0 && rxq[msg.channel][pos-1].cycle > msg.cycle) begin
      pos--;
    end
    rxq[msg.channel].insert(pos, msg);
  endfunction

  function automatic rx_msg_t new_msg(int channel, int delay);
    rx_msg_t msg;
    msg         = '{default: '0};
    msg.channel = channel;
    msg.cycle   = cycle + delay;
    return msg;
  endfunction

  function automatic void send_grant(int tag, int delay);
    rx_msg_t msg = new_msg(CH_REQ, delay);
    msg.req.kind = FAB_DBGRANT;
    msg.req.tag  = mkc_tag_t'(tag);
    msg.req.slice = slice_of(home_line[tag]);
    push_rx(msg);
  endfunction

  function automatic void send_credit_grant(int slice, int delay);
    rx_msg_t msg = new_msg(CH_REQ, delay);
    msg.req.kind  = FAB_CREDIT_GRANT;
    msg.req.tag   = mkc_tag_t'($urandom);
    msg.req.slice = mkc_slice_t'(slice);
    push_rx(msg);
  endfunction

  function automatic void send_retry(int tag, int delay);
    rx_msg_t msg = new_msg(CH_RSP, delay);
    // The port files a retry under the slice of its request and ignores this field.
    msg.rsp.kind   = FAB_RETRY;
    msg.rsp.status = mkc_fab_status_e'($urandom_range(2));
    msg.rsp.tag    = mkc_tag_t'(tag);
    msg.rsp.slice  = ($urandom_range(3) == 0) ? mkc_slice_t'($urandom) : slice_of(home_line[tag]);
    home_state[tag] = H_RETRIED;
    push_rx(msg);
  endfunction

  function automatic void send_completion(int tag, int delay);
    rx_msg_t msg = new_msg(CH_RSP, delay);
    int      draw = rnd(0, 99);
    msg.rsp.kind   = FAB_COMPLETION;
    msg.rsp.status = (draw < cmp_error_percent) ? FAB_DATA_ERR :
                     (draw < 2 * cmp_error_percent) ? FAB_NONDATA_ERR : FAB_OK;
    msg.rsp.tag    = mkc_tag_t'(tag);
    msg.rsp.slice  = slice_of(home_line[tag]);
    push_rx(msg);
  endfunction

  function automatic void send_read_data(int tag, int delay);
    for (int b = 0; b < BEATS; b++) begin
      rx_msg_t msg = new_msg(CH_DAT, delay + rnd(0, 3));
      int      draw = rnd(0, 99);
      msg.dat.status = (draw < cmp_error_percent) ? FAB_DATA_ERR : FAB_OK;
      msg.dat.tag    = mkc_tag_t'(tag);
      msg.dat.beat   = 1'(b);
      msg.data       = {DATA_WIDTH/32{$urandom}} ^ write_data(tag, cycle, b);
      msg.poison     = random_chunks(poison_percent, '1);
      push_rx(msg);
    end
  endfunction

  // Protocol errors are injected on tags that cannot be waiting for an answer.
  function automatic void inject_error(int kind);
    rx_msg_t msg;
    int      tag;
    int      channel;
    channel = (kind < 2) ? CH_REQ : (kind < 4) ? CH_RSP : CH_DAT;
    msg = new_msg(channel, rnd(0, 4));
    msg.bad           = 1'b1;
    msg.err.valid     = 1'b1;
    msg.err.kind      = ERR_PROTOCOL;
    msg.err.tag_valid = 1'b1;
    case (kind)
      0: begin  // data-buffer grant for a write tag that sent nothing
        tag = rnd(0, NWR - 1);
        if (wr_state[tag] != T_IDLE || home_state[tag] != H_IDLE) return;
        wr_hold[tag] = HOLD_UNTIL_SENT;
        msg.req.kind = FAB_DBGRANT;
        msg.req.tag  = mkc_tag_t'(tag);
      end
      1: begin  // data-buffer grant for a read tag
        tag = NWR + rnd(0, NRD - 1);
        msg.req.kind = FAB_DBGRANT;
        msg.req.tag  = mkc_tag_t'(tag);
      end
      2: begin  // retry for a tag that sent nothing
        tag = rnd(0, NUM_TAGS - 1);
        if (tag < NWR) begin
          if (wr_state[tag] != T_IDLE || home_state[tag] != H_IDLE) return;
          wr_hold[tag] = HOLD_UNTIL_SENT;
        end else begin
          if (rd_state[tag-NWR] != T_IDLE || home_state[tag] != H_IDLE) return;
          rd_hold[tag-NWR] = HOLD_UNTIL_SENT;
        end
        msg.rsp.kind  = FAB_RETRY;
        msg.rsp.tag   = mkc_tag_t'(tag);
        msg.rsp.slice = mkc_slice_t'($urandom_range(NUM_SLICES - 1));
      end
      3: begin  // completion for a read tag
        tag = NWR + rnd(0, NRD - 1);
        msg.rsp.kind = FAB_COMPLETION;
        msg.rsp.tag  = mkc_tag_t'(tag);
      end
      4: begin  // read data carrying a write tag
        tag = rnd(0, NWR - 1);
        msg.dat.tag = mkc_tag_t'(tag);
      end
      5: begin  // second row of a line that has one row
        if (BEATS > 1) return;
        tag = NWR + rnd(0, NRD - 1);
        msg.dat.tag  = mkc_tag_t'(tag);
        msg.dat.beat = 1'b1;
      end
      default: begin  // a tag beyond every tracker, or a slice that does not exist
        if (NUM_TAGS < 256 && ($urandom_range(1) == 0 || NUM_SLICES == 8)) begin
          tag = rnd(NUM_TAGS, 255);
          msg.err.tag_valid = 1'b0;
          channel = rnd(0, 2);
          msg.channel = channel;
          msg.req.kind = FAB_DBGRANT;
          msg.req.tag  = mkc_tag_t'(tag);
          msg.rsp.kind = mkc_fab_rxrsp_e'($urandom_range(1));
          msg.rsp.tag  = mkc_tag_t'(tag);
          msg.dat.tag  = mkc_tag_t'(tag);
        end else if (NUM_SLICES < 8) begin
          tag = 0;
          msg.err.tag_valid = 1'b0;
          msg.channel   = CH_REQ;
          msg.req.kind  = FAB_CREDIT_GRANT;
          msg.req.slice = mkc_slice_t'(rnd(NUM_SLICES, 7));
        end else begin
          return;
        end
      end
    endcase
    if (msg.err.tag_valid) begin
      msg.err.is_read = (tag >= NWR);
      msg.err.tag     = mkc_idx_t'((tag >= NWR) ? tag - NWR : tag);
    end
    push_rx(msg);
  endfunction

  // A second answer to a request that was already answered must be dropped.
  function automatic void inject_second_answer(int tag, bit as_retry);
    rx_msg_t msg = new_msg(as_retry ? CH_RSP : CH_REQ, 0);
    msg.bad           = 1'b1;
    msg.err.valid     = 1'b1;
    msg.err.kind      = ERR_PROTOCOL;
    msg.err.tag_valid = 1'b1;
    msg.err.is_read   = (tag >= NWR);
    msg.err.tag       = mkc_idx_t'((tag >= NWR) ? tag - NWR : tag);
    msg.req.kind      = FAB_DBGRANT;
    msg.req.tag       = mkc_tag_t'(tag);
    msg.rsp.kind      = FAB_RETRY;
    msg.rsp.tag       = mkc_tag_t'(tag);
    msg.rsp.slice     = slice_of(home_line[tag]);
    push_rx(msg);
  endfunction

  // FORWARD CHECKS
  // Every accepted message is decoded exactly two bench cycles after it is driven.
  task automatic check_forwards();
    for (int ch = 0; ch < 3; ch++) begin
      forward_t expected;
      bit       have;
      bit       valid;
      bit       match;
      while (fwd_expect[ch].size() > 0 && fwd_expect[ch][0].cycle < cycle) begin
        fail($sformatf("channel %0d forward lost", ch));
        void'(fwd_expect[ch].pop_front());
      end
      have = fwd_expect[ch].size() > 0 && fwd_expect[ch][0].cycle == cycle;
      if (have) expected = fwd_expect[ch].pop_front();
      case (ch)
        CH_REQ: begin
          valid = fp_all_rx_req.valid;
          match = fp_all_rx_req == expected.req;
        end
        CH_RSP: begin
          valid = fp_all_rx_rsp.valid;
          match = fp_all_rx_rsp == expected.rsp;
        end
        default: begin
          valid = fp_rt_rx_dat.valid;
          match = fp_rt_rx_dat == expected.dat && fp_rt_rx_data == expected.data &&
                  fp_rt_rx_poison == expected.poison;
        end
      endcase
      if (valid != have || (have && !match)) begin
        fail($sformatf(
             "channel %0d forward: valid %0d, expected %0d; req %p rsp %p dat %p, expected %p",
             ch,
             valid,
             have,
             fp_all_rx_req,
             fp_all_rx_rsp,
             fp_rt_rx_dat,
             expected
             ));
      end
    end
  endtask

  task automatic check_errors();
    for (int p = 0; p < FP_ERR_PORTS; p++) begin
      if (fp_cu_err[p].valid) begin
        bit found = 1'b0;
        errors_seen++;
        foreach (err_expect[i]) begin
          mkc_err_event_t e = err_expect[i].err;
          if (!found && err_expect[i].cycle <= cycle && err_expect[i].channel == p &&
              e.kind == fp_cu_err[p].kind && e.tag_valid == fp_cu_err[p].tag_valid &&
              (!e.tag_valid || (e.is_read == fp_cu_err[p].is_read && e.tag == fp_cu_err[p].tag))) begin
            found = 1'b1;
            err_expect.delete(i);
          end
        end
        if (!found) fail($sformatf("unexpected protocol error on port %0d: %p", p, fp_cu_err[p]));
      end
    end
    if (err_expect.size() > 0 && err_expect[0].cycle + 12 < cycle) begin
      fail($sformatf(
           "protocol error not reported on port %0d: %p", err_expect[0].channel, err_expect[0].err
           ));
      void'(err_expect.pop_front());
    end
  endtask

  // HOME: MESSAGES FROM THE BRIDGE
  function automatic void home_take_credit(int channel, string what);
    if (tx_credits[channel] <= 0) begin
      fail($sformatf("%s sent without a credit", what));
    end
    tx_credits[channel]--;
    tx_due[channel].push_back(cycle + rnd(tx_return_min, tx_return_max));
    sent_count[channel]++;
  endfunction

  task automatic home_request(int lane, mkc_fab_req_t req);
    lane_expect_t expected;
    int           tag;
    int           slice;
    if (lane_expect[lane].size() == 0) begin
      fail($sformatf("lane %0d message without a pick: %p", lane, req));
      return;
    end
    expected = lane_expect[lane].pop_front();
    if (req != expected.req || cycle - expected.cycle > 3) begin
      fail(
          $sformatf(
          "lane %0d message %p, expected %p from cycle %0d", lane, req, expected.req, expected.cycle
          ));
    end
    tag   = int'(req.tag);
    slice = int'(req.slice);
    if (req.reserved) begin
      sent_count[lane]++;
      if (home_reserved[slice] <= 0)
        fail($sformatf("resend of tag %0d without a reserved credit", tag));
      home_reserved[slice]--;
      if (home_state[tag] != H_RETRIED)
        fail($sformatf("resend of tag %0d that was not refused", tag));
    end else begin
      home_take_credit(lane, "request");
      if (home_state[tag] != H_IDLE) fail($sformatf("request for busy tag %0d", tag));
    end
    home_line[tag] = req.line_addr;

    // refusal, answered by the test or by a retry and a credit grant in either order
    if (!req.reserved && (home_force_retry[tag] || rnd(0, 99) < retry_percent)) begin
      if (home_force_retry[tag]) begin
        home_force_retry[tag] = 1'b0;
        home_state[tag] = H_HELD;
      end else begin
        int retry_delay = rnd(1, 4);
        int grant_delay = retry_delay + rnd(-6, 16);
        send_retry(tag, retry_delay);
        send_credit_grant(slice, (grant_delay < 0) ? 0 : grant_delay);
      end
      return;
    end

    if (lane == TX_WR) begin
      home_state[tag] = H_WAIT_DATA;
      home_flits[tag] = 0;
      send_grant(tag, rnd(latency_min, latency_max));
    end else begin
      home_state[tag] = H_READING;
      send_read_data(tag, rnd(latency_min, latency_max));
    end
  endtask

  task automatic home_data_flit();
    int tag = int'(fab_txdat.tag);
    int beat = int'(fab_txdat.beat);
    home_take_credit(TX_DAT, "data flit");
    if (tag >= NWR || home_state[tag] != H_WAIT_DATA) begin
      fail($sformatf("data flit for tag %0d without a grant", tag));
      return;
    end
    if (home_flits[tag][beat]) fail($sformatf("second flit for tag %0d beat %0d", tag, beat));
    home_flits[tag][beat] = 1'b1;
    if (fab_txdat.slice != slice_of(wr_line[tag]) || fab_txdat.last != (beat == BEATS - 1)) begin
      fail($sformatf("data header %p for tag %0d", fab_txdat, tag));
    end
    if (fab_txdat_data != write_data(tag, wr_gen[tag], beat))
      fail($sformatf("data of tag %0d", tag));
    if (fab_txdat_mask != wr_mask[tag][beat]) fail($sformatf("mask of tag %0d", tag));
    if (fab_txdat_poison != (wr_poison[tag][beat] | wr_ded[tag][beat])) begin
      fail($sformatf(
           "poison of tag %0d: %b, expected %b | %b",
           tag,
           fab_txdat_poison,
           wr_poison[tag][beat],
           wr_ded[tag][beat]
           ));
    end
    if (home_flits[tag] == (1 << BEATS) - 1) begin
      home_state[tag] = H_WAIT_ACK;
      send_completion(tag, rnd(latency_min, latency_max));
    end
  endtask

  task automatic home_ack();
    int tag = int'(fab_txrsp.tag);
    home_take_credit(TX_RSP, "acknowledge");
    if (tag >= NWR || home_state[tag] != H_WAIT_ACK) begin
      fail($sformatf("acknowledge for tag %0d without a completion", tag));
      return;
    end
    if (fab_txrsp.slice != slice_of(home_line[tag]))
      fail($sformatf("acknowledge slice, tag %0d", tag));
    if (fab_txrsp.commit != wr_commit[tag]) fail($sformatf("acknowledge commit, tag %0d", tag));
    home_state[tag] = H_IDLE;
  endtask

  // HOME: SENDING
  task automatic home_send();
    rx_msg_t msg;
    for (int ch = 0; ch < 3; ch++) begin
      logic valid = 1'b0;
      if (rxq[ch].size() > 0 && rxq[ch][0].cycle <= cycle && rx_credits[ch] > 0) begin
        msg = rxq[ch].pop_front();
        valid = 1'b1;
        rx_credits[ch]--;
        if (msg.bad) begin
          // a quarantined tag may be allocated again once the message has been decoded
          if (msg.err.tag_valid && msg.err.is_read && rd_hold[msg.err.tag] > 4)
            rd_hold[msg.err.tag] = 4;
          if (msg.err.tag_valid && !msg.err.is_read && wr_hold[msg.err.tag] > 4)
            wr_hold[msg.err.tag] = 4;
          errors_injected++;
          err_expect.push_back('{cycle + 2, ch, msg.err});
        end else begin
          forward_t f;
          f = '{default: '0};
          f.cycle = cycle + 2;
          if (ch == CH_REQ) begin
            f.req.valid = 1'b1;
            f.req.kind  = msg.req.kind;
            f.req.tag   = (msg.req.kind == FAB_DBGRANT) ? mkc_idx_t'(msg.req.tag) : '0;
            f.req.slice = msg.req.slice;
            if (msg.req.kind == FAB_CREDIT_GRANT) home_reserved[msg.req.slice]++;
          end else if (ch == CH_RSP) begin
            f.rsp.valid   = 1'b1;
            f.rsp.kind    = msg.rsp.kind;
            f.rsp.status  = msg.rsp.status;
            f.rsp.is_read = int'(msg.rsp.tag) >= NWR;
            f.rsp.tag     = mkc_idx_t'(f.rsp.is_read ? int'(msg.rsp.tag) - NWR : int'(msg.rsp.tag));
            f.rsp.slice   = msg.rsp.slice;
            if (msg.rsp.kind == FAB_RETRY) retries_sent++;
          end else begin
            f.dat.valid  = 1'b1;
            f.dat.tag    = mkc_idx_t'(int'(msg.dat.tag) - NWR);
            f.dat.beat   = msg.dat.beat;
            f.dat.status = msg.dat.status;
            f.data       = msg.data;
            f.poison     = msg.poison;
          end
          fwd_expect[ch].push_back(f);
        end
      end
      case (ch)
        CH_REQ: begin
          fab_rxreq_valid <= valid;
          fab_rxreq       <= valid ? msg.req : mkc_fab_rxreq_t'($urandom);
        end
        CH_RSP: begin
          fab_rxrsp_valid <= valid;
          fab_rxrsp       <= valid ? msg.rsp : mkc_fab_rxrsp_t'($urandom);
        end
        default: begin
          fab_rxdat_valid  <= valid;
          fab_rxdat        <= valid ? msg.dat : mkc_fab_rdat_t'($urandom);
          fab_rxdat_data   <= valid ? msg.data : '0;
          fab_rxdat_poison <= valid ? msg.poison : '0;
        end
      endcase
    end

    // read tags leave the home once their last flit is out
    for (int t = NWR; t < NUM_TAGS; t++) begin
      if (home_state[t] == H_READING) begin
        bit pending = 1'b0;
        foreach (rxq[CH_DAT][i]) begin
          if (!rxq[CH_DAT][i].bad && int'(rxq[CH_DAT][i].dat.tag) == t) pending = 1'b1;
        end
        if (!pending) home_state[t] = H_IDLE;
      end
    end
  endtask

  // One credit per cycle and channel, the initial handout first.
  task automatic home_return_credits();
    logic pulse[4];
    for (int ch = 0; ch < 4; ch++) begin
      while (tx_due[ch].size() > 0 && tx_due[ch][0] <= cycle) begin
        void'(tx_due[ch].pop_front());
        tx_pending[ch]++;
      end
      pulse[ch] = 1'b0;
      if (tx_pending[ch] > 0) begin
        tx_pending[ch]--;
        pulse[ch] = 1'b1;
      end
    end
    fab_txreq_wr_credit <= pulse[TX_WR];
    fab_txreq_rd_credit <= pulse[TX_RD];
    fab_txrsp_credit    <= pulse[TX_RSP];
    fab_txdat_credit    <= pulse[TX_DAT];
  endtask

  task automatic home_count_credits();
    if (fab_txreq_wr_credit) tx_credits[TX_WR]++;
    if (fab_txreq_rd_credit) tx_credits[TX_RD]++;
    if (fab_txrsp_credit) tx_credits[TX_RSP]++;
    if (fab_txdat_credit) tx_credits[TX_DAT]++;
    if (fab_rxreq_credit) rx_credits[CH_REQ]++;
    if (fab_rxrsp_credit) rx_credits[CH_RSP]++;
    if (fab_rxdat_credit) rx_credits[CH_DAT]++;
    for (int ch = 0; ch < 3; ch++) begin
      if (rx_credits[ch] > RX_CREDITS) fail($sformatf("channel %0d returned too many credits", ch));
    end
  endtask

  // TRACKERS
  task automatic tracker_events();
    if (fp_all_wr_req_sent.valid) begin
      int t = int'(fp_all_wr_req_sent.tag);
      lane_expect_t e;
      if (fp_all_wr_req_sent.resend) begin
        if (wr_state[t] != T_RETRY || resend_count[t] >= retry_count[t]) begin
          fail($sformatf("write resend of tag %0d in state %s", t, wr_state[t].name()));
        end
        resend_count[t]++;
      end else if (wr_state[t] != T_READY) begin
        fail($sformatf("write pick of tag %0d in state %s", t, wr_state[t].name()));
      end
      wr_state[t] = T_SENT;
      e.cycle = cycle;
      e.req.opcode    = wr_info[t].opcode;
      e.req.relaxed   = wr_info[t].relaxed;
      e.req.reserved  = fp_all_wr_req_sent.resend;
      e.req.slice     = slice_of(wr_line[t]);
      e.req.tag       = mkc_tag_t'(t);
      e.req.line_addr = wr_line[t];
      lane_expect[TX_WR].push_back(e);
    end

    if (fp_all_rd_req_sent.valid) begin
      int r = int'(fp_all_rd_req_sent.tag);
      lane_expect_t e;
      if (fp_all_rd_req_sent.resend) begin
        if (rd_state[r] != T_RETRY || resend_count[NWR+r] >= retry_count[NWR+r]) begin
          fail($sformatf("read resend of tag %0d in state %s", r, rd_state[r].name()));
        end
        resend_count[NWR+r]++;
      end else if (rd_state[r] != T_READY) begin
        fail($sformatf("read pick of tag %0d in state %s", r, rd_state[r].name()));
      end
      rd_state[r] = T_SENT;
      e.cycle = cycle;
      e.req.opcode    = rd_info[r].opcode;
      e.req.relaxed   = rd_info[r].relaxed;
      e.req.reserved  = fp_all_rd_req_sent.resend;
      e.req.slice     = slice_of(rd_line[r]);
      e.req.tag       = mkc_tag_t'(NWR + r);
      e.req.line_addr = rd_line[r];
      lane_expect[TX_RD].push_back(e);
    end

    if (fp_all_rx_req.valid && fp_all_rx_req.kind == FAB_DBGRANT) begin
      int t = int'(fp_all_rx_req.tag);
      if (wr_state[t] != T_SENT)
        fail($sformatf("grant for tag %0d in state %s", t, wr_state[t].name()));
      wr_state[t] = T_GRANTED;
    end

    if (fp_all_rx_rsp.valid) begin
      int t = int'(fp_all_rx_rsp.tag);
      if (fp_all_rx_rsp.kind == FAB_RETRY) begin
        if (fp_all_rx_rsp.is_read) begin
          if (rd_state[t] != T_SENT)
            fail($sformatf("retry for read %0d in %s", t, rd_state[t].name()));
          rd_state[t] = T_RETRY;
          retry_count[NWR+t]++;
        end else begin
          if (wr_state[t] != T_SENT)
            fail($sformatf("retry for write %0d in %s", t, wr_state[t].name()));
          wr_state[t] = T_RETRY;
          retry_count[t]++;
        end
      end else begin
        bit ded = 1'b0;
        if (wr_state[t] != T_DATA_SENT)
          fail($sformatf("completion for write %0d in %s", t, wr_state[t].name()));
        for (int b = 0; b < BEATS; b++) ded |= |wr_ded[t][b];
        wr_state[t]  = T_DONE;
        wr_commit[t] = (fp_all_rx_rsp.status == FAB_OK) && !wr_aborted[t] && !ded;
        ack_candidates.push_back(t);
      end
    end

    if (fp_wt_data_sent.valid) begin
      int t = int'(fp_wt_data_sent.tag);
      bit ded = 1'b0;
      for (int b = 0; b < BEATS; b++) ded |= |wr_ded[t][b];
      if (wr_state[t] != T_GRANTED)
        fail($sformatf("data sent for tag %0d in %s", t, wr_state[t].name()));
      if (fp_wt_data_sent.ded != ded)
        fail($sformatf("data sent ded %0d for tag %0d", fp_wt_data_sent.ded, t));
      wr_state[t] = T_DATA_SENT;
    end

    if (fp_rt_rx_dat.valid) begin
      int r = int'(fp_rt_rx_dat.tag);
      if (rd_state[r] != T_SENT)
        fail($sformatf("read data for tag %0d in %s", r, rd_state[r].name()));
      if (rd_beats[r][fp_rt_rx_dat.beat]) fail($sformatf("read beat twice, tag %0d", r));
      rd_beats[r][fp_rt_rx_dat.beat] = 1'b1;
      if (rd_beats[r] == (1 << BEATS) - 1) begin
        rd_state[r] = T_IDLE;
      end
    end
  endtask

  // LANE ORDER
  // The retry lists are kept here from the decoded retries and from the credit grants at the
  // port, which the port matches in their arrival cycle. A grant that pops a listed tag owes
  // its resend from that cycle, and a retry that meets an unmatched grant from the next.
  function automatic int fabric_slice(int tag);
    return int'(slice_of((tag < NWR) ? wr_line[tag] : rd_line[tag-NWR]));
  endfunction

  function automatic void model_retry_lists();
    int grant_slice = -1;
    int retry_tag   = -1;
    if (fab_rxreq_valid && fab_rxreq.kind == FAB_CREDIT_GRANT && int'(fab_rxreq.slice) < NUM_SLICES) begin
      grant_slice = int'(fab_rxreq.slice);
    end
    if (fp_all_rx_rsp.valid && fp_all_rx_rsp.kind == FAB_RETRY) begin
      retry_tag = fp_all_rx_rsp.is_read ? NWR + int'(fp_all_rx_rsp.tag) : int'(fp_all_rx_rsp.tag);
    end
    if (grant_slice >= 0) begin
      if (model_list[grant_slice].size() > 0) begin
        resend_due[model_list[grant_slice].pop_front()] = cycle;
      end else begin
        model_grants[grant_slice]++;
      end
    end
    if (retry_tag >= 0) begin
      int s = fabric_slice(retry_tag);
      if (model_list[s].size() == 0 && model_grants[s] > 0) begin
        model_grants[s]--;
        resend_due[retry_tag] = cycle + 1;
      end else begin
        model_list[s].push_back(retry_tag);
      end
    end
  endfunction

  // A resend goes only once its grant is matched, and ahead of every new request of its lane.
  // New requests go in the order their request bits rose, except a line whose request once
  // dropped unsent, which may still hold its old place.
  function automatic void check_lane(int lane, mkc_tag_event_t sent);
    int first = (lane == TX_WR) ? 0 : NWR;
    int last  = (lane == TX_WR) ? NWR : NUM_TAGS;
    int tag;
    if (!sent.valid) return;
    tag = first + int'(sent.tag);
    if (sent.resend) begin
      if (resend_due[tag] < 0 || resend_due[tag] > cycle) begin
        fail($sformatf("resend of tag %0d before a credit grant matched it", tag));
      end
      if (resend_due[tag] == cycle) resends_at_once++;
      resend_due[tag] = -1;
      resends_checked++;
      return;
    end
    for (int u = first; u < last; u++) begin
      bit waiting = (u < NWR) ? wr_req_driven[u] : rd_req_driven[u-NWR];
      if (resend_due[u] >= 0 && resend_due[u] <= cycle) begin
        fail($sformatf(
             "new request of tag %0d while the resend of tag %0d is owed since cycle %0d",
             tag,
             u,
             resend_due[u]
             ));
      end
      if (u != tag && waiting && ready_cycle[u] < ready_cycle[tag] && !ready_stale[tag]) begin
        fail($sformatf(
             "tag %0d, ready in cycle %0d, went ahead of tag %0d, ready in cycle %0d",
             tag,
             ready_cycle[tag],
             u,
             ready_cycle[u]
             ));
      end
    end
    ready_stale[tag] = 1'b0;
    order_checks++;
  endfunction

  function automatic void check_lanes();
    model_retry_lists();
    check_lane(TX_WR, fp_all_wr_req_sent);
    check_lane(TX_RD, fp_all_rd_req_sent);
  endfunction

  // Acknowledge picks, one a cycle, taken only with the port's credit.
  task automatic ordering_engine();
    mkc_ack_t next;
    next = '{default: '0};
    if (oe_all_ack_q.valid) begin
      int t = int'(oe_all_ack_q.tag);
      wr_state[t] = T_IDLE;
    end
    if (fp_oe_ack_credit_ok && ack_candidates.size() > 0 && rnd(0, 99) >= ack_skip_percent) begin
      int pick = rnd(0, ack_candidates.size() - 1);
      next.valid  = 1'b1;
      next.tag    = mkc_idx_t'(ack_candidates[pick]);
      next.commit = wr_commit[ack_candidates[pick]];
      ack_candidates.delete(pick);
    end
    oe_all_ack_q <= next;
  endtask

  function automatic void allocate_write(int t, mkc_line_addr_t line);
    int draw = rnd(0, 2);
    wr_state[t]      = T_READY;
    resend_base[t]   = resend_count[t];
    wr_line[t]       = line;
    wr_aborted[t]    = 1'b0;
    wr_gen[t]++;
    wr_info[t].opcode  = (draw == 0) ? FAB_WR_FULL : (draw == 1) ? FAB_WR_PARTIAL : FAB_WR_NOSNOOP;
    wr_info[t].relaxed = 1'($urandom);
    for (int b = 0; b < BEATS; b++) begin
      wr_mask[t][b]   = (wr_info[t].opcode == FAB_WR_FULL) ? '1 :
                        {STRB_W/32{$urandom}} & {STRB_W/32{$urandom}};
      wr_poison[t][b] = random_chunks(poison_percent, wr_mask[t][b]);
      wr_ded[t][b]    = random_chunks(ded_percent, wr_mask[t][b]);
    end
  endfunction

  function automatic void allocate_read(int r, mkc_line_addr_t line);
    rd_state[r]  = T_READY;
    resend_base[NWR+r] = resend_count[NWR+r];
    rd_line[r]   = line;
    rd_beats[r]  = 0;
    rd_info[r].opcode  = ($urandom_range(1) == 0) ? FAB_RD_SNAPSHOT : FAB_RD_NOSNOOP;
    rd_info[r].relaxed = 1'($urandom);
  endfunction

  task automatic allocate();
    for (int t = 0; t < NWR; t++) begin
      if (wr_hold[t] > 0) wr_hold[t]--;
    end
    for (int r = 0; r < NRD; r++) begin
      if (rd_hold[r] > 0) rd_hold[r]--;
    end
    if (!random_alloc) return;

    // an aborted line drops its request unsent and frees its tag
    if (rnd(0, 99) < drop_percent) begin
      int t = rnd(0, NWR - 1);
      if (wr_state[t] == T_READY) begin
        wr_state[t]    = T_IDLE;
        ready_stale[t] = 1'b1;
        drops++;
      end
    end

    for (int k = 0; k < 4; k++) begin
      int t = rnd(0, NWR - 1);
      int r = rnd(0, NRD - 1);
      if (wr_state[t] == T_IDLE && wr_hold[t] == 0 && home_state[t] == H_IDLE && rnd(
              0, 99
          ) < alloc_percent) begin
        allocate_write(t, {$urandom, $urandom});
      end
      if (rd_state[r] == T_IDLE && rd_hold[r] == 0 && home_state[NWR+r] == H_IDLE && rnd(
              0, 99
          ) < alloc_percent) begin
        allocate_read(r, {$urandom, $urandom});
      end
    end
    if (rnd(0, 999) < inject_percent * 10) begin
      inject_error(rnd(0, 6));
    end
  endtask

  // The write buffer answers a fixed number of cycles after each read.
  task automatic write_buffer();
    logic found = 1'b0;
    if (fp_fe_wbuf_rd_valid) begin
      wbuf_reads.push_back('{cycle + WBUF_RD_LAT - 1, fp_fe_wbuf_rd_tag, fp_fe_wbuf_rd_beat});
    end
    fe_fp_wbuf_valid_q  <= 1'b0;
    fe_fp_wbuf_data_q   <= {DATA_WIDTH/32{$urandom}};
    fe_fp_wbuf_mask_q   <= {STRB_W/32{$urandom}};
    fe_fp_wbuf_poison_q <= POISON_W'($urandom);
    fe_fp_wbuf_ded_q    <= POISON_W'($urandom);
    if (wbuf_reads.size() > 0 && wbuf_reads[0].cycle == cycle) begin
      wbuf_read_t rd = wbuf_reads.pop_front();
      int t = int'(rd.tag);
      int b = int'(rd.beat);
      if (t >= NWR || wr_state[t] != T_GRANTED) fail($sformatf("buffer read of tag %0d", t));
      fe_fp_wbuf_valid_q  <= 1'b1;
      fe_fp_wbuf_data_q   <= write_data(t, wr_gen[t], b);
      fe_fp_wbuf_mask_q   <= wr_mask[t][b];
      fe_fp_wbuf_poison_q <= wr_poison[t][b];
      fe_fp_wbuf_ded_q    <= wr_ded[t][b];
    end
  endtask

  task automatic drive_trackers();
    for (int t = 0; t < NWR; t++) begin
      if ((wr_state[t] == T_READY) && !wr_req_driven[t]) ready_cycle[t] = cycle;
      wr_req_driven[t] = (wr_state[t] == T_READY);
      wt_fp_req_vec[t]       <= (wr_state[t] == T_READY);
      wt_fp_data_vec[t]      <= (wr_state[t] == T_GRANTED);
      wt_fp_req_info[t]      <= wr_info[t];
      oe_all_wr_line_addr[t] <= wr_line[t];
    end
    for (int r = 0; r < NRD; r++) begin
      if ((rd_state[r] == T_READY) && !rd_req_driven[r]) ready_cycle[NWR+r] = cycle;
      rd_req_driven[r] = (rd_state[r] == T_READY);
      rt_fp_req_vec[r]       <= (rd_state[r] == T_READY);
      rt_fp_req_info[r]      <= rd_info[r];
      oe_all_rd_line_addr[r] <= rd_line[r];
    end
  endtask

  // MODEL RESET
  // The home abandons everything on a link reset and hands out its credits again.
  task automatic reset_models();
    for (int t = 0; t < NWR; t++) begin
      wr_state[t] = T_IDLE;
      wr_hold[t]  = 0;
    end
    for (int r = 0; r < NRD; r++) begin
      rd_state[r] = T_IDLE;
      rd_hold[r]  = 0;
    end
    for (int t = 0; t < NUM_TAGS; t++) begin
      home_state[t]       = H_IDLE;
      home_force_retry[t] = 1'b0;
      retry_count[t]      = 0;
      resend_count[t]     = 0;
      resend_base[t]      = 0;
    end
    for (int s = 0; s < NUM_SLICES; s++) begin
      home_reserved[s] = 0;
      model_list[s].delete();
      model_grants[s] = 0;
    end
    for (int t = 0; t < NUM_TAGS; t++) begin
      resend_due[t]  = -1;
      ready_stale[t] = 1'b0;
    end
    for (int ch = 0; ch < 4; ch++) begin
      tx_credits[ch] = 0;
      tx_pending[ch] = tx_init_credits[ch];
      tx_due[ch].delete();
    end
    for (int ch = 0; ch < 3; ch++) begin
      rx_credits[ch] = 0;
      rxq[ch].delete();
      fwd_expect[ch].delete();
    end
    lane_expect[0].delete();
    lane_expect[1].delete();
    errors_injected -= err_expect.size();
    err_expect.delete();
    wbuf_reads.delete();
    ack_candidates.delete();
    fab_rxreq_valid     <= 1'b0;
    fab_rxrsp_valid     <= 1'b0;
    fab_rxdat_valid     <= 1'b0;
    fab_txreq_wr_credit <= 1'b0;
    fab_txreq_rd_credit <= 1'b0;
    fab_txrsp_credit    <= 1'b0;
    fab_txdat_credit    <= 1'b0;
    fe_fp_wbuf_valid_q  <= 1'b0;
    oe_all_ack_q        <= '0;
  endtask

  // CYCLE
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      reset_models();
      drive_trackers();
    end else begin
      check_forwards();
      check_errors();
      check_lanes();
      if (fab_txreq_wr_valid) home_request(TX_WR, fab_txreq_wr);
      if (fab_txreq_rd_valid) home_request(TX_RD, fab_txreq_rd);
      if (fab_txdat_valid) home_data_flit();
      if (fab_txrsp_valid) home_ack();
      home_count_credits();
      tracker_events();
      ordering_engine();
      allocate();
      home_return_credits();
      home_send();
      write_buffer();
      drive_trackers();
    end
  end

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // TEST HELPERS
  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic wait_write_state(int t, tracker_state_e state, int limit, string what);
    int waited = 0;
    while (wr_state[t] != state && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    if (wr_state[t] != state)
      fail($sformatf("%s: write %0d stuck in %s", what, t, wr_state[t].name()));
  endtask

  task automatic wait_read_state(int r, tracker_state_e state, int limit, string what);
    int waited = 0;
    while (rd_state[r] != state && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    if (rd_state[r] != state)
      fail($sformatf("%s: read %0d stuck in %s", what, r, rd_state[r].name()));
  endtask

  task automatic wait_home_state(int tag, home_state_e state, int limit, string what);
    int waited = 0;
    while (home_state[tag] != state && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    if (home_state[tag] != state)
      fail($sformatf("%s: home tag %0d in %s", what, tag, home_state[tag].name()));
  endtask

  function automatic int resends(int tag);
    return resend_count[tag] - resend_base[tag];
  endfunction

  task automatic wait_resends(int tag, int count, int limit, string what);
    int waited = 0;
    while (resends(
        tag
    ) < count && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    if (resends(tag) != count) begin
      fail($sformatf("%s: tag %0d resent %0d times, expected %0d", what, tag, resends(tag), count));
    end
  endtask

  // Waits until every tracker, queue and credit is back at rest.
  task automatic drain(string what);
    int  waited = 0;
    bit  busy = 1'b1;
    while (busy && waited < 20000) begin
      @(negedge clk);
      waited++;
      busy = ack_candidates.size() > 0 || err_expect.size() > 0 || wbuf_reads.size() > 0;
      for (int ch = 0; ch < 3; ch++) busy |= rxq[ch].size() > 0 || fwd_expect[ch].size() > 0;
      for (int t = 0; t < NWR; t++) busy |= wr_state[t] != T_IDLE;
      for (int r = 0; r < NRD; r++) busy |= rd_state[r] != T_IDLE;
      for (int t = 0; t < NUM_TAGS; t++) busy |= home_state[t] != H_IDLE;
    end
    wait_cycles(20);
    if (busy) fail($sformatf("%s: traffic did not drain", what));
    for (int ch = 0; ch < 3; ch++) begin
      if (rx_credits[ch] != RX_CREDITS)
        fail($sformatf("%s: channel %0d holds %0d credits", what, ch, rx_credits[ch]));
    end
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (home_reserved[s] != 0)
        fail($sformatf("%s: slice %0d has %0d unused grants", what, s, home_reserved[s]));
    end
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (retry_count[t] != resend_count[t]) begin
        fail($sformatf(
             "%s: tag %0d retried %0d times, resent %0d", what, t, retry_count[t], resend_count[t]
             ));
      end
    end
  endtask

  // Credit wires high in the cycle reset ends must not count, since counting starts in cycle 1.
  task automatic release_reset();
    rst_n               = 1'b1;
    fab_txreq_wr_credit = 1'b1;
    fab_txreq_rd_credit = 1'b1;
    fab_txrsp_credit    = 1'b1;
    fab_txdat_credit    = 1'b1;
  endtask

  task automatic do_reset(int hold);
    @(negedge clk);
    rst_n = 1'b0;
    wait_cycles(hold);
    release_reset();
  endtask

  function automatic void set_default_knobs();
    random_alloc      = 1'b0;
    alloc_percent     = 50;
    retry_percent     = 0;
    cmp_error_percent = 0;
    poison_percent    = 0;
    ded_percent       = 0;
    inject_percent    = 0;
    ack_skip_percent  = 10;
    drop_percent      = 0;
    latency_min       = 1;
    latency_max       = 4;
    tx_init_credits   = '{16, 16, 16, 16};
    tx_return_min     = 1;
    tx_return_max     = 1;
  endfunction

  function automatic int idle_write();
    for (int k = 0; k < 1000; k++) begin
      int t = rnd(0, NWR - 1);
      if (wr_state[t] == T_IDLE && home_state[t] == H_IDLE && wr_hold[t] == 0) return t;
    end
    fail("no idle write tag");
    give_up();
    return 0;
  endfunction

  // A bench that runs out of idle tags cannot go on, and would otherwise spin without time.
  function automatic void give_up();
    $display("TEST FAILED with %0d errors", errors);
    $finish;
  endfunction

  function automatic int idle_write_other(int other);
    int t = other;
    for (int k = 0; k < 1000 && t == other; k++) t = idle_write();
    if (t == other) begin
      fail("no second idle write tag");
      give_up();
    end
    return t;
  endfunction

  function automatic int idle_read();
    for (int k = 0; k < 1000; k++) begin
      int r = rnd(0, NRD - 1);
      if (rd_state[r] == T_IDLE && home_state[NWR+r] == H_IDLE && rd_hold[r] == 0) return r;
    end
    fail("no idle read tag");
    give_up();
    return 0;
  endfunction

  // DIRECTED: RETRY BEFORE ITS GRANT
  task automatic test_retry_then_grant();
    int s = rnd(0, NUM_SLICES - 1);
    int t = idle_write();
    int r = idle_read();
    home_force_retry[t]     = 1'b1;
    home_force_retry[NWR+r] = 1'b1;
    allocate_write(t, line_in_slice(s));
    allocate_read(r, line_in_slice(s));
    wait_home_state(t, H_HELD, 50, "retry then grant");
    wait_home_state(NWR + r, H_HELD, 50, "retry then grant");
    send_retry(t, 0);
    wait_write_state(t, T_RETRY, 20, "retry then grant");
    send_retry(NWR + r, 0);
    wait_read_state(r, T_RETRY, 20, "retry then grant");
    inject_second_answer(t, 1'b1);
    inject_second_answer(t, 1'b0);
    inject_second_answer(NWR + r, 1'b1);
    wait_cycles(30);
    if (resends(t) != 0 || resends(NWR + r) != 0) fail("resend before any credit grant");
    send_credit_grant(s, 0);
    wait_resends(t, 1, 20, "retry then grant");
    wait_cycles(20);
    if (resends(NWR + r) != 0) fail("one credit grant resent two requests");
    send_credit_grant(s, 0);
    wait_resends(NWR + r, 1, 20, "retry then grant");
    drain("retry then grant");
  endtask

  // DIRECTED: GRANT OVERTAKES ITS RETRY
  task automatic test_grant_then_retry();
    int s = rnd(0, NUM_SLICES - 1);
    int t = idle_write();
    int r;
    send_credit_grant(s, 0);
    wait_cycles(20);
    home_force_retry[t] = 1'b1;
    allocate_write(t, line_in_slice(s));
    wait_home_state(t, H_HELD, 50, "grant then retry");
    send_retry(t, 0);
    wait_write_state(t, T_RETRY, 20, "grant then retry");
    wait_resends(t, 1, 10, "grant then retry");
    drain("grant then retry");

    // the same for a read, with two grants ahead of it
    r = idle_read();
    send_credit_grant(s, 0);
    send_credit_grant(s, 1);
    wait_cycles(10);
    home_force_retry[NWR+r] = 1'b1;
    allocate_read(r, line_in_slice(s));
    wait_home_state(NWR + r, H_HELD, 50, "grant then retry");
    send_retry(NWR + r, 0);
    wait_resends(NWR + r, 1, 20, "grant then retry");
    t = idle_write();
    home_force_retry[t] = 1'b1;
    allocate_write(t, line_in_slice(s));
    wait_home_state(t, H_HELD, 50, "grant then retry");
    send_retry(t, 0);
    wait_resends(t, 1, 20, "grant then retry, second grant");
    drain("grant then retry");
  endtask

  // DIRECTED: REFUSALS OF ONE SLICE GO OUT IN ORDER
  task automatic test_retry_order();
    int s = rnd(0, NUM_SLICES - 1);
    int tags[3];
    tags[0] = idle_write();
    tags[1] = NWR + idle_read();
    tags[2] = idle_write_other(tags[0]);
    for (int k = 0; k < 3; k++) begin
      home_force_retry[tags[k]] = 1'b1;
      if (tags[k] < NWR) allocate_write(tags[k], line_in_slice(s));
      else allocate_read(tags[k] - NWR, line_in_slice(s));
      wait_home_state(tags[k], H_HELD, 50, "retry order");
      send_retry(tags[k], 0);
      wait_cycles(6);
    end
    for (int k = 0; k < 3; k++) begin
      send_credit_grant(s, 0);
      wait_resends(tags[k], 1, 20, "retry order");
      wait_cycles(15);
      for (int j = k + 1; j < 3; j++) begin
        if (resends(tags[j]) != 0) fail($sformatf("retry order: tag %0d resent early", tags[j]));
      end
    end
    drain("retry order");
  endtask

  // DIRECTED: AN ABORTED REFUSAL IS STILL RESENT
  task automatic test_abort_after_retry();
    int s = rnd(0, NUM_SLICES - 1);
    int t = idle_write();
    home_force_retry[t] = 1'b1;
    allocate_write(t, line_in_slice(s));
    wait_home_state(t, H_HELD, 50, "abort after retry");
    send_retry(t, 0);
    wait_write_state(t, T_RETRY, 20, "abort after retry");
    wr_aborted[t] = 1'b1;
    wait_cycles(10);
    send_credit_grant(s, 0);
    wait_resends(t, 1, 20, "abort after retry");
    wait_write_state(t, T_DONE, 100, "abort after retry");
    if (wr_commit[t]) fail("aborted write would commit");
    drain("abort after retry");
  endtask

  // DIRECTED: GRANT AND RETRY OF ONE SLICE TOGETHER
  // Grants are matched at the port and retries after decode, so the two meet in one cycle of
  // the retry queue when the grant arrives a cycle after the retry. Both spacings are run.
  task automatic test_same_cycle();
    for (int offset = 0; offset < 2; offset++) begin
      int s = rnd(0, NUM_SLICES - 1);
      int a = idle_write();
      int b;
      // empty list: the two meet and the request goes out at once
      home_force_retry[a] = 1'b1;
      allocate_write(a, line_in_slice(s));
      wait_home_state(a, H_HELD, 50, "same cycle");
      send_retry(a, 2);
      send_credit_grant(s, 2 + offset);
      wait_resends(a, 1, 20, "same cycle, empty list");
      drain("same cycle");

      // one tag already listed: the grant takes it and the new one waits
      a = idle_write();
      b = idle_write_other(a);
      home_force_retry[a] = 1'b1;
      home_force_retry[b] = 1'b1;
      allocate_write(a, line_in_slice(s));
      allocate_write(b, line_in_slice(s));
      wait_home_state(a, H_HELD, 50, "same cycle");
      wait_home_state(b, H_HELD, 50, "same cycle");
      send_retry(a, 0);
      wait_write_state(a, T_RETRY, 20, "same cycle");
      send_retry(b, 2);
      send_credit_grant(s, 2 + offset);
      wait_resends(a, 1, 20, "same cycle, listed");
      wait_cycles(20);
      if (resends(b) != 0) fail("same cycle: second tag resent without a grant");
      send_credit_grant(s, 0);
      wait_resends(b, 1, 20, "same cycle, listed");
      drain("same cycle");
    end
  endtask

  // One protocol error on every channel in each of n consecutive cycles
  task automatic error_burst(int n);
    for (int k = 0; k < n; k++) begin
      inject_error(1);
      inject_error(3);
      inject_error(4);
    end
    foreach (rxq[ch]) begin
      foreach (rxq[ch][i]) rxq[ch][i].cycle = cycle + 1;
    end
  endtask

  // DIRECTED: EVERY KIND OF PROTOCOL ERROR, THEN BURSTS ON ALL CHANNELS
  task automatic test_protocol_errors();
    int injected_start = errors_injected;
    for (int kind = 0; kind < 7; kind++) begin
      repeat (3) inject_error(kind);
      wait_cycles(20);
    end
    // three channels at once
    for (int kind = 0; kind < 6; kind += 2) begin
      inject_error(kind);
    end
    foreach (rxq[ch]) begin
      foreach (rxq[ch][i]) rxq[ch][i].cycle = cycle + 1;
    end
    wait_cycles(30);
    error_burst(3);
    wait_cycles(30);
    error_burst(12);
    wait_cycles(40);
    if (errors_injected - injected_start < 60) fail("too few protocol errors sent");
    drain("protocol errors");
  endtask

  // DIRECTED: NEW REQUESTS IN READY ORDER
  // Four lines become ready in each cycle, every group on lower tags than the group before, so
  // a pick by tag number would send the younger groups first. The lane check does the rest.
  task automatic test_ready_order();
    int groups = (NWR / 4 < 4) ? NWR / 4 : 4;
    int checks = order_checks;
    for (int group = 0; group < groups; group++) begin
      for (int k = 0; k < 4; k++) begin
        int t = NWR - 1 - 4 * group - k;
        allocate_write(t, {$urandom, $urandom});
        allocate_read(NRD - 1 - 4 * group - k, {$urandom, $urandom});
      end
      wait_cycles(1);
    end
    drain("ready order");
    if (order_checks - checks != 8 * groups)
      fail($sformatf("ready order: %0d picks checked", order_checks - checks));
  endtask

  // DIRECTED: A RESEND GOES AHEAD OF WAITING NEW REQUESTS
  // New lines keep the lanes busy while credit grants match a refused write and a refused
  // read. The lane check fails any new request sent while a resend is owed.
  task automatic test_resend_ahead();
    int s = rnd(0, NUM_SLICES - 1);
    int t = idle_write();
    int r = idle_read();
    int waited;
    int resent;
    home_force_retry[t]     = 1'b1;
    home_force_retry[NWR+r] = 1'b1;
    allocate_write(t, line_in_slice(s));
    allocate_read(r, line_in_slice(s));
    wait_home_state(t, H_HELD, 50, "resend ahead");
    wait_home_state(NWR + r, H_HELD, 50, "resend ahead");
    send_retry(t, 0);
    send_retry(NWR + r, 1);
    wait_write_state(t, T_RETRY, 20, "resend ahead");
    wait_read_state(r, T_RETRY, 20, "resend ahead");
    alloc_percent = 100;
    random_alloc  = 1'b1;
    wait_cycles(6);
    send_credit_grant(s, 0);
    send_credit_grant(s, 1);
    waited = 0;
    resent = resends_checked;
    while (resends_checked - resent < 2 && waited < 20) begin
      @(negedge clk);
      waited++;
    end
    random_alloc  = 1'b0;
    alloc_percent = 50;
    if (resends_checked - resent < 2) fail("resend ahead: resends not sent");
    drain("resend ahead");
  endtask

  // RANDOM TRAFFIC
  task automatic run_random(string what, int cycles);
    random_alloc = 1'b1;
    wait_cycles(cycles);
    random_alloc = 1'b0;
    inject_percent = 0;
    drain(what);
  endtask

  task automatic measure_throughput();
    int start_sent [4];
    int window = 3000;
    real rate [4];
    real need_lane;
    random_alloc     = 1'b1;
    alloc_percent    = 100;
    ack_skip_percent = 0;
    wait_cycles(300);
    start_sent = sent_count;
    wait_cycles(window);
    for (int ch = 0; ch < 4; ch++) begin
      rate[ch] = real'(sent_count[ch] - start_sent[ch]) / real'(window);
    end
    $display(
        "RESULT write lane %0.3f read lane %0.3f acknowledges %0.3f data flits %0.3f per cycle",
        rate[TX_WR], rate[TX_RD], rate[TX_RSP], rate[TX_DAT]);
    // At 256 bits a line needs two flits, so the data channels carry half a line per cycle.
    // Below 32 trackers the bench round trip, not the port, sets the rate.
    need_lane = 0.9 / BEATS;
    if (NWR >= 32 && NRD >= 32) begin
      if (rate[TX_WR] < need_lane) fail($sformatf("write lane rate %0.3f", rate[TX_WR]));
      if (rate[TX_RD] < need_lane) fail($sformatf("read lane rate %0.3f", rate[TX_RD]));
      if (rate[TX_DAT] < 0.9) fail($sformatf("data flit rate %0.3f", rate[TX_DAT]));
      if (rate[TX_RSP] < need_lane) fail($sformatf("acknowledge rate %0.3f", rate[TX_RSP]));
    end else begin
      $display("RESULT rates not checked with %0d write and %0d read trackers", NWR, NRD);
    end
    random_alloc = 1'b0;
    drain("throughput");
  endtask

  // SEQUENCE
  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    cycle  = 0;
    errors = 0;
    retries_sent = 0;
    order_checks = 0;
    resends_checked = 0;
    resends_at_once = 0;
    drops = 0;
    errors_injected = 0;
    errors_seen = 0;
    sent_count = '{0, 0, 0, 0};
    for (int t = 0; t < NWR; t++) begin
      wr_gen[t]  = 0;
      wr_line[t] = '0;
      wr_info[t] = '0;
    end
    for (int r = 0; r < NRD; r++) begin
      rd_line[r] = '0;
      rd_info[r] = '0;
    end
    set_default_knobs();
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    wait_cycles(5);
    release_reset();
    wait_cycles(30);

    test_retry_then_grant();
    test_grant_then_retry();
    test_retry_order();
    test_abort_after_retry();
    test_same_cycle();
    test_protocol_errors();
    test_ready_order();
    test_resend_ahead();
    $display("RESULT directed cases done at cycle %0d, errors %0d", cycle, errors);

    measure_throughput();

    // starved credits: one credit per channel, returned late
    tx_init_credits = '{1, 1, 1, 1};
    tx_return_min   = 5;
    tx_return_max   = 30;
    drop_percent    = 20;
    do_reset(4);
    run_random("starved credits", 3000);

    // retries, errors and poison, with a reset in the middle of the traffic
    set_default_knobs();
    retry_percent     = 15;
    cmp_error_percent = 5;
    poison_percent    = 5;
    ded_percent       = 3;
    inject_percent    = 2;
    drop_percent      = 10;
    latency_max       = 40;
    tx_return_max     = 6;
    random_alloc      = 1'b1;
    wait_cycles(3000);
    do_reset(3);
    run_random("random traffic", 12000);

    $display("RESULT retries %0d, protocol errors injected %0d reported %0d", retries_sent,
             errors_injected, errors_seen);
    $display(
        "RESULT lane order: %0d new requests and %0d resends checked (%0d sent in their matching cycle), %0d requests dropped unsent",
        order_checks, resends_checked, resends_at_once, drops);
    if (order_checks == 0 || resends_checked == 0 || resends_at_once == 0 || drops == 0) begin
      fail("lane order checks did not run");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

  initial begin
    #20000000;
    $display("TEST FAILED time-out");
    $finish;
  end

endmodule
