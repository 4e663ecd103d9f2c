// Fabric receive side: input registers, decode, answer check and credit return.
module mkc_fp_rx
  import mkc_fabric_pkg::*;
  import mkc_pkg::*;
#(
  parameter int unsigned DATA_WIDTH      = 512,
  parameter int unsigned NUM_WR_TRACKERS = 64,
  parameter int unsigned NUM_RD_TRACKERS = 96,
  parameter int unsigned NUM_SLICES      = 8,
  localparam int unsigned POISON_W       = DATA_WIDTH / 64
) (
  input  logic                       clk,
  input  logic                       rst_n,
  input  logic                       link_up_q,

  // FABRIC RX
  input  logic                       fab_rxreq_valid,
  input  mkc_fab_rxreq_t             fab_rxreq,
  output logic                       fab_rxreq_credit,
  input  logic                       fab_rxrsp_valid,
  input  mkc_fab_rxrsp_t             fab_rxrsp,
  output logic                       fab_rxrsp_credit,
  input  logic                       fab_rxdat_valid,
  input  mkc_fab_rdat_t              fab_rxdat,
  input  logic [DATA_WIDTH-1:0]      fab_rxdat_data,
  input  logic [POISON_W-1:0]        fab_rxdat_poison,
  output logic                       fab_rxdat_credit,

  // SENT REQUESTS
  input  mkc_idx_event_t             wr_req_sent,
  input  mkc_idx_event_t             rd_req_sent,

  // DECODED EVENTS
  output mkc_rx_req_t                rx_req,
  output mkc_rx_rsp_t                rx_rsp,
  output mkc_rx_dat_t                rx_dat,
  output logic [DATA_WIDTH-1:0]      rx_data,
  output logic [POISON_W-1:0]        rx_poison,
  output mkc_err_event_t             rx_err_q [FP_ERR_PORTS]
);

  localparam int unsigned NUM_TAGS = NUM_WR_TRACKERS + NUM_RD_TRACKERS;
  localparam int unsigned BEATS_PER_LINE = LINE_BITS / DATA_WIDTH;

  typedef struct packed {
    logic     in_range;
    logic     is_read;
    mkc_idx_t index;
  } tag_decode_t;

  logic                  req_valid_s1;
  mkc_fab_rxreq_t        req_s1;
  logic                  rsp_valid_s1;
  mkc_fab_rxrsp_t        rsp_s1;
  logic                  dat_valid_s1;
  mkc_fab_rdat_t         dat_s1;
  logic [DATA_WIDTH-1:0] data_s1;
  logic [POISON_W-1:0]   poison_s1;

  logic [NUM_TAGS-1:0]   expect_q;
  logic [NUM_TAGS-1:0]   expect_set;
  logic [NUM_TAGS-1:0]   expect_clear;

  tag_decode_t           req_tag;
  tag_decode_t           rsp_tag;
  tag_decode_t           dat_tag;
  logic                  req_expected;
  logic                  rsp_expected;
  logic                  req_accept;
  logic                  rsp_accept;
  logic                  dat_accept;

  mkc_err_event_t        err_new [FP_ERR_PORTS];

  function automatic tag_decode_t decode_tag(mkc_tag_t tag);
    tag_decode_t result;
    result.in_range = ({1'b0, tag} < (TAG_W + 1)'(NUM_TAGS));
    result.is_read  = ({1'b0, tag} >= (TAG_W + 1)'(NUM_WR_TRACKERS));
    result.index    = result.is_read ? IDX_W'(tag - TAG_W'(NUM_WR_TRACKERS)) : IDX_W'(tag);
    return result;
  endfunction

  function automatic logic expect_lookup(mkc_tag_t tag, logic [NUM_TAGS-1:0] expect_vec);
    logic result;
    result = 1'b0;
    for (int unsigned t = 0; t < NUM_TAGS; t++) begin
      result |= expect_vec[t] & (tag == TAG_W'(t));
    end
    return result;
  endfunction

  // INPUT REGISTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_s1 <= 1'b0;
      rsp_valid_s1 <= 1'b0;
      dat_valid_s1 <= 1'b0;
    end else begin
      req_valid_s1 <= fab_rxreq_valid;
      rsp_valid_s1 <= fab_rxrsp_valid;
      dat_valid_s1 <= fab_rxdat_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (fab_rxreq_valid) begin
      req_s1 <= fab_rxreq;
    end
    if (fab_rxrsp_valid) begin
      rsp_s1 <= fab_rxrsp;
    end
    if (fab_rxdat_valid) begin
      dat_s1    <= fab_rxdat;
      data_s1   <= fab_rxdat_data;
      poison_s1 <= fab_rxdat_poison;
    end
  end

  // DECODE
  assign req_tag      = decode_tag(req_s1.tag);
  assign rsp_tag      = decode_tag(rsp_s1.tag);
  assign dat_tag      = decode_tag(dat_s1.tag);
  assign req_expected = expect_lookup(req_s1.tag, expect_q);
  assign rsp_expected = expect_lookup(rsp_s1.tag, expect_q);

  // A data-buffer grant must answer a write request still waiting. A credit grant
  // carries no tag and only has to name a slice that exists.
  always_comb begin
    if (req_s1.kind == FAB_DBGRANT) begin
      req_accept = req_expected & ~req_tag.is_read;
    end else begin
      req_accept = ({1'b0, req_s1.slice} < (SLICE_W + 1)'(NUM_SLICES));
    end
  end

  // Completions are checked by the write tracker. Reads never get one.
  always_comb begin
    if (rsp_s1.kind == FAB_RETRY) begin
      rsp_accept = rsp_expected;
    end else begin
      rsp_accept = rsp_tag.in_range & ~rsp_tag.is_read;
    end
  end

  assign dat_accept = dat_tag.in_range & dat_tag.is_read & (!dat_s1.beat || (BEATS_PER_LINE > 1));

  // FORWARD
  always_comb begin
    rx_req.valid   = req_valid_s1 & req_accept;
    rx_req.kind    = req_s1.kind;
    rx_req.is_read = 1'b0;
    rx_req.tag     = (req_s1.kind == FAB_DBGRANT) ? req_tag.index : '0;
    rx_req.slice   = req_s1.slice;

    rx_rsp.valid   = rsp_valid_s1 & rsp_accept;
    rx_rsp.kind    = rsp_s1.kind;
    rx_rsp.status  = rsp_s1.status;
    rx_rsp.is_read = rsp_tag.is_read;
    rx_rsp.tag     = rsp_tag.index;
    rx_rsp.slice   = rsp_s1.slice;

    rx_dat.valid   = dat_valid_s1 & dat_accept;
    rx_dat.tag     = dat_tag.index;
    rx_dat.beat    = dat_s1.beat;
    rx_dat.status  = dat_s1.status;
  end

  assign rx_data   = data_s1;
  assign rx_poison = poison_s1;

  // ANSWER TRACKING
  // One bit per fabric tag from the request until its grant, retry or first data flit.
  always_comb begin
    for (int unsigned t = 0; t < NUM_TAGS; t++) begin
      expect_set[t] = (wr_req_sent.valid & (t < NUM_WR_TRACKERS) &
                       (wr_req_sent.tag == IDX_W'(t))) |
                      (rd_req_sent.valid & (t >= NUM_WR_TRACKERS) &
                       (rd_req_sent.tag == IDX_W'(t - NUM_WR_TRACKERS)));
      expect_clear[t] = (rx_req.valid & (req_s1.kind == FAB_DBGRANT) & (req_s1.tag == TAG_W'(t))) |
                        (rx_rsp.valid & (rsp_s1.kind == FAB_RETRY) & (rsp_s1.tag == TAG_W'(t))) |
                        (rx_dat.valid & (dat_s1.tag == TAG_W'(t)));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_q <= '0;
    end else begin
      for (int unsigned t = 0; t < NUM_TAGS; t++) begin
        if (expect_set[t] || expect_clear[t]) begin
          expect_q[t] <= expect_set[t];
        end
      end
    end
  end

  // PROTOCOL ERRORS
  always_comb begin
    err_new[0].valid     = req_valid_s1 & ~req_accept;
    err_new[0].tag_valid = (req_s1.kind == FAB_DBGRANT) & req_tag.in_range;
    err_new[0].is_read   = req_tag.is_read;
    err_new[0].tag       = req_tag.index;
    err_new[1].valid     = rsp_valid_s1 & ~rsp_accept;
    err_new[1].tag_valid = rsp_tag.in_range;
    err_new[1].is_read   = rsp_tag.is_read;
    err_new[1].tag       = rsp_tag.index;
    err_new[2].valid     = dat_valid_s1 & ~dat_accept;
    err_new[2].tag_valid = dat_tag.in_range;
    err_new[2].is_read   = dat_tag.is_read;
    err_new[2].tag       = dat_tag.index;
    for (int unsigned k = 0; k < FP_ERR_PORTS; k++) begin
      err_new[k].kind   = ERR_PROTOCOL;
      err_new[k].stream = '0;
    end
  end

  // Each channel has its own event port, so a burst on all three loses no event.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned k = 0; k < FP_ERR_PORTS; k++) begin
        rx_err_q[k] <= '0;
      end
    end else begin
      for (int unsigned k = 0; k < FP_ERR_PORTS; k++) begin
        if (err_new[k].valid || rx_err_q[k].valid) begin
          rx_err_q[k] <= err_new[k];
        end
      end
    end
  end

  // CREDIT RETURN
  mkc_fp_rx_credit u_req_credit (
    .clk          (clk),
    .rst_n        (rst_n),
    .link_up_q    (link_up_q),
    .consume      (req_valid_s1),
    .fab_credit   (fab_rxreq_credit)
  );

  mkc_fp_rx_credit u_rsp_credit (
    .clk          (clk),
    .rst_n        (rst_n),
    .link_up_q    (link_up_q),
    .consume      (rsp_valid_s1),
    .fab_credit   (fab_rxrsp_credit)
  );

  mkc_fp_rx_credit u_dat_credit (
    .clk          (clk),
    .rst_n        (rst_n),
    .link_up_q    (link_up_q),
    .consume      (dat_valid_s1),
    .fab_credit   (fab_rxdat_credit)
  );

endmodule
