// Formal harness for the fabric port with a home model and tracker models at its edges.
module mkc_fp_formal
  import mkc_fabric_pkg::*;
  import mkc_pkg::*;
#(
  parameter int unsigned DATA_WIDTH      = 256,
  parameter int unsigned NUM_WR_TRACKERS = 4,
  parameter int unsigned NUM_RD_TRACKERS = 4,
  parameter int unsigned NUM_SLICES      = 2,
  parameter bit          CREDIT_CHECKS   = 1'b1,
  parameter bit          RESEND_CHECKS   = 1'b1,
  localparam int unsigned STRB_W         = DATA_WIDTH / 8,
  localparam int unsigned POISON_W       = DATA_WIDTH / 64
) (
  input  logic                       clk,
  input  logic                       rst_n,

  // HOME
  input  logic                       fab_txreq_rd_credit,
  input  logic                       fab_txreq_wr_credit,
  input  logic                       fab_txrsp_credit,
  input  logic                       fab_txdat_credit,
  input  logic                       fab_rxreq_valid,
  input  mkc_fab_rxreq_t             fab_rxreq,
  input  logic                       fab_rxrsp_valid,
  input  mkc_fab_rxrsp_t             fab_rxrsp,
  input  logic                       fab_rxdat_valid,
  input  mkc_fab_rdat_t              fab_rxdat,
  input  logic [NUM_WR_TRACKERS+NUM_RD_TRACKERS-1:0] home_refuse,  // the home decides to refuse

  // TRACKERS
  input  logic [NUM_WR_TRACKERS-1:0] wt_fp_req_vec,
  input  mkc_req_info_t              wt_fp_req_info [NUM_WR_TRACKERS],
  input  logic [NUM_RD_TRACKERS-1:0] rt_fp_req_vec,
  input  mkc_req_info_t              rt_fp_req_info [NUM_RD_TRACKERS],
  input  logic [NUM_WR_TRACKERS+NUM_RD_TRACKERS-1:0] line_load,
  input  mkc_line_addr_t             line_new,
  input  mkc_ack_t                   oe_all_ack_q,

  // WATCHED TAG
  input  mkc_tag_t                   watch_tag
);

  localparam int unsigned NW = NUM_WR_TRACKERS;
  localparam int unsigned NR = NUM_RD_TRACKERS;
  localparam int unsigned NT = NW + NR;
  localparam int unsigned ROWS = LINE_BITS / DATA_WIDTH;
  localparam int unsigned HOME_W = CREDIT_W + 2;
  localparam int unsigned BALANCE_W = $clog2(NT + 1) + 2;

  // RESET
  // Reset is applied in the first cycle only. The home starts in cycle 1 after reset.
  logic first_q = 1'b1;
  logic active_q;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !first_q);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // DUT
  logic                  fab_txreq_rd_valid;
  mkc_fab_req_t          fab_txreq_rd;
  logic                  fab_txreq_wr_valid;
  mkc_fab_req_t          fab_txreq_wr;
  logic                  fab_txrsp_valid;
  mkc_fab_ack_t          fab_txrsp;
  logic                  fab_txdat_valid;
  mkc_fab_wdat_t         fab_txdat;
  logic                  fab_rxreq_credit;
  logic                  fab_rxrsp_credit;
  logic                  fab_rxdat_credit;
  mkc_line_addr_t        line_q [NT];
  mkc_line_addr_t        wr_line_addr [NW];
  mkc_line_addr_t        rd_line_addr [NR];
  mkc_tag_event_t        fp_all_wr_req_sent;
  mkc_tag_event_t        fp_all_rd_req_sent;
  logic [NW-1:0]         wt_fp_data_vec;
  mkc_data_sent_t        fp_wt_data_sent;
  logic                  fp_oe_ack_credit_ok;
  mkc_rx_req_t           fp_all_rx_req;
  mkc_rx_rsp_t           fp_all_rx_rsp;
  mkc_rx_dat_t           fp_rt_rx_dat;

  always_comb begin
    for (int unsigned t = 0; t < NW; t++) begin
      wr_line_addr[t] = line_q[t];
    end
    for (int unsigned t = 0; t < NR; t++) begin
      rd_line_addr[t] = line_q[NW+t];
    end
  end

  // Data, masks and poison are left free, since no property here looks at them.
  mkc_fabric_port #(
    .DATA_WIDTH      (DATA_WIDTH),
    .NUM_WR_TRACKERS (NW),
    .NUM_RD_TRACKERS (NR),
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
    .fab_txdat_data      (),
    .fab_txdat_mask      (),
    .fab_txdat_poison    (),
    .fab_txdat_credit    (fab_txdat_credit),
    .fab_rxreq_valid     (fab_rxreq_valid),
    .fab_rxreq           (fab_rxreq),
    .fab_rxreq_credit    (fab_rxreq_credit),
    .fab_rxrsp_valid     (fab_rxrsp_valid),
    .fab_rxrsp           (fab_rxrsp),
    .fab_rxrsp_credit    (fab_rxrsp_credit),
    .fab_rxdat_valid     (fab_rxdat_valid),
    .fab_rxdat           (fab_rxdat),
    .fab_rxdat_data      ('0),
    .fab_rxdat_poison    ('0),
    .fab_rxdat_credit    (fab_rxdat_credit),
    .wt_fp_req_vec       (wt_fp_req_vec),
    .wt_fp_req_info      (wt_fp_req_info),
    .rt_fp_req_vec       (rt_fp_req_vec),
    .rt_fp_req_info      (rt_fp_req_info),
    .oe_all_wr_line_addr (wr_line_addr),
    .oe_all_rd_line_addr (rd_line_addr),
    .fp_all_wr_req_sent  (fp_all_wr_req_sent),
    .fp_all_rd_req_sent  (fp_all_rd_req_sent),
    .wt_fp_data_vec      (wt_fp_data_vec),
    .fp_fe_wbuf_rd_valid (),
    .fp_fe_wbuf_rd_tag   (),
    .fp_fe_wbuf_rd_beat  (),
    .fe_fp_wbuf_valid_q  (1'b0),
    .fe_fp_wbuf_data_q   ('0),
    .fe_fp_wbuf_mask_q   ('0),
    .fe_fp_wbuf_poison_q ('0),
    .fe_fp_wbuf_ded_q    ('0),
    .fp_wt_data_sent     (fp_wt_data_sent),
    .oe_all_ack_q        (oe_all_ack_q),
    .fp_oe_ack_credit_ok (fp_oe_ack_credit_ok),
    .fp_all_rx_req       (fp_all_rx_req),
    .fp_all_rx_rsp       (fp_all_rx_rsp),
    .fp_rt_rx_dat        (fp_rt_rx_dat),
    .fp_rt_rx_data       (),
    .fp_rt_rx_poison     (),
    .fp_cu_err           ()
  );

  // TRACKER MODEL
  // One state per fabric tag, written tags first, moved by the decoded events the trackers see.
  typedef enum logic [2:0] {
    TAG_IDLE    = 3'd0,   // may request
    TAG_SENT    = 3'd1,
    TAG_RETRY   = 3'd2,
    TAG_GRANTED = 3'd3,   // write data owed
    TAG_DATA    = 3'd4,   // write data sent, or read flits arriving
    TAG_DONE    = 3'd5    // write completion in, acknowledge owed
  } tag_state_e;

  tag_state_e    state_q [NT];
  logic [NT-1:0] sent_now;
  logic [NT-1:0] resend_now;
  logic [NT-1:0] grant_now;
  logic [NT-1:0] retry_now;
  logic [NT-1:0] data_now;
  logic [NT-1:0] completion_now;
  logic [NT-1:0] flit_now;
  logic [NT-1:0] ack_now;
  logic [NT-1:0] idle_vec;
  logic          credit_ok_q;

  always_comb begin
    for (int unsigned t = 0; t < NT; t++) begin
      logic is_read;
      mkc_idx_t index;
      is_read           = (t >= NW);
      index             = is_read ? IDX_W'(t - NW) : IDX_W'(t);
      sent_now[t]       = is_read ? (fp_all_rd_req_sent.valid & (fp_all_rd_req_sent.tag == index))
                                  : (fp_all_wr_req_sent.valid & (fp_all_wr_req_sent.tag == index));
      resend_now[t]     = sent_now[t] & (is_read ? fp_all_rd_req_sent.resend : fp_all_wr_req_sent.resend);
      grant_now[t]      = !is_read & fp_all_rx_req.valid & (fp_all_rx_req.kind == FAB_DBGRANT)
                        & (fp_all_rx_req.tag == index);
      retry_now[t]      = fp_all_rx_rsp.valid & (fp_all_rx_rsp.kind == FAB_RETRY)
                        & (fp_all_rx_rsp.is_read == is_read) & (fp_all_rx_rsp.tag == index);
      completion_now[t] = !is_read & fp_all_rx_rsp.valid & (fp_all_rx_rsp.kind == FAB_COMPLETION)
                        & !fp_all_rx_rsp.is_read & (fp_all_rx_rsp.tag == index);
      data_now[t]       = !is_read & fp_wt_data_sent.valid & (fp_wt_data_sent.tag == index);
      flit_now[t]       = is_read & fp_rt_rx_dat.valid & (fp_rt_rx_dat.tag == index);
      ack_now[t]        = !is_read & oe_all_ack_q.valid & (oe_all_ack_q.tag == index);
      idle_vec[t]       = (state_q[t] == TAG_IDLE);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned t = 0; t < NT; t++) begin
        state_q[t] <= TAG_IDLE;
      end
    end else begin
      for (int unsigned t = 0; t < NT; t++) begin
        unique case (state_q[t])
          TAG_IDLE: begin
            if (sent_now[t]) state_q[t] <= TAG_SENT;
          end
          TAG_SENT: begin
            if (retry_now[t]) state_q[t] <= TAG_RETRY;
            else if (grant_now[t]) state_q[t] <= TAG_GRANTED;
            else if (flit_now[t]) state_q[t] <= (ROWS == 1) ? TAG_IDLE : TAG_DATA;
          end
          TAG_RETRY: begin
            if (resend_now[t]) state_q[t] <= TAG_SENT;
          end
          TAG_GRANTED: begin
            if (data_now[t]) state_q[t] <= TAG_DATA;
          end
          TAG_DATA: begin
            if (completion_now[t]) state_q[t] <= TAG_DONE;
            else if (flit_now[t]) state_q[t] <= TAG_IDLE;
          end
          TAG_DONE: begin
            if (ack_now[t]) state_q[t] <= TAG_IDLE;
          end
          default: state_q[t] <= TAG_IDLE;
        endcase
      end
    end
  end

  // The line of a tag changes only while the tag is idle and not picked.
  always_ff @(posedge clk) begin
    for (int unsigned t = 0; t < NT; t++) begin
      if (line_load[t] && idle_vec[t] && !sent_now[t]) begin
        line_q[t] <= line_new;
      end
    end
  end

  always_comb begin
    for (int unsigned t = 0; t < NW; t++) begin
      wt_fp_data_vec[t] = (state_q[t] == TAG_GRANTED);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_ok_q <= 1'b0;
    end else begin
      credit_ok_q <= fp_oe_ack_credit_ok;
    end
  end

  // HOME MODEL
  // Per tag: a request waits for its answer, a refusal owes a grant to its slice, a granted
  // write owes its flits, and written data owes a completion. Counts are kept per slice.
  logic [NT-1:0]       home_open_q;       // request at the home without an answer
  logic [NT-1:0]       home_reserved_q;   // that request is a resend
  logic [NT-1:0]       home_refused_q;    // the home will answer it with a retry
  logic [NT-1:0]       home_data_q;       // write granted, flits expected
  logic [NT-1:0]       home_cmp_q;        // write data in, completion owed
  logic [ROWS-1:0]     home_rows_q [NT];  // read rows already sent
  mkc_slice_t          home_slice_q [NT];
  logic [BALANCE_W-1:0] grants_owed_q [NUM_SLICES];

  logic [NT-1:0]       req_at_port;
  logic [NT-1:0]       req_reserved;
  mkc_slice_t          req_slice [NT];
  logic [NT-1:0]       grant_at_port;
  logic [NT-1:0]       retry_at_port;
  logic [NT-1:0]       completion_at_port;
  logic [NT-1:0]       flit_at_port;
  logic [NT-1:0]       last_flit_at_port;
  logic [NT-1:0]       txdat_last;
  logic [NT-1:0]       refuse_now;
  logic [NUM_SLICES-1:0] credit_grant_at_port;

  always_comb begin
    for (int unsigned t = 0; t < NT; t++) begin
      logic is_read;
      is_read = (t >= NW);
      req_at_port[t]  = is_read ? (fab_txreq_rd_valid & (fab_txreq_rd.tag == TAG_W'(t)))
                                : (fab_txreq_wr_valid & (fab_txreq_wr.tag == TAG_W'(t)));
      req_reserved[t] = is_read ? fab_txreq_rd.reserved : fab_txreq_wr.reserved;
      req_slice[t]    = is_read ? fab_txreq_rd.slice : fab_txreq_wr.slice;
      grant_at_port[t] = fab_rxreq_valid & (fab_rxreq.kind == FAB_DBGRANT)
                       & (fab_rxreq.tag == TAG_W'(t));
      retry_at_port[t] = fab_rxrsp_valid & (fab_rxrsp.kind == FAB_RETRY)
                       & (fab_rxrsp.tag == TAG_W'(t));
      completion_at_port[t] = fab_rxrsp_valid & (fab_rxrsp.kind == FAB_COMPLETION)
                            & (fab_rxrsp.tag == TAG_W'(t));
      flit_at_port[t] = fab_rxdat_valid & (fab_rxdat.tag == TAG_W'(t));
      last_flit_at_port[t] = flit_at_port[t]
                           & ((home_rows_q[t] | (ROWS'(1) << fab_rxdat.beat)) == '1);
      txdat_last[t]   = fab_txdat_valid & fab_txdat.last & (fab_txdat.tag == TAG_W'(t));
      refuse_now[t]   = home_refuse[t] & home_open_q[t] & ~home_reserved_q[t] & ~home_refused_q[t]
                      & (home_rows_q[t] == '0);
    end
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      credit_grant_at_port[s] = fab_rxreq_valid & (fab_rxreq.kind == FAB_CREDIT_GRANT)
                              & (fab_rxreq.slice == SLICE_W'(s));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      home_open_q     <= '0;
      home_reserved_q <= '0;
      home_refused_q  <= '0;
      home_data_q     <= '0;
      home_cmp_q      <= '0;
      for (int unsigned t = 0; t < NT; t++) begin
        home_rows_q[t] <= '0;
      end
      for (int unsigned s = 0; s < NUM_SLICES; s++) begin
        grants_owed_q[s] <= '0;
      end
    end else begin
      for (int unsigned t = 0; t < NT; t++) begin
        if (req_at_port[t]) begin
          home_open_q[t]     <= 1'b1;
          home_reserved_q[t] <= req_reserved[t];
          home_rows_q[t]     <= '0;
        end else if (grant_at_port[t] || retry_at_port[t] || last_flit_at_port[t]) begin
          home_open_q[t] <= 1'b0;
        end
        if (refuse_now[t]) begin
          home_refused_q[t] <= 1'b1;
        end else if (retry_at_port[t]) begin
          home_refused_q[t] <= 1'b0;
        end
        if (flit_at_port[t]) begin
          home_rows_q[t] <= home_rows_q[t] | (ROWS'(1) << fab_rxdat.beat);
        end
        if (grant_at_port[t]) begin
          home_data_q[t] <= 1'b1;
        end else if (txdat_last[t]) begin
          home_data_q[t] <= 1'b0;
        end
        if (txdat_last[t]) begin
          home_cmp_q[t] <= 1'b1;
        end else if (completion_at_port[t]) begin
          home_cmp_q[t] <= 1'b0;
        end
      end
      for (int unsigned s = 0; s < NUM_SLICES; s++) begin
        logic [BALANCE_W-1:0] added;
        added = '0;
        for (int unsigned t = 0; t < NT; t++) begin
          added = added + BALANCE_W'(refuse_now[t] && (home_slice_q[t] == SLICE_W'(s)));
        end
        grants_owed_q[s] <= grants_owed_q[s] + added - BALANCE_W'(credit_grant_at_port[s]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned t = 0; t < NT; t++) begin
      if (req_at_port[t]) begin
        home_slice_q[t] <= req_slice[t];
      end
    end
  end

  // HOME CREDITS
  // Credits the home holds for each RX channel, and credits it has handed the bridge and not
  // yet got back as messages for each TX channel.
  logic [HOME_W-1:0] home_rx_req_q;
  logic [HOME_W-1:0] home_rx_rsp_q;
  logic [HOME_W-1:0] home_rx_dat_q;
  logic [HOME_W-1:0] home_tx_rd_q;
  logic [HOME_W-1:0] home_tx_wr_q;
  logic [HOME_W-1:0] home_tx_rsp_q;
  logic [HOME_W-1:0] home_tx_dat_q;
  logic              rd_new;
  logic              wr_new;

  assign rd_new = fab_txreq_rd_valid & ~fab_txreq_rd.reserved;
  assign wr_new = fab_txreq_wr_valid & ~fab_txreq_wr.reserved;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      home_rx_req_q <= '0;
      home_rx_rsp_q <= '0;
      home_rx_dat_q <= '0;
      home_tx_rd_q  <= '0;
      home_tx_wr_q  <= '0;
      home_tx_rsp_q <= '0;
      home_tx_dat_q <= '0;
    end else begin
      home_rx_req_q <= home_rx_req_q + HOME_W'(fab_rxreq_credit) - HOME_W'(fab_rxreq_valid);
      home_rx_rsp_q <= home_rx_rsp_q + HOME_W'(fab_rxrsp_credit) - HOME_W'(fab_rxrsp_valid);
      home_rx_dat_q <= home_rx_dat_q + HOME_W'(fab_rxdat_credit) - HOME_W'(fab_rxdat_valid);
      home_tx_rd_q  <= home_tx_rd_q + HOME_W'(fab_txreq_rd_credit) - HOME_W'(rd_new);
      home_tx_wr_q  <= home_tx_wr_q + HOME_W'(fab_txreq_wr_credit) - HOME_W'(wr_new);
      home_tx_rsp_q <= home_tx_rsp_q + HOME_W'(fab_txrsp_credit) - HOME_W'(fab_txrsp_valid);
      home_tx_dat_q <= home_tx_dat_q + HOME_W'(fab_txdat_credit) - HOME_W'(fab_txdat_valid);
    end
  end

  // ENVIRONMENT
  always_comb begin
    // home credits
    if (!active_q) begin
      assume (!fab_txreq_rd_credit && !fab_txreq_wr_credit);
      assume (!fab_txrsp_credit && !fab_txdat_credit);
      assume (!fab_rxreq_valid && !fab_rxrsp_valid && !fab_rxdat_valid);
    end
    assume (!fab_txreq_rd_credit || (home_tx_rd_q < HOME_W'(255)));
    assume (!fab_txreq_wr_credit || (home_tx_wr_q < HOME_W'(255)));
    assume (!fab_txrsp_credit || (home_tx_rsp_q < HOME_W'(255)));
    assume (!fab_txdat_credit || (home_tx_dat_q < HOME_W'(255)));
    assume (!fab_rxreq_valid || (home_rx_req_q != '0));
    assume (!fab_rxrsp_valid || (home_rx_rsp_q != '0));
    assume (!fab_rxdat_valid || (home_rx_dat_q != '0));

    // home answers
    if (fab_rxreq_valid) begin
      if (fab_rxreq.kind == FAB_DBGRANT) begin
        assume (32'(fab_rxreq.tag) < NW);
        assume (home_open_q[fab_rxreq.tag] && !home_refused_q[fab_rxreq.tag]);
        assume (fab_rxreq.slice == home_slice_q[fab_rxreq.tag]);
      end else begin
        assume (32'(fab_rxreq.slice) < NUM_SLICES);
        assume (grants_owed_q[fab_rxreq.slice] != '0);
      end
    end
    if (fab_rxrsp_valid) begin
      assume (32'(fab_rxrsp.tag) < NT);
      assume (fab_rxrsp.slice == home_slice_q[fab_rxrsp.tag]);
      if (fab_rxrsp.kind == FAB_RETRY) begin
        assume (home_open_q[fab_rxrsp.tag] && (home_refused_q[fab_rxrsp.tag] || refuse_now[fab_rxrsp.tag]));
      end else begin
        assume (32'(fab_rxrsp.tag) < NW);
        assume (home_cmp_q[fab_rxrsp.tag]);
      end
    end
    if (fab_rxdat_valid) begin
      assume (32'(fab_rxdat.tag) >= NW && 32'(fab_rxdat.tag) < NT);
      assume (home_open_q[fab_rxdat.tag] && !home_refused_q[fab_rxdat.tag]);
      assume ((ROWS > 1) || !fab_rxdat.beat);
      assume (!home_rows_q[fab_rxdat.tag][fab_rxdat.beat]);
    end
    for (int unsigned t = 0; t < NT; t++) begin
      if (home_refused_q[t] || refuse_now[t]) begin
        assume (!grant_at_port[t] && !flit_at_port[t]);
      end
    end

    // trackers
    for (int unsigned t = 0; t < NW; t++) begin
      assume (!wt_fp_req_vec[t] || idle_vec[t]);
    end
    for (int unsigned t = 0; t < NR; t++) begin
      assume (!rt_fp_req_vec[t] || idle_vec[NW+t]);
    end
    if (oe_all_ack_q.valid) begin
      assume (32'(oe_all_ack_q.tag) < NW);
      assume (state_q[oe_all_ack_q.tag] == TAG_DONE);
      assume (credit_ok_q);
    end
  end

  // CREDIT CONSERVATION
  // Every credit the home has handed out is in the bridge's counter, on its way into it, or
  // held by a message picked and not yet past the port.
  if (CREDIT_CHECKS) begin : g_credit
    logic [HOME_W-1:0] data_in_flight;

    always_comb begin
      data_in_flight = HOME_W'(fab_txdat_valid) + HOME_W'(u_dut.u_tx_data.issue_valid_s1);
      for (int unsigned k = 0; k < WBUF_RD_LAT; k++) begin
        data_in_flight = data_in_flight + HOME_W'(u_dut.u_tx_data.pipe_valid_q[k]);
      end
    end

    // A request at the port is a new one exactly when the lane picked it against a credit,
    // and a resend exactly when the lane picked a resend.
    logic rd_pick_new_q;
    logic wr_pick_new_q;
    logic rd_pick_resend_q;
    logic wr_pick_resend_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rd_pick_new_q    <= 1'b0;
        wr_pick_new_q    <= 1'b0;
        rd_pick_resend_q <= 1'b0;
        wr_pick_resend_q <= 1'b0;
      end else begin
        rd_pick_new_q    <= u_dut.u_rd_lane.pick_new;
        wr_pick_new_q    <= u_dut.u_wr_lane.pick_new;
        rd_pick_resend_q <= fp_all_rd_req_sent.valid & fp_all_rd_req_sent.resend;
        wr_pick_resend_q <= fp_all_wr_req_sent.valid & fp_all_wr_req_sent.resend;
      end
    end

    always_comb begin
      if (rst_n) begin
        assert (rd_new == rd_pick_new_q);
        assert (wr_new == wr_pick_new_q);
        assert ((fab_txreq_rd_valid & fab_txreq_rd.reserved) == rd_pick_resend_q);
        assert ((fab_txreq_wr_valid & fab_txreq_wr.reserved) == wr_pick_resend_q);
      end
    end

    always_comb begin
      if (rst_n) begin
        assert (home_tx_rd_q == HOME_W'(u_dut.u_rd_lane.credit_count)
                              + HOME_W'(u_dut.u_rd_lane.u_credit.credit_q) + HOME_W'(rd_new));
        assert (home_tx_wr_q == HOME_W'(u_dut.u_wr_lane.credit_count)
                              + HOME_W'(u_dut.u_wr_lane.u_credit.credit_q) + HOME_W'(wr_new));
        assert (home_tx_rsp_q == HOME_W'(u_dut.ack_credit_count)
                               + HOME_W'(u_dut.u_ack_credit.credit_q) + HOME_W'(fab_txrsp_valid));
        assert (home_tx_dat_q == HOME_W'(u_dut.u_tx_data.credit_count)
                               + HOME_W'(u_dut.u_tx_data.u_credit.credit_q) + data_in_flight);
        assert (home_rx_req_q + HOME_W'(u_dut.u_rx.u_req_credit.owed_q)
                + HOME_W'(u_dut.u_rx.req_valid_s1) == HOME_W'(RX_CREDITS));
        assert (home_rx_rsp_q + HOME_W'(u_dut.u_rx.u_rsp_credit.owed_q)
                + HOME_W'(u_dut.u_rx.rsp_valid_s1) == HOME_W'(RX_CREDITS));
        assert (home_rx_dat_q + HOME_W'(u_dut.u_rx.u_dat_credit.owed_q)
                + HOME_W'(u_dut.u_rx.dat_valid_s1) == HOME_W'(RX_CREDITS));
      end
    end
  end

  // BOUNDED RESEND
  // The k-th retry of a slice is matched by its k-th credit grant. A retried request is resent
  // by cycle max(r + 2, g + 1) + N, with r the cycle of the retry at the port, g that of its
  // grant and N the tracker count of its kind.
  if (RESEND_CHECKS) begin : g_resend
    localparam int unsigned BUDGET_W = $clog2(NT + 4) + 1;

    mkc_tag_t              watch_q;
    logic [BALANCE_W-1:0]  retries_q [NUM_SLICES];   // retries not yet matched by a grant
    logic [BALANCE_W-1:0]  grants_q [NUM_SLICES];    // grants not yet matched by a retry
    logic                  waiting_q;                // retried, resend not yet at the port
    logic                  matched_q;                // and its grant has arrived
    logic [BALANCE_W-1:0]  ahead_q;                  // grants of its slice still to come first
    logic [BUDGET_W-1:0]   budget_q;
    mkc_slice_t            watch_slice;
    logic                  watch_is_read;
    logic                  watch_retry;
    logic                  watch_resend;
    logic                  watch_grant;
    logic [BUDGET_W-1:0]   lane_tags;
    logic [NUM_SLICES-1:0] retry_slice;

    assign watch_slice   = home_slice_q[watch_q];
    assign watch_is_read = (32'(watch_q) >= NW);
    assign lane_tags     = watch_is_read ? BUDGET_W'(NR) : BUDGET_W'(NW);
    assign watch_retry   = fab_rxrsp_valid & (fab_rxrsp.kind == FAB_RETRY) & (fab_rxrsp.tag == watch_q);
    assign watch_resend  = watch_is_read
                         ? (fab_txreq_rd_valid & fab_txreq_rd.reserved & (fab_txreq_rd.tag == watch_q))
                         : (fab_txreq_wr_valid & fab_txreq_wr.reserved & (fab_txreq_wr.tag == watch_q));
    assign watch_grant   = credit_grant_at_port[watch_slice];

    always_comb begin
      for (int unsigned s = 0; s < NUM_SLICES; s++) begin
        retry_slice[s] = fab_rxrsp_valid & (fab_rxrsp.kind == FAB_RETRY)
                       & (home_slice_q[fab_rxrsp.tag] == SLICE_W'(s));
      end
    end

    always_ff @(posedge clk) begin
      if (!active_q) begin
        watch_q <= watch_tag;
      end
    end

    // The lanes use a line address only through its slice, so three free bits are enough.
    always_comb begin
      assume (line_new[LINE_ADDR_W-1:SLICE_W] == '0);
    end

    always_comb begin
      if (!first_q) begin
        assume (32'(watch_tag) < NT);
        if (active_q) begin
          assume (watch_tag == watch_q);
        end
      end
    end

    // Unmatched retries and grants per slice. At most one of the two is above zero.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int unsigned s = 0; s < NUM_SLICES; s++) begin
          retries_q[s] <= '0;
          grants_q[s]  <= '0;
        end
      end else begin
        for (int unsigned s = 0; s < NUM_SLICES; s++) begin
          logic [BALANCE_W:0] level;
          level = {1'b0, retries_q[s]} + (BALANCE_W + 1)'(retry_slice[s])
                - {1'b0, grants_q[s]} - (BALANCE_W + 1)'(credit_grant_at_port[s]);
          if (level[BALANCE_W]) begin
            retries_q[s] <= '0;
            grants_q[s]  <= BALANCE_W'(-level);
          end else begin
            retries_q[s] <= BALANCE_W'(level);
            grants_q[s]  <= '0;
          end
        end
      end
    end

    // A grant in the cycle of the retry is counted ahead of it.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        waiting_q <= 1'b0;
        matched_q <= 1'b0;
        ahead_q   <= '0;
        budget_q  <= '0;
      end else if (watch_retry) begin
        logic [BALANCE_W:0] need;
        need = {1'b0, retries_q[watch_slice]} + 1'b1 - {1'b0, grants_q[watch_slice]}
             - (BALANCE_W + 1)'(watch_grant);
        waiting_q <= 1'b1;
        matched_q <= need[BALANCE_W] || (need == '0);
        ahead_q   <= need[BALANCE_W] ? '0 : BALANCE_W'(need);
        budget_q  <= BUDGET_W'(1) + lane_tags;
      end else if (waiting_q) begin
        if (watch_resend) begin
          waiting_q <= 1'b0;
          matched_q <= 1'b0;
        end else begin
          if (!matched_q && watch_grant) begin
            ahead_q   <= ahead_q - 1'b1;
            matched_q <= (ahead_q == BALANCE_W'(1));
          end
          if (matched_q || (budget_q > lane_tags)) begin
            budget_q <= budget_q - 1'b1;
          end
        end
      end
    end

    always_comb begin
      if (rst_n) begin
        // no resend without its retry, and none past the bound
        if (watch_resend) begin
          assert (waiting_q);
        end
        if (waiting_q && matched_q && (budget_q == '0)) begin
          assert (watch_resend);
        end
        for (int unsigned s = 0; s < NUM_SLICES; s++) begin
          assert ((retries_q[s] == '0) || (grants_q[s] == '0));
        end
      end
    end

    // A grant ahead of its retry, a fast resend in the cycle after its grant, and a resend
    // in the last cycle of the bound.
    always_comb begin
      if (rst_n) begin
        cover (watch_retry && (grants_q[watch_slice] != '0));
        cover (waiting_q && matched_q && watch_resend && (budget_q == lane_tags));
        cover (waiting_q && matched_q && watch_resend && (budget_q == '0));
      end
    end
  end

endmodule
