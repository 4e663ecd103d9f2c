// Burst and line op records passed between the front end submodules.
package mkc_fe_pkg;
  import mkc_fabric_pkg::*;
  import mkc_pkg::*;

  localparam int unsigned SIZE_W = 3;
  localparam int unsigned BURST_BEAT_W = LEN_W + 1;  // beats of a burst, up to 256
  localparam int unsigned WRAP_LINES_W = 4;  // a wrap region spans up to 16 lines

  // AXI address channel in the skid buffer, with the stream checks of its handshake cycle
  typedef struct packed {
    mkc_axi_id_t         id;
    logic [ADDR_W-1:0]   addr;
    logic [LEN_W-1:0]    len;
    logic [SIZE_W-1:0]   size;
    logic [1:0]          burst;
    logic [AXUSER_W-1:0] user;
    logic                err;     // stream out of range or not NORMAL
    logic                b_late;  // B mode of the stream, writes only
  } mkc_fe_axi_addr_t;

  // accepted burst, ready for the splitter
  typedef struct packed {
    mkc_line_addr_t          line;
    logic [OFFSET_W-1:0]     offset;        // first beat, may be unaligned
    logic [OFFSET_W-1:0]     later_offset;  // start of every later op inside its line
    logic [SIZE_W-1:0]       size;          // never wider than the bus
    logic                    fixed;
    logic                    wrap;
    logic [WRAP_LINES_W-1:0] line_wrap;     // line bits that step inside the wrap region
    logic [BURST_BEAT_W-1:0] beats;
    logic [BEAT_CNT_W-1:0]   first_beats;   // beats of the first op unless fixed
    logic [BEAT_CNT_W-1:0]   first_row_beats;  // beats of the first op inside its first row
    mkc_idx_t                burst;
    mkc_stream_t             stream;
    logic                    relaxed;
    logic                    nosnoop;
    logic                    err;
  } mkc_fe_burst_t;

  // line op between the splitter and its issue stage
  typedef struct packed {
    mkc_line_addr_t        line;
    logic [BEAT_CNT_W-1:0] beats;
    logic                  first_row;
    logic [BEAT_CNT_W-1:0] beats_first;
    logic [BEAT_CNT_W-1:0] beats_second;
    logic                  last;
    mkc_idx_t              burst;
    mkc_stream_t           stream;
    logic                  relaxed;
    logic                  nosnoop;
    logic                  err;
  } mkc_fe_op_t;

  // W line queue entry
  typedef struct packed {
    logic                  has_tag;
    mkc_idx_t              tag;
    mkc_idx_t              burst;
    mkc_stream_t           stream;
    logic                  first_row;
    logic [BEAT_CNT_W-1:0] beats_first;
    logic [BEAT_CNT_W-1:0] beats;
    logic                  last;
  } mkc_fe_wop_t;

  // BURST DECODE
  // Reserved burst types, WRAP lengths other than 2, 4, 8 or 16 and FIXED
  // bursts over 16 beats are split as INCR so that the W beat count still
  // follows AxLEN.
  function automatic mkc_fe_burst_t mkc_fe_decode(
      logic [ADDR_W-1:0] addr, logic [LEN_W-1:0] len, logic [SIZE_W-1:0] axi_size,
      logic [1:0] burst_type, logic [AXUSER_W-1:0] user, logic [SIZE_W-1:0] lane_bits,
      mkc_idx_t burst_index, logic err);
    mkc_fe_burst_t       result;
    logic [SIZE_W-1:0]   size;
    logic [2:0]          wrap_bits;
    logic [3:0]          region_bits;
    logic [OFFSET_W-1:0] aligned;
    logic [OFFSET_W-1:0] region_low;
    logic [OFFSET_W:0]   region_bytes;
    logic [OFFSET_W:0]   row_bytes;
    logic [OFFSET_W-1:0] row_low;

    size = (axi_size > lane_bits) ? lane_bits : axi_size;
    case (len)
      8'd1:    wrap_bits = 3'd1;
      8'd3:    wrap_bits = 3'd2;
      8'd7:    wrap_bits = 3'd3;
      8'd15:   wrap_bits = 3'd4;
      default: wrap_bits = 3'd0;
    endcase
    region_bits = 4'(size) + 4'(wrap_bits);
    aligned     = addr[OFFSET_W-1:0] & ({OFFSET_W{1'b1}} << size);

    result.line    = addr[ADDR_W-1:OFFSET_W];
    result.offset  = addr[OFFSET_W-1:0];
    result.size    = size;
    result.fixed   = (burst_type == AXI_BURST_FIXED) && (len < 8'd16);
    result.wrap    = (burst_type == AXI_BURST_WRAP) && (wrap_bits != 3'd0);
    result.beats   = BURST_BEAT_W'(len) + 1'b1;
    result.burst   = burst_index;
    result.stream  = user[AXUSER_STREAM_LSB+:STREAM_W];
    result.relaxed = user[AXUSER_RO_BIT];
    result.nosnoop = user[AXUSER_NS_BIT];
    result.err     = err;

    row_bytes              = (OFFSET_W + 1)'(1) << lane_bits;
    row_low                = ~({OFFSET_W{1'b1}} << lane_bits);
    result.first_row_beats = BEAT_CNT_W'((row_bytes - (OFFSET_W + 1)'(aligned & row_low)) >> size);

    // A wrap region inside one line ends the first op at the region end and
    // starts the second op at the region base of the same line.
    if (result.wrap && (region_bits < 4'(OFFSET_W))) begin
      region_low          = ~({OFFSET_W{1'b1}} << region_bits);
      region_bytes        = (OFFSET_W + 1)'(1) << region_bits;
      result.first_beats  = BEAT_CNT_W'((region_bytes - (OFFSET_W + 1)'(aligned & region_low)) >> size);
      result.later_offset = aligned & ~region_low;
      result.line_wrap    = '0;
    end else begin
      result.first_beats  = BEAT_CNT_W'(((OFFSET_W + 1)'(LINE_BYTES) - (OFFSET_W + 1)'(aligned)) >> size);
      result.later_offset = '0;
      result.line_wrap    = result.wrap ? ~({WRAP_LINES_W{1'b1}} << (region_bits - 4'(OFFSET_W))) : '0;
    end
    return result;
  endfunction

endpackage
