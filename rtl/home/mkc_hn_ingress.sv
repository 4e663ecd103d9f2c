// Home ingress: RX queues and credits, tag tables, tracker pools, retries and request pick.
module mkc_hn_ingress
  import mkc_fabric_pkg::*;
  import mkc_home_pkg::*;
  import mkc_hn_ingress_pkg::*;
#(
  parameter int unsigned DATA_WIDTH        = 512,
  parameter int unsigned NUM_CPU_PORTS     = 4,
  parameter int unsigned HOME_TRACKERS     = 64,
  parameter int unsigned IO_WRITE_TRACKERS = 64,
  parameter int unsigned IO_WRITE_TAGS     = 64,
  parameter int unsigned EVICT_TRACKERS    = 4,
  localparam int unsigned NUM_PORTS        = NUM_CPU_PORTS + 1,
  localparam int unsigned NUM_TRACKERS     = HOME_TRACKERS + IO_WRITE_TRACKERS + EVICT_TRACKERS,
  localparam int unsigned STRB_W           = DATA_WIDTH / 8,
  localparam int unsigned POISON_W         = DATA_WIDTH / 64,
  localparam int unsigned ERR_SOURCES      = 3 * NUM_CPU_PORTS + 4  // lanes, responses, data
) (
  input  logic                     clk,
  input  logic                     rst_n,
  input  logic                     io_link_rst_n,
  input  logic [SLICE_W-1:0]       slice_id,

  // I/O PORT RX
  input  logic                     io_rxreq_rd_valid,
  input  mkc_fab_req_t             io_rxreq_rd,
  output logic                     io_rxreq_rd_credit,
  input  logic                     io_rxreq_wr_valid,
  input  mkc_fab_req_t             io_rxreq_wr,
  output logic                     io_rxreq_wr_credit,
  input  logic                     io_rxrsp_valid,
  input  mkc_fab_ack_t             io_rxrsp,
  output logic                     io_rxrsp_credit,
  input  logic                     io_rxdat_valid,
  input  mkc_fab_wdat_t            io_rxdat,
  input  logic [DATA_WIDTH-1:0]    io_rxdat_data,
  input  logic [STRB_W-1:0]        io_rxdat_mask,
  input  logic [POISON_W-1:0]      io_rxdat_poison,
  output logic                     io_rxdat_credit,

  // CPU PORTS RX
  input  logic [NUM_CPU_PORTS-1:0] cpu_rxreq_valid,
  input  mkc_chi_req_t             cpu_rxreq [NUM_CPU_PORTS],
  output logic [NUM_CPU_PORTS-1:0] cpu_rxreq_credit,
  input  logic [NUM_CPU_PORTS-1:0] cpu_rxrsp_valid,
  input  mkc_chi_rsp_t             cpu_rxrsp [NUM_CPU_PORTS],
  output logic [NUM_CPU_PORTS-1:0] cpu_rxrsp_credit,
  input  logic [NUM_CPU_PORTS-1:0] cpu_rxdat_valid,
  input  mkc_chi_wdat_t            cpu_rxdat [NUM_CPU_PORTS],
  input  logic [DATA_WIDTH-1:0]    cpu_rxdat_data [NUM_CPU_PORTS],
  input  logic [POISON_W-1:0]      cpu_rxdat_poison [NUM_CPU_PORTS],
  output logic [NUM_CPU_PORTS-1:0] cpu_rxdat_credit,

  // PIPELINE
  output mkc_hn_request_t          in_pl_request_q,        // held until taken
  input  logic                     pl_in_ready_q,
  input  logic                     pl_in_init_done_q,      // snoop filter clear, credits may go out

  // TRACKERS
  input  logic [NUM_TRACKERS-1:0]  tk_all_free,            // index back in its pool
  output mkc_hn_ack_t              in_tk_ack,
  output logic                     in_tk_link_abort,       // acknowledges applied, abandon the rest
  output logic                     in_all_link_down,       // from the link reset to the credits
  input  logic                     tk_in_link_clean,       // no bridge transaction left
  input  logic [NUM_TRACKERS-1:0]  tk_in_answered_q,
  input  logic [NUM_TRACKERS-1:0]  tk_in_data_expected_q,  // grant sent, line not yet in
  input  logic [NUM_TRACKERS-1:0]  tk_in_ack_expected_q,

  // SNOOP UNIT
  output mkc_hn_snoop_response_t   in_sn_response [NUM_CPU_PORTS],
  input  mkc_hn_snoop_expect_t     sn_in_expect_q [NUM_TRACKERS],
  input  mkc_hn_presence_t         sn_in_drop_q [NUM_TRACKERS],
  output logic [NUM_CPU_PORTS-1:0] in_sn_dropped,
  output mkc_hn_tracker_t          in_sn_dropped_id [NUM_CPU_PORTS],

  // DATA BUFFER
  output mkc_hn_dbuf_write_t       in_dt_write,
  output logic [DATA_WIDTH-1:0]    in_dt_write_data,
  output logic [STRB_W-1:0]        in_dt_write_mask,
  output logic [POISON_W-1:0]      in_dt_write_poison,
  input  logic                     dt_in_write_ready,

  // EGRESS
  output mkc_hn_retry_t            in_eg_retry_q [NUM_PORTS],
  input  logic [NUM_PORTS-1:0]     eg_in_retry_taken,
  output logic [NUM_PORTS-1:0]     in_eg_credit_grant_q,
  input  logic [NUM_PORTS-1:0]     eg_in_credit_grant_taken,

  // ERRORS
  output mkc_hn_err_event_t        in_rg_err [IN_ERR_PORTS],
  output logic [ERR_SOURCES-1:0]   in_rg_unexpected_q,     // channels behind in_rg_err[0]
  output logic [NUM_PORTS-1:0]     in_rg_poisoned_q        // ports behind in_rg_err[1]
);

  localparam int unsigned IO = NUM_CPU_PORTS;
  localparam int unsigned LANES = NUM_CPU_PORTS + 2;
  localparam int unsigned IO_READ_LANE = NUM_CPU_PORTS;
  localparam int unsigned IO_WRITE_LANE = NUM_CPU_PORTS + 1;
  localparam int unsigned FLAT_W = $clog2(NUM_TRACKERS);

  // slice fields are ignored, as the specification allows
  logic unused_slice;

  // RX DECODE
  // Every message becomes a record of the ingress. I/O inputs count only while the link is
  // out of reset.
  logic [LANES-1:0]     lane_valid;
  mkc_hn_in_request_t   lane_request [LANES];
  logic [NUM_PORTS-1:0] response_valid;
  mkc_hn_in_response_t  response [NUM_PORTS];
  logic [NUM_PORTS-1:0] data_valid;
  mkc_hn_in_data_t      data_header [NUM_PORTS];
  logic [DATA_WIDTH-1:0] data_row [NUM_PORTS];
  logic [STRB_W-1:0]    data_mask [NUM_PORTS];
  logic [POISON_W-1:0]  data_poison [NUM_PORTS];

  for (genvar p = 0; p < NUM_CPU_PORTS; p++) begin : g_cpu_decode
    always_comb begin
      lane_request[p].reserved  = cpu_rxreq[p].reserved;
      lane_request[p].tag       = cpu_rxreq[p].tag;
      lane_request[p].line_addr = cpu_rxreq[p].line_addr;
      lane_request[p].bad       = 1'b0;
      case (cpu_rxreq[p].opcode)
        CHI_READ_SHARED:  lane_request[p].op = HN_OP_READ_SHARED;
        CHI_READ_UNIQUE:  lane_request[p].op = HN_OP_READ_UNIQUE;
        CHI_CLEAN_UNIQUE: lane_request[p].op = HN_OP_CLEAN_UNIQUE;
        CHI_WRITE_BACK:   lane_request[p].op = HN_OP_WRITE_BACK;
        CHI_EVICT:        lane_request[p].op = HN_OP_EVICT;
        default: begin
          lane_request[p].op  = HN_OP_READ_SHARED;
          lane_request[p].bad = 1'b1;
        end
      endcase
    end

    assign lane_valid[p] = cpu_rxreq_valid[p];

    assign response_valid[p]  = cpu_rxrsp_valid[p];
    assign response[p].ack    = (cpu_rxrsp[p].kind == CHI_COMP_ACK);
    assign response[p].commit = 1'b0;
    assign response[p].shared = cpu_rxrsp[p].shared;
    assign response[p].data   = cpu_rxrsp[p].data;
    assign response[p].id     = cpu_rxrsp[p].id;

    assign data_valid[p]        = cpu_rxdat_valid[p];
    assign data_header[p].snoop = (cpu_rxdat[p].kind == CHI_SNOOP_DATA);
    assign data_header[p].id    = cpu_rxdat[p].id;
    assign data_header[p].beat  = cpu_rxdat[p].beat;
    assign data_header[p].last  = cpu_rxdat[p].last;
    assign data_row[p]          = cpu_rxdat_data[p];
    assign data_mask[p]         = '1;
    assign data_poison[p]       = cpu_rxdat_poison[p];
  end

  always_comb begin
    lane_request[IO_READ_LANE].reserved  = io_rxreq_rd.reserved;
    lane_request[IO_READ_LANE].tag       = io_rxreq_rd.tag;
    lane_request[IO_READ_LANE].line_addr = io_rxreq_rd.line_addr;
    lane_request[IO_READ_LANE].bad       = 1'b0;
    case (io_rxreq_rd.opcode)
      FAB_RD_SNAPSHOT: lane_request[IO_READ_LANE].op = HN_OP_RD_SNAPSHOT;
      FAB_RD_NOSNOOP:  lane_request[IO_READ_LANE].op = HN_OP_RD_NOSNOOP;
      default: begin
        lane_request[IO_READ_LANE].op  = HN_OP_RD_NOSNOOP;
        lane_request[IO_READ_LANE].bad = 1'b1;
      end
    endcase

    lane_request[IO_WRITE_LANE].reserved  = io_rxreq_wr.reserved;
    lane_request[IO_WRITE_LANE].tag       = io_rxreq_wr.tag;
    lane_request[IO_WRITE_LANE].line_addr = io_rxreq_wr.line_addr;
    lane_request[IO_WRITE_LANE].bad       = (int'(io_rxreq_wr.tag) >= IO_WRITE_TAGS);
    case (io_rxreq_wr.opcode)
      FAB_WR_FULL:    lane_request[IO_WRITE_LANE].op = HN_OP_WR_FULL;
      FAB_WR_PARTIAL: lane_request[IO_WRITE_LANE].op = HN_OP_WR_PARTIAL;
      FAB_WR_NOSNOOP: lane_request[IO_WRITE_LANE].op = HN_OP_WR_NOSNOOP;
      default: begin
        lane_request[IO_WRITE_LANE].op  = HN_OP_WR_FULL;
        lane_request[IO_WRITE_LANE].bad = 1'b1;
      end
    endcase
  end

  assign lane_valid[IO_READ_LANE]  = io_rxreq_rd_valid & io_link_rst_n;
  assign lane_valid[IO_WRITE_LANE] = io_rxreq_wr_valid & io_link_rst_n;

  assign response_valid[IO]  = io_rxrsp_valid & io_link_rst_n;
  assign response[IO].ack    = 1'b1;
  assign response[IO].commit = io_rxrsp.commit;
  assign response[IO].shared = 1'b0;
  assign response[IO].data   = 1'b0;
  assign response[IO].id     = mkc_hn_id_t'(io_rxrsp.tag);

  assign data_valid[IO]        = io_rxdat_valid & io_link_rst_n;
  assign data_header[IO].snoop = 1'b0;
  assign data_header[IO].id    = mkc_hn_id_t'(io_rxdat.tag);
  assign data_header[IO].beat  = io_rxdat.beat;
  assign data_header[IO].last  = io_rxdat.last;
  assign data_row[IO]          = io_rxdat_data;
  assign data_mask[IO]         = io_rxdat_mask;
  assign data_poison[IO]       = io_rxdat_poison;

  always_comb begin
    unused_slice = ^{slice_id, io_rxreq_rd.slice, io_rxreq_rd.relaxed, io_rxreq_wr.slice,
                     io_rxreq_wr.relaxed, io_rxrsp.slice, io_rxdat.slice};
    for (int unsigned p = 0; p < NUM_CPU_PORTS; p++) begin
      unused_slice ^= ^{cpu_rxreq[p].slice, cpu_rxrsp[p].slice, cpu_rxdat[p].slice};
    end
  end

  // LINK RESET OF THE I/O PORT
  // The link is down from the cycle after the link reset begins until the port's credits go
  // out again. Acknowledges already queued are applied first, then the writes still waiting
  // for one are abandoned too, and credits go out again once no bridge transaction is left.
  typedef enum logic [1:0] {
    LINK_INIT  = 2'd0,
    LINK_UP    = 2'd1,
    LINK_DRAIN = 2'd2,
    LINK_ABORT = 2'd3
  } link_state_e;

  link_state_e          link_state_q;
  logic                 started_q;
  logic                 link_up;
  logic                 link_start;
  logic                 io_busy;
  logic [NUM_PORTS-1:0] response_empty;
  logic                 ack_io_q;

  assign link_up    = (link_state_q == LINK_UP);
  assign link_start = io_link_rst_n & (((link_state_q == LINK_INIT) & started_q) |
                                       ((link_state_q == LINK_ABORT) & tk_in_link_clean &
                                        ~io_busy));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_state_q <= LINK_INIT;
      started_q    <= 1'b0;
    end else begin
      if (pl_in_init_done_q) begin
        started_q <= 1'b1;
      end
      unique case (link_state_q)
        LINK_INIT: begin
          if (link_start) begin
            link_state_q <= LINK_UP;
          end
        end
        LINK_UP: begin
          if (!io_link_rst_n) begin
            link_state_q <= LINK_DRAIN;
          end
        end
        LINK_DRAIN: begin
          if (response_empty[IO] && !ack_io_q) begin
            link_state_q <= LINK_ABORT;
          end
        end
        LINK_ABORT: begin
          if (link_start) begin
            link_state_q <= LINK_UP;
          end
        end
      endcase
    end
  end

  assign in_tk_link_abort = (link_state_q == LINK_ABORT);
  assign in_all_link_down = ~link_up;

  // CREDITS
  logic [LANES-1:0]     lane_consume;
  logic [NUM_PORTS-1:0] response_consume;
  logic [NUM_PORTS-1:0] data_consume;
  logic [LANES-1:0]     lane_credit;
  logic [NUM_PORTS-1:0] response_credit;
  logic [NUM_PORTS-1:0] data_credit;
  logic                 cpu_start;
  logic                 io_enable;

  assign cpu_start = pl_in_init_done_q & ~started_q;
  assign io_enable = link_up & io_link_rst_n;

  for (genvar l = 0; l < LANES; l++) begin : g_lane_credit
    mkc_hn_ingress_credit #(
      .CREDITS(RX_REQ_CREDITS)
    ) u_credit (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   ((l >= NUM_CPU_PORTS) ? ~link_up : 1'b0),
      .start   ((l >= NUM_CPU_PORTS) ? (link_start & ~link_up) : cpu_start),
      .enable  ((l >= NUM_CPU_PORTS) ? io_enable : started_q),
      .consume (lane_consume[l]),
      .credit  (lane_credit[l])
    );
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_credit
    mkc_hn_ingress_credit #(
      .CREDITS(RX_RSP_CREDITS)
    ) u_response_credit (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   ((p == IO) ? ~link_up : 1'b0),
      .start   ((p == IO) ? (link_start & ~link_up) : cpu_start),
      .enable  ((p == IO) ? io_enable : started_q),
      .consume (response_consume[p]),
      .credit  (response_credit[p])
    );

    mkc_hn_ingress_credit #(
      .CREDITS(RX_DAT_CREDITS)
    ) u_data_credit (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   ((p == IO) ? ~link_up : 1'b0),
      .start   ((p == IO) ? (link_start & ~link_up) : cpu_start),
      .enable  ((p == IO) ? io_enable : started_q),
      .consume (data_consume[p]),
      .credit  (data_credit[p])
    );
  end

  assign cpu_rxreq_credit   = lane_credit[NUM_CPU_PORTS-1:0];
  assign cpu_rxrsp_credit   = response_credit[NUM_CPU_PORTS-1:0];
  assign cpu_rxdat_credit   = data_credit[NUM_CPU_PORTS-1:0];
  assign io_rxreq_rd_credit = lane_credit[IO_READ_LANE];
  assign io_rxreq_wr_credit = lane_credit[IO_WRITE_LANE];
  assign io_rxrsp_credit    = response_credit[IO];
  assign io_rxdat_credit    = data_credit[IO];

  // REQUESTS
  mkc_hn_in_status_t    status [NUM_TRACKERS];
  mkc_tag_t             response_tag [NUM_PORTS];
  logic [FLAT_W-1:0]    response_index [NUM_PORTS];
  mkc_tag_t             data_tag [NUM_PORTS];
  logic [FLAT_W-1:0]    data_index [NUM_PORTS];
  logic [LANES-1:0]     lane_error_request;
  mkc_hn_err_event_t    lane_error_record [LANES];

  mkc_hn_ingress_request #(
    .NUM_CPU_PORTS     (NUM_CPU_PORTS),
    .HOME_TRACKERS     (HOME_TRACKERS),
    .IO_WRITE_TRACKERS (IO_WRITE_TRACKERS),
    .EVICT_TRACKERS    (EVICT_TRACKERS)
  ) u_request (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .rx_valid                 (lane_valid),
    .rx                       (lane_request),
    .consume                  (lane_consume),
    .link_up                  (link_up),
    .tk_all_free              (tk_all_free),
    .tk_in_answered_q         (tk_in_answered_q),
    .tk_in_ack_expected_q     (tk_in_ack_expected_q),
    .tk_in_data_expected_q    (tk_in_data_expected_q),
    .status                   (status),
    .io_busy                  (io_busy),
    .response_tag             (response_tag),
    .response_index           (response_index),
    .data_tag                 (data_tag),
    .data_index               (data_index),
    .in_pl_request_q          (in_pl_request_q),
    .pl_in_ready_q            (pl_in_ready_q),
    .in_eg_retry_q            (in_eg_retry_q),
    .eg_in_retry_taken        (eg_in_retry_taken),
    .in_eg_credit_grant_q     (in_eg_credit_grant_q),
    .eg_in_credit_grant_taken (eg_in_credit_grant_taken),
    .error_request            (lane_error_request),
    .error_record             (lane_error_record)
  );

  // RESPONSES
  logic [NUM_PORTS-1:0] response_error_request;
  mkc_hn_err_event_t    response_error_record [NUM_PORTS];

  mkc_hn_ingress_response #(
    .NUM_CPU_PORTS     (NUM_CPU_PORTS),
    .HOME_TRACKERS     (HOME_TRACKERS),
    .IO_WRITE_TRACKERS (IO_WRITE_TRACKERS),
    .EVICT_TRACKERS    (EVICT_TRACKERS)
  ) u_response (
    .clk            (clk),
    .rst_n          (rst_n),
    .rx_valid       (response_valid),
    .rx             (response),
    .consume        (response_consume),
    .empty          (response_empty),
    .lookup_tag     (response_tag),
    .lookup_index   (response_index),
    .status         (status),
    .in_tk_ack      (in_tk_ack),
    .ack_io_q       (ack_io_q),
    .in_sn_response (in_sn_response),
    .error_request  (response_error_request),
    .error_record   (response_error_record)
  );

  // DATA
  logic [NUM_PORTS-1:0] data_flush;
  logic [NUM_PORTS-1:0] data_error_request;
  mkc_hn_err_event_t    data_error_record [NUM_PORTS];
  logic [NUM_PORTS-1:0] poison_request;
  mkc_hn_err_event_t    poison_record [NUM_PORTS];

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_data_flush
    assign data_flush[p] = (p == IO) ? ~link_up : 1'b0;
  end

  mkc_hn_ingress_data #(
    .DATA_WIDTH        (DATA_WIDTH),
    .NUM_CPU_PORTS     (NUM_CPU_PORTS),
    .HOME_TRACKERS     (HOME_TRACKERS),
    .IO_WRITE_TRACKERS (IO_WRITE_TRACKERS),
    .EVICT_TRACKERS    (EVICT_TRACKERS)
  ) u_data (
    .clk                (clk),
    .rst_n              (rst_n),
    .rx_valid           (data_valid),
    .rx                 (data_header),
    .rx_data            (data_row),
    .rx_mask            (data_mask),
    .rx_poison          (data_poison),
    .consume            (data_consume),
    .flush              (data_flush),
    .lookup_tag         (data_tag),
    .lookup_index       (data_index),
    .status             (status),
    .sn_in_expect_q     (sn_in_expect_q),
    .sn_in_drop_q       (sn_in_drop_q),
    .in_sn_dropped      (in_sn_dropped),
    .in_sn_dropped_id   (in_sn_dropped_id),
    .in_dt_write        (in_dt_write),
    .in_dt_write_data   (in_dt_write_data),
    .in_dt_write_mask   (in_dt_write_mask),
    .in_dt_write_poison (in_dt_write_poison),
    .dt_in_write_ready  (dt_in_write_ready),
    .poison_request     (poison_request),
    .poison_record      (poison_record),
    .error_request      (data_error_request),
    .error_record       (data_error_record)
  );

  // ERRORS
  // Every message is judged a fixed number of cycles after it is at the port, and its event
  // goes out in the next cycle. Only the record of the first channel goes on, the registers
  // count the rest as lost at the holding register. Poisoned lines are sent the same way.
  logic [ERR_SOURCES-1:0] error_request;
  mkc_hn_err_event_t      error_record [ERR_SOURCES];
  mkc_hn_err_event_t      error_first;
  mkc_hn_err_event_t      error_q;
  logic [ERR_SOURCES-1:0] unexpected_q;
  mkc_hn_err_event_t      poison_first;
  mkc_hn_err_event_t      poison_q;
  logic [NUM_PORTS-1:0]   poisoned_q;

  assign error_request = {data_error_request, response_error_request, lane_error_request};

  for (genvar l = 0; l < LANES; l++) begin : g_lane_error
    assign error_record[l] = lane_error_record[l];
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_error
    assign error_record[LANES+p]           = response_error_record[p];
    assign error_record[LANES+NUM_PORTS+p] = data_error_record[p];
  end

  always_comb begin
    error_first = '0;
    for (int s = ERR_SOURCES - 1; s >= 0; s--) begin
      if (error_request[s]) begin
        error_first = error_record[s];
      end
    end
    poison_first = '0;
    for (int p = NUM_PORTS - 1; p >= 0; p--) begin
      if (poison_request[p]) begin
        poison_first = poison_record[p];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_q      <= '0;
      unexpected_q <= '0;
      poison_q     <= '0;
      poisoned_q   <= '0;
    end else begin
      error_q        <= error_first;
      error_q.valid  <= |error_request;
      unexpected_q   <= error_request;
      poison_q       <= poison_first;
      poison_q.valid <= |poison_request;
      poisoned_q     <= poison_request;
    end
  end

  assign in_rg_err[0]       = error_q;
  assign in_rg_err[1]       = poison_q;
  assign in_rg_unexpected_q = unexpected_q;
  assign in_rg_poisoned_q   = poisoned_q;

endmodule
