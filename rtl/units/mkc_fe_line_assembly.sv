// Merges the W beats of each line op by strobe and hands finished rows to the write buffer.
module mkc_fe_line_assembly
  import mkc_fabric_pkg::*;
  import mkc_pkg::*;
  import mkc_fe_pkg::*;
#(
  parameter int unsigned DATA_WIDTH = 512,
  localparam int unsigned STRB_W    = DATA_WIDTH / 8,
  localparam int unsigned POISON_W  = DATA_WIDTH / 64
) (
  input  logic                  clk,
  input  logic                  rst_n,

  // W BEATS
  input  logic                  beat_valid,
  output logic                  beat_ready,
  input  logic [DATA_WIDTH-1:0] beat_data,
  input  logic [STRB_W-1:0]     beat_strb,
  input  logic [POISON_W-1:0]   beat_poison,

  // W LINE QUEUE HEAD
  input  logic                  wop_valid,
  input  mkc_fe_wop_t           wop,
  output logic                  wop_pop,

  // ROW WRITE, THE CYCLE AFTER THE ROW IS COMPLETE
  output logic                  row_write,
  output mkc_idx_t              row_tag,
  output logic                  row_index,
  output logic [DATA_WIDTH-1:0] row_data,

  // LINE WRITE, WITH THE LAST ROW OF THE OP
  output logic                  line_write,
  output logic [LINE_BYTES-1:0] line_mask,
  output logic [CHUNKS-1:0]     line_poison,
  output mkc_stream_t           line_stream,

  output mkc_wline_t            fe_wt_wline,
  output mkc_err_event_t        poison_event
);

  localparam int unsigned ROWS = LINE_BYTES / STRB_W;

  // W0: beat position inside the op
  logic                  first_q;    // next beat opens the head op
  logic [BEAT_CNT_W-1:0] beat_q;     // beats of the head op already taken
  logic                  beat_take;
  logic [BEAT_CNT_W-1:0] beat_index;
  logic                  last_beat;
  logic                  row_end;
  logic                  row;

  // W0: merge registers
  logic [DATA_WIDTH-1:0] row_data_q;
  logic [LINE_BYTES-1:0] line_mask_q;
  logic [CHUNKS-1:0]     line_poison_q;
  logic [LINE_BYTES-1:0] line_mask_d;
  logic [CHUNKS-1:0]     line_poison_d;
  logic [POISON_W-1:0]   chunk_poison;

  // W1: the row closed by the previous beat
  logic                  closed_q;
  logic                  closed_end_q;
  logic                  closed_row_q;
  logic                  closed_has_tag_q;
  mkc_idx_t              closed_tag_q;
  mkc_idx_t              closed_burst_q;
  mkc_stream_t           closed_stream_q;
  logic                  closed_wlast_q;
  logic [STRB_W-1:0]     closed_row_mask;

  // BEAT POSITION
  // W data waits until the splitter has queued its line op.
  assign beat_ready = wop_valid;
  assign beat_take  = beat_valid & wop_valid;
  assign beat_index = first_q ? '0 : beat_q;
  assign last_beat  = (beat_index + 1'b1) == wop.beats;
  assign row_end    = last_beat | ((beat_index + 1'b1) == wop.beats_first);
  assign row        = (beat_index < wop.beats_first) ? wop.first_row : ~wop.first_row;
  assign wop_pop    = beat_take & last_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q <= 1'b1;
    end else if (beat_take) begin
      first_q <= last_beat;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_take) begin
      beat_q <= beat_index + 1'b1;
    end
  end

  // MERGE
  // Each byte register loads only when its strobe is set, so later beats win.
  for (genvar i = 0; i < STRB_W; i++) begin : g_byte
    always_ff @(posedge clk) begin
      if (beat_take & beat_strb[i]) begin
        row_data_q[8*i+:8] <= beat_data[8*i+:8];
      end
    end
  end

  for (genvar k = 0; k < POISON_W; k++) begin : g_chunk
    assign chunk_poison[k] = beat_poison[k] & (|beat_strb[8*k+:8]);
  end

  if (ROWS == 1) begin : g_one_row
    assign line_mask_d   = (first_q ? '0 : line_mask_q) | beat_strb;
    assign line_poison_d = (first_q ? '0 : line_poison_q) | chunk_poison;
  end else begin : g_two_rows
    assign line_mask_d   = (first_q ? '0 : line_mask_q)
                         | (row ? {beat_strb, {STRB_W{1'b0}}} : {{STRB_W{1'b0}}, beat_strb});
    assign line_poison_d = (first_q ? '0 : line_poison_q)
                         | (row ? {chunk_poison, {POISON_W{1'b0}}} : {{POISON_W{1'b0}}, chunk_poison});
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_mask_q   <= '0;
      line_poison_q <= '0;
    end else if (beat_take) begin
      line_mask_q   <= line_mask_d;
      line_poison_q <= line_poison_d;
    end
  end

  // CLOSED ROW
  // The row and line registers stay valid through the write cycle, because a
  // beat taken in that cycle changes them only at its end.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closed_q     <= 1'b0;
      closed_end_q <= 1'b0;
    end else begin
      closed_q     <= beat_take & row_end;
      closed_end_q <= beat_take & last_beat;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_take & row_end) begin
      closed_row_q     <= row;
      closed_has_tag_q <= wop.has_tag;
      closed_tag_q     <= wop.tag;
      closed_burst_q   <= wop.burst;
      closed_stream_q  <= wop.stream;
      closed_wlast_q   <= wop.last & last_beat;
    end
  end

  if (ROWS == 1) begin : g_one_mask
    assign closed_row_mask = line_mask_q;
  end else begin : g_two_masks
    assign closed_row_mask = closed_row_q ? line_mask_q[STRB_W+:STRB_W] : line_mask_q[0+:STRB_W];
  end

  // A row without a strobed byte is left out, since its mask bits read zero.
  assign row_write   = closed_q & closed_has_tag_q & (|closed_row_mask);
  assign row_tag     = closed_tag_q;
  assign row_index   = closed_row_q;
  assign row_data    = row_data_q;

  assign line_write  = closed_end_q & closed_has_tag_q;
  assign line_mask   = line_mask_q;
  assign line_poison = line_poison_q;
  assign line_stream = closed_stream_q;

  always_comb begin
    fe_wt_wline         = '0;
    fe_wt_wline.valid   = closed_end_q;
    fe_wt_wline.has_tag = closed_has_tag_q;
    fe_wt_wline.tag     = closed_tag_q;
    fe_wt_wline.burst   = closed_burst_q;
    fe_wt_wline.full    = &line_mask_q;
    fe_wt_wline.wlast   = closed_wlast_q;

    poison_event           = '0;
    poison_event.valid     = line_write & (|line_poison_q);
    poison_event.kind      = EVT_DEV_POISON;
    poison_event.stream    = closed_stream_q;
    poison_event.tag_valid = 1'b1;
    poison_event.tag       = closed_tag_q;
  end

endmodule
