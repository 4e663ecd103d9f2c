// R beat sequencing from picked lines through the read buffer to the AXI R channel.
module mkc_rt_return
  import mkc_fabric_pkg::*;
  import mkc_pkg::*;
#(
  parameter int unsigned DATA_WIDTH      = 512,
  parameter int unsigned NUM_RD_TRACKERS = 96,
  localparam int unsigned POISON_W       = DATA_WIDTH / 64,
  localparam int unsigned ROWS           = LINE_BITS / DATA_WIDTH,
  localparam int unsigned TAG_SEL_W      = $clog2(NUM_RD_TRACKERS),
  localparam int unsigned ROW_ADDR_W     = $clog2(NUM_RD_TRACKERS * ROWS),
  localparam int unsigned BURST_BEATS_W  = LEN_W + 1
) (
  input  logic                       clk,
  input  logic                       rst_n,

  // AXI READ DATA
  output logic                       axi_rvalid,
  input  logic                       axi_rready,
  output logic [ID_W-1:0]            axi_rid,
  output logic [DATA_WIDTH-1:0]      axi_rdata,
  output logic [1:0]                 axi_rresp,
  output logic                       axi_rlast,
  output logic [POISON_W-1:0]        axi_ruser,

  // LINE BEATS
  input  mkc_rd_alloc_t              fe_all_rd_alloc,

  // PICKED LINES
  output logic                       rp_bt_line_ready,
  input  logic                       bt_rp_line_valid,
  input  logic                       bt_rp_line_has_tag,
  input  mkc_idx_t                   bt_rp_line_tag,
  input  logic [BURST_BEATS_W-1:0]   bt_rp_line_beats,
  input  logic                       bt_rp_line_end,
  input  mkc_axi_id_t                bt_rp_line_id,
  input  mkc_stream_t                bt_rp_line_stream,
  input  mkc_idx_t                   bt_rp_line_burst,
  output mkc_idx_event_t             rp_bt_burst_retire,

  // LINE STATUS
  input  logic [NUM_RD_TRACKERS-1:0] tt_rp_timed_out,
  input  logic [ROWS-1:0]            tt_rp_row_error   [NUM_RD_TRACKERS],
  input  logic [POISON_W-1:0]        tt_rp_row_poison  [NUM_RD_TRACKERS][ROWS],
  output mkc_idx_event_t             rp_tt_read_done,

  // READ BUFFER
  output logic                       rp_rb_read,
  output logic [ROW_ADDR_W-1:0]      rp_rb_read_row,
  input  logic [DATA_WIDTH-1:0]      rb_rp_data_s2,
  input  logic [POISON_W-1:0]        rb_rp_single_s2,
  input  logic [POISON_W-1:0]        rb_rp_double_s2,

  output mkc_idx_event_t             rp_cu_row_check,  // row read under check, two cycles ahead
  output mkc_err_event_t             rp_cu_ecc_err
);

  localparam int unsigned NRD = NUM_RD_TRACKERS;
  localparam int unsigned LINE_DEPTH = 2;
  // Four entries cover the three cycles from a buffer read to the FIFO output, which
  // lets rready held high take a beat every cycle.
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_CREDIT_W = $clog2(OUT_DEPTH + 1);

  typedef struct packed {
    logic                     has_tag;
    mkc_idx_t                 tag;
    logic [BURST_BEATS_W-1:0] beats;
    logic                     burst_end;
    mkc_axi_id_t              id;
    mkc_stream_t              stream;
    mkc_idx_t                 burst;
  } line_op_t;

  typedef struct packed {
    logic                has_data;    // tagged and not timed out
    logic                row_error;   // fabric status error on this row
    logic [POISON_W-1:0] poison;
    logic                last;
    mkc_axi_id_t         id;
    mkc_stream_t         stream;
    mkc_idx_t            tag;
    mkc_idx_t            burst;
  } beat_ctrl_t;

  typedef struct packed {
    mkc_axi_id_t           id;
    logic [DATA_WIDTH-1:0] data;
    logic [1:0]            resp;
    logic                  last;
    logic [POISON_W-1:0]   user;
    mkc_idx_t              burst;
  } r_beat_t;

  // BEATS PER LINE
  logic [BEAT_CNT_W-1:0] beats_first_q  [NRD];
  logic [BEAT_CNT_W-1:0] beats_second_q [NRD];
  logic [NRD-1:0]        first_row_q;

  always_ff @(posedge clk) begin
    if (fe_all_rd_alloc.valid && fe_all_rd_alloc.has_tag) begin
      beats_first_q[TAG_SEL_W'(fe_all_rd_alloc.tag)]  <= fe_all_rd_alloc.beats_first;
      beats_second_q[TAG_SEL_W'(fe_all_rd_alloc.tag)] <= fe_all_rd_alloc.beats_second;
      first_row_q[TAG_SEL_W'(fe_all_rd_alloc.tag)]    <= fe_all_rd_alloc.first_row;
    end
  end

  // LINE QUEUE
  line_op_t                      line_in;
  line_op_t                      line_head;
  logic                          line_valid;
  logic                          line_pop;
  logic [$clog2(LINE_DEPTH+1)-1:0] line_level;

  always_comb begin
    line_in.has_tag   = bt_rp_line_has_tag;
    line_in.tag       = bt_rp_line_tag;
    line_in.beats     = bt_rp_line_beats;
    line_in.burst_end = bt_rp_line_end;
    line_in.id        = bt_rp_line_id;
    line_in.stream    = bt_rp_line_stream;
    line_in.burst     = bt_rp_line_burst;
  end

  mkc_fifo #(
    .WIDTH ($bits(line_op_t)),
    .DEPTH (LINE_DEPTH)
  ) u_line_queue (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (bt_rp_line_valid),
    .in_ready  (rp_bt_line_ready),
    .in_data   (line_in),
    .out_valid (line_valid),
    .out_ready (line_pop),
    .out_data  (line_head),
    .level     (line_level)
  );

  // BEAT SEQUENCE
  // A beat is issued only against a free output FIFO entry, so nothing behind the
  // buffer read ever stalls.
  logic [OUT_CREDIT_W-1:0]  credit_q;
  logic [BURST_BEATS_W-1:0] beat_q;
  logic [TAG_SEL_W-1:0]     line_sel;
  logic [BURST_BEATS_W-1:0] first_beats;
  logic [BURST_BEATS_W-1:0] line_beats;
  logic                     beat_row;
  logic                     beat_last;
  logic                     emit;
  logic                     r_pop;
  beat_ctrl_t               beat_e;

  assign line_sel    = TAG_SEL_W'(line_head.tag);
  assign first_beats = line_head.has_tag ? BURST_BEATS_W'(beats_first_q[line_sel])
                                         : line_head.beats;
  assign line_beats  = line_head.has_tag ? BURST_BEATS_W'(beats_first_q[line_sel])
                                           + BURST_BEATS_W'(beats_second_q[line_sel])
                                         : line_head.beats;
  assign beat_row    = (ROWS > 1) & line_head.has_tag
                     & (first_row_q[line_sel] ^ (beat_q >= first_beats));
  assign beat_last   = (beat_q + 1'b1 == line_beats);
  assign emit        = line_valid & (credit_q != '0);
  assign line_pop    = emit & beat_last;

  always_comb begin
    beat_e.has_data  = line_head.has_tag & ~tt_rp_timed_out[line_sel];
    beat_e.row_error = tt_rp_row_error[line_sel][beat_row];
    beat_e.poison    = tt_rp_row_poison[line_sel][beat_row];
    beat_e.last      = beat_last & line_head.burst_end;
    beat_e.id        = line_head.id;
    beat_e.stream    = line_head.stream;
    beat_e.tag       = line_head.tag;
    beat_e.burst     = line_head.burst;
  end

  assign rp_rb_read     = emit & beat_e.has_data;
  assign rp_rb_read_row = (ROWS > 1) ? ROW_ADDR_W'({line_head.tag, beat_row})
                                     : ROW_ADDR_W'(line_head.tag);

  // The slot is released once its last row has been read out.
  assign rp_tt_read_done.valid = emit & beat_last & line_head.has_tag;
  assign rp_tt_read_done.tag   = line_head.tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q   <= '0;
      credit_q <= OUT_CREDIT_W'(OUT_DEPTH);
    end else begin
      if (emit) begin
        beat_q <= beat_last ? '0 : beat_q + 1'b1;
      end
      if (emit != r_pop) begin
        credit_q <= emit ? credit_q - 1'b1 : credit_q + 1'b1;
      end
    end
  end

  // BUFFER READ PIPELINE
  logic       valid_s1;
  logic       valid_s2;
  beat_ctrl_t beat_s1;
  beat_ctrl_t beat_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
    end else begin
      valid_s1 <= emit;
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      beat_s1 <= beat_e;
    end
    if (valid_s1) begin
      beat_s2 <= beat_s1;
    end
  end

  // RESPONSE
  // Beats without data and beats with a fabric error carry all poison bits.
  r_beat_t r_in;
  r_beat_t r_out;
  logic    double_s2;
  logic    single_s2;
  logic    r_push_ready;
  logic [OUT_CREDIT_W-1:0] r_level;

  assign double_s2 = beat_s2.has_data & (rb_rp_double_s2 != '0);
  assign single_s2 = beat_s2.has_data & (rb_rp_single_s2 != '0);

  always_comb begin
    r_in.id    = beat_s2.id;
    r_in.data  = beat_s2.has_data ? rb_rp_data_s2 : '0;
    r_in.resp  = (~beat_s2.has_data | beat_s2.row_error | (beat_s2.poison != '0) | double_s2)
               ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
    r_in.last  = beat_s2.last;
    r_in.user  = (~beat_s2.has_data | beat_s2.row_error) ? '1
               : beat_s2.poison | rb_rp_double_s2;
    r_in.burst = beat_s2.burst;
  end

  mkc_fifo #(
    .WIDTH ($bits(r_beat_t)),
    .DEPTH (OUT_DEPTH)
  ) u_r_queue (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (valid_s2),
    .in_ready  (r_push_ready),
    .in_data   (r_in),
    .out_valid (axi_rvalid),
    .out_ready (axi_rready),
    .out_data  (r_out),
    .level     (r_level)
  );

  assign r_pop     = axi_rvalid & axi_rready;
  assign axi_rid   = r_out.id;
  assign axi_rdata = r_out.data;
  assign axi_rresp = r_out.resp;
  assign axi_rlast = r_out.last;
  assign axi_ruser = r_out.user;

  assign rp_bt_burst_retire.valid = r_pop & r_out.last;
  assign rp_bt_burst_retire.tag   = r_out.burst;

  // BUFFER ERROR LOG
  // Every beat that reads the buffer is checked, so narrow beats of one row each log the
  // row's error. The row is announced from s1, while its tag still holds the line, so
  // containment can take the line address before a last-beat tag is reused.
  assign rp_cu_row_check.valid = valid_s1 & beat_s1.has_data;
  assign rp_cu_row_check.tag   = beat_s1.tag;

  mkc_err_event_t ecc_err_d;

  always_comb begin
    ecc_err_d.valid     = valid_s2 & (double_s2 | single_s2);
    ecc_err_d.kind      = double_s2 ? ERR_RBUF_DED : EVT_RBUF_SEC;
    ecc_err_d.stream    = beat_s2.stream;
    ecc_err_d.tag_valid = 1'b1;
    ecc_err_d.is_read   = 1'b1;
    ecc_err_d.tag       = beat_s2.tag;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rp_cu_ecc_err <= '0;
    end else if (ecc_err_d.valid || rp_cu_ecc_err.valid) begin
      rp_cu_ecc_err <= ecc_err_d;
    end
  end

  logic unused_status;
  assign unused_status = ^{line_level, r_level, r_push_ready, fe_all_rd_alloc.line_addr,
                           fe_all_rd_alloc.stream, fe_all_rd_alloc.nosnoop,
                           fe_all_rd_alloc.burst, fe_all_rd_alloc.last};

endmodule
