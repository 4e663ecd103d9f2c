// Home data buffer: SECDED line store with byte masks and poison, one row write and one read.
module mkc_hn_data
  import mkc_fabric_pkg::*;
  import mkc_home_pkg::*;
#(
  parameter int unsigned DATA_WIDTH        = 512,
  parameter int unsigned HOME_TRACKERS     = 64,
  parameter int unsigned IO_WRITE_TRACKERS = 64,
  parameter int unsigned EVICT_TRACKERS    = 4,
  localparam int unsigned STRB_W           = DATA_WIDTH / 8,
  localparam int unsigned POISON_W         = DATA_WIDTH / 64
) (
  input  logic                  clk,
  input  logic                  rst_n,

  // INGRESS WRITES
  input  mkc_hn_dbuf_write_t    in_dt_write,
  input  logic [DATA_WIDTH-1:0] in_dt_write_data,
  input  logic [STRB_W-1:0]     in_dt_write_mask,
  input  logic [POISON_W-1:0]   in_dt_write_poison,
  output logic                  dt_in_write_ready,  // low while a memory R beat takes the port

  // MEMORY R WRITES
  input  mkc_hn_mem_beat_t      mem_all_r_q,        // always written, never waits
  input  logic [DATA_WIDTH-1:0] mem_all_r_data_q,
  input  logic [POISON_W-1:0]   mem_all_r_poison_q,

  // WRITE EVENTS
  output mkc_hn_dbuf_written_t  dt_all_written,     // in the cycle of the write

  // EGRESS READS
  input  mkc_hn_dbuf_read_t     eg_dt_read,
  output logic                  dt_eg_read_ready,
  output mkc_hn_dbuf_response_t dt_eg_response_q,
  output logic [DATA_WIDTH-1:0] dt_eg_data_q,
  output logic [POISON_W-1:0]   dt_eg_poison_q,

  // MEMORY READS
  input  mkc_hn_dbuf_read_t     mem_dt_read,
  output logic                  dt_mem_read_ready,
  output mkc_hn_dbuf_response_t dt_mem_response_q,
  output logic [DATA_WIDTH-1:0] dt_mem_data_q,
  output logic [STRB_W-1:0]     dt_mem_mask_q,
  output logic [POISON_W-1:0]   dt_mem_poison_q,

  // ERRORS
  output mkc_hn_err_event_t     dt_rg_err [DT_ERR_PORTS]
);

  localparam int unsigned ROWS = LINE_BITS / DATA_WIDTH;
  localparam int unsigned LINES = HOME_TRACKERS + 2 * IO_WRITE_TRACKERS + EVICT_TRACKERS;
  localparam int unsigned DEPTH = LINES * ROWS;
  localparam int unsigned LINE_W = $clog2(LINES);
  localparam int unsigned ROW_W = $clog2(DEPTH);
  localparam int unsigned CHUNK_W = 64;
  localparam int unsigned CHUNK_BYTES = CHUNK_W / 8;
  localparam int unsigned ERR_SEC = 0;
  localparam int unsigned ERR_DED = 1;

  // The mask has a code word of its own, and poison is stored twice and ORed on read, so a
  // flipped poison bit can add poison but never remove it.
  typedef struct packed {
    logic [POISON_W-1:0]         poison_copy;
    logic [POISON_W-1:0]         poison;
    logic [CHECK_W-1:0]          mask_check;
    logic [STRB_W-1:0]           mask;
    logic [POISON_W*CHECK_W-1:0] check;
    logic [DATA_WIDTH-1:0]       data;
  } mkc_hn_dbuf_row_t;

  // read slot in the RAM cycle and the decode cycle
  typedef struct packed {
    logic            valid;
    logic            to_memory;
    mkc_hn_tracker_t id;
    logic            beat;
    logic            merge;
    logic            old_row;    // second slot of a merge
  } mkc_hn_dbuf_slot_t;

  // ROW ADDRESS
  // Home lines, then bridge write new lines, old lines and eviction lines.
  function automatic logic [ROW_W-1:0] row_address(mkc_hn_tracker_t id, mkc_hn_dbuf_line_e line,
                                                   logic beat);
    logic [LINE_W-1:0] line_index;
    case (id.kind)
      HN_KIND_HOME: line_index = LINE_W'(id.index);
      HN_KIND_IO_WRITE: begin
        line_index = LINE_W'(HOME_TRACKERS) + LINE_W'(id.index);
        if (line == DBUF_OLD) begin
          line_index = line_index + LINE_W'(IO_WRITE_TRACKERS);
        end
      end
      default: line_index = LINE_W'(HOME_TRACKERS + 2 * IO_WRITE_TRACKERS) + LINE_W'(id.index);
    endcase
    if (ROWS == 1) begin
      return ROW_W'(line_index);
    end
    return ROW_W'({line_index, beat});
  endfunction

  function automatic mkc_hn_err_event_t buffer_event(mkc_hn_err_type_e kind, mkc_hn_tracker_t id);
    mkc_hn_err_event_t record;
    record              = '0;
    record.valid        = 1'b1;
    record.kind         = kind;
    record.from_tracker = 1'b1;
    record.port         = NO_PORT;
    record.id_valid     = 1'b1;
    record.id           = id;
    return record;
  endfunction

  // WRITE SELECT
  logic                  memory_write;
  logic                  ingress_write;
  logic                  write_enable;
  mkc_hn_tracker_t       write_id;
  mkc_hn_dbuf_line_e     write_line;
  logic                  write_beat;
  logic [DATA_WIDTH-1:0] write_data;
  logic [STRB_W-1:0]     write_mask;
  logic [POISON_W-1:0]   write_poison;
  mkc_hn_dbuf_row_t      write_row;

  assign memory_write      = mem_all_r_q.valid;
  assign ingress_write     = in_dt_write.valid & ~memory_write;
  assign write_enable      = memory_write | ingress_write;
  assign dt_in_write_ready = ~memory_write;

  always_comb begin
    if (memory_write) begin
      write_id     = mem_all_r_q.id;
      write_line   = DBUF_OWN;
      write_beat   = mem_all_r_q.beat;
      write_data   = mem_all_r_data_q;
      write_mask   = '1;
      write_poison = mem_all_r_poison_q;
    end else begin
      write_id     = in_dt_write.id;
      write_line   = in_dt_write.line;
      write_beat   = in_dt_write.beat;
      write_data   = in_dt_write_data;
      write_mask   = in_dt_write_mask;
      write_poison = in_dt_write_poison;
    end
  end

  // WRITE EVENT
  always_comb begin
    dt_all_written        = '0;
    dt_all_written.valid  = write_enable;
    dt_all_written.id     = write_id;
    dt_all_written.line   = write_line;
    dt_all_written.poison = |write_poison;
    if (memory_write) begin
      dt_all_written.last   = mem_all_r_q.last;
      dt_all_written.source = DATA_SRC_MEMORY;
    end else begin
      dt_all_written.last   = in_dt_write.last;
      dt_all_written.source = in_dt_write.source;
    end
  end

  // ENCODE
  for (genvar k = 0; k < POISON_W; k++) begin : g_encode
    mkc_secded_enc u_encode (
      .data_i  (write_data[k*CHUNK_W+:CHUNK_W]),
      .check_o (write_row.check[k*CHECK_W+:CHECK_W])
    );
  end

  mkc_secded_enc u_mask_encode (
    .data_i  (CHUNK_W'(write_mask)),
    .check_o (write_row.mask_check)
  );

  assign write_row.data        = write_data;
  assign write_row.mask        = write_mask;
  assign write_row.poison      = write_poison;
  assign write_row.poison_copy = write_poison;

  // READ PICK
  // A merge holds the read port for a second cycle, in which it reads the old row.
  mkc_hn_dbuf_slot_t slot_s0;
  mkc_hn_dbuf_slot_t slot_s1_q;
  logic              merge_second;
  logic              prefer_egress_q;
  logic              egress_take;
  logic              memory_take;
  logic [ROW_W-1:0]  read_address;

  assign merge_second      = slot_s1_q.valid & slot_s1_q.merge & ~slot_s1_q.old_row;
  assign dt_eg_read_ready  = ~merge_second & (~mem_dt_read.valid | prefer_egress_q);
  assign dt_mem_read_ready = ~merge_second & (~eg_dt_read.valid | ~prefer_egress_q);
  assign egress_take       = eg_dt_read.valid & dt_eg_read_ready;
  assign memory_take       = mem_dt_read.valid & dt_mem_read_ready;

  always_comb begin
    slot_s0 = '0;
    if (merge_second) begin
      slot_s0         = slot_s1_q;
      slot_s0.old_row = 1'b1;
    end else if (egress_take) begin
      slot_s0.valid = 1'b1;
      slot_s0.id    = eg_dt_read.id;
      slot_s0.beat  = eg_dt_read.beat;
      slot_s0.merge = eg_dt_read.merge;
    end else if (memory_take) begin
      slot_s0.valid     = 1'b1;
      slot_s0.to_memory = 1'b1;
      slot_s0.id        = mem_dt_read.id;
      slot_s0.beat      = mem_dt_read.beat;
      slot_s0.merge     = mem_dt_read.merge;
    end
  end

  // A merge reads the new row first, so that its mask is known when the old row is checked.
  always_comb begin
    if (merge_second) begin
      read_address = row_address(slot_s1_q.id, DBUF_OLD, slot_s1_q.beat);
    end else if (egress_take) begin
      read_address = row_address(eg_dt_read.id, eg_dt_read.merge ? DBUF_OWN : eg_dt_read.line,
                                 eg_dt_read.beat);
    end else begin
      read_address = row_address(mem_dt_read.id, mem_dt_read.merge ? DBUF_OWN : mem_dt_read.line,
                                 mem_dt_read.beat);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefer_egress_q <= 1'b0;
      slot_s1_q       <= '0;
    end else begin
      if (egress_take || memory_take) begin
        prefer_egress_q <= memory_take;
      end
      slot_s1_q <= slot_s0;
    end
  end

  // RAM
  mkc_hn_dbuf_row_t read_row_s1;

  mkc_ram_1r1w #(
    .WIDTH ($bits(mkc_hn_dbuf_row_t)),
    .DEPTH (DEPTH)
  ) u_ram (
    .clk       (clk),
    .wr_en_i   (write_enable),
    .wr_addr_i (row_address(write_id, write_line, write_beat)),
    .wr_data_i (write_row),
    .rd_en_i   (slot_s0.valid),
    .rd_addr_i (read_address),
    .rd_data_o (read_row_s1)
  );

  // DECODE
  logic [DATA_WIDTH-1:0] corrected_s1;
  logic [POISON_W-1:0]   chunk_single_s1;
  logic [POISON_W-1:0]   chunk_double_s1;
  logic [CHUNK_W-1:0]    mask_corrected_s1;
  logic                  mask_single_s1;
  logic                  mask_double_s1;
  logic [STRB_W-1:0]     mask_s1;
  logic [POISON_W-1:0]   checked_s1;
  logic [POISON_W-1:0]   poison_s1;
  logic                  row_single_s1;
  logic                  row_double_s1;

  for (genvar k = 0; k < POISON_W; k++) begin : g_decode
    mkc_secded_dec u_decode (
      .data_i   (read_row_s1.data[k*CHUNK_W+:CHUNK_W]),
      .check_i  (read_row_s1.check[k*CHECK_W+:CHECK_W]),
      .data_o   (corrected_s1[k*CHUNK_W+:CHUNK_W]),
      .single_o (chunk_single_s1[k]),
      .double_o (chunk_double_s1[k])
    );
  end

  mkc_secded_dec u_mask_decode (
    .data_i   (CHUNK_W'(read_row_s1.mask)),
    .check_i  (read_row_s1.mask_check),
    .data_o   (mask_corrected_s1),
    .single_o (mask_single_s1),
    .double_o (mask_double_s1)
  );

  // MASK AND CHECKED CHUNKS
  // A mask that cannot be corrected gives no chunk boundaries, so the whole row is checked and
  // poisoned. The old row of a merge is checked where the new row leaves a byte to it.
  logic [STRB_W-1:0]     held_mask_q;
  logic [DATA_WIDTH-1:0] held_data_q;
  logic [POISON_W-1:0]   held_poison_q;
  logic                  held_uncorrectable_q;

  assign mask_s1 = mask_double_s1 ? '1 : mask_corrected_s1[STRB_W-1:0];

  for (genvar k = 0; k < POISON_W; k++) begin : g_checked
    always_comb begin
      if (slot_s1_q.old_row) begin
        checked_s1[k] = ~&held_mask_q[k*CHUNK_BYTES+:CHUNK_BYTES];
      end else begin
        checked_s1[k] = |mask_s1[k*CHUNK_BYTES+:CHUNK_BYTES];
      end
    end
  end

  assign poison_s1 = read_row_s1.poison | read_row_s1.poison_copy |
                     (chunk_double_s1 & checked_s1) | {POISON_W{mask_double_s1}};
  assign row_single_s1 = (|(chunk_single_s1 & checked_s1)) | mask_single_s1;
  assign row_double_s1 = (|(chunk_double_s1 & checked_s1)) | mask_double_s1;

  // MERGE
  // New bytes under the mask over the old row, and a chunk poisoned by either side it takes from.
  logic [DATA_WIDTH-1:0] merged_data_s1;
  logic [POISON_W-1:0]   merged_poison_s1;

  for (genvar b = 0; b < STRB_W; b++) begin : g_merge_byte
    assign merged_data_s1[b*8+:8] = held_mask_q[b] ? held_data_q[b*8+:8] : corrected_s1[b*8+:8];
  end

  for (genvar k = 0; k < POISON_W; k++) begin : g_merge_poison
    assign merged_poison_s1[k] =
        (held_poison_q[k] & (|held_mask_q[k*CHUNK_BYTES+:CHUNK_BYTES])) |
        (poison_s1[k] & checked_s1[k]);
  end

  // RESPONSE
  // The response registers also hold the new row of a merge for the one cycle before its old
  // row is decoded. They are free then, because a merge leaves the next read slot empty.
  logic                  egress_valid_q;
  logic                  memory_valid_q;
  mkc_hn_tracker_t       response_id_q;
  logic                  response_beat_q;
  logic                  response_last_slot;

  assign response_last_slot = slot_s1_q.valid & (~slot_s1_q.merge | slot_s1_q.old_row);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egress_valid_q <= 1'b0;
      memory_valid_q <= 1'b0;
    end else begin
      egress_valid_q <= response_last_slot & ~slot_s1_q.to_memory;
      memory_valid_q <= response_last_slot & slot_s1_q.to_memory;
    end
  end

  always_ff @(posedge clk) begin
    if (slot_s1_q.valid) begin
      response_id_q   <= slot_s1_q.id;
      response_beat_q <= slot_s1_q.beat;
      if (slot_s1_q.old_row) begin
        held_data_q          <= merged_data_s1;
        held_mask_q          <= '1;
        held_poison_q        <= merged_poison_s1;
        held_uncorrectable_q <= held_uncorrectable_q | row_double_s1;
      end else begin
        held_data_q          <= corrected_s1;
        held_mask_q          <= mask_s1;
        held_poison_q        <= poison_s1;
        held_uncorrectable_q <= row_double_s1;
      end
    end
  end

  always_comb begin
    dt_eg_response_q               = '0;
    dt_eg_response_q.valid         = egress_valid_q;
    dt_eg_response_q.id            = response_id_q;
    dt_eg_response_q.beat          = response_beat_q;
    dt_eg_response_q.uncorrectable = held_uncorrectable_q;
    dt_mem_response_q              = dt_eg_response_q;
    dt_mem_response_q.valid        = memory_valid_q;
  end

  assign dt_eg_data_q    = held_data_q;
  assign dt_eg_poison_q  = held_poison_q;
  assign dt_mem_data_q   = held_data_q;
  assign dt_mem_mask_q   = held_mask_q;
  assign dt_mem_poison_q = held_poison_q;

  // ERROR EVENTS
  // Each row read reports in its own cycle, so a merge reports its two rows one cycle apart.
  mkc_hn_err_event_t error_q[DT_ERR_PORTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_q[ERR_SEC] <= '0;
      error_q[ERR_DED] <= '0;
    end else begin
      error_q[ERR_SEC]       <= buffer_event(EVT_DBUF_SEC, slot_s1_q.id);
      error_q[ERR_SEC].valid <= slot_s1_q.valid & row_single_s1;
      error_q[ERR_DED]       <= buffer_event(ERR_DBUF_DED, slot_s1_q.id);
      error_q[ERR_DED].valid <= slot_s1_q.valid & row_double_s1;
    end
  end

  assign dt_rg_err = error_q;

  // UNUSED
  // The beat status travels to the trackers, and a 256-bit row pads its mask code word.
  logic unused_bits;
  assign unused_bits = ^{mem_all_r_q.status, mask_corrected_s1};

endmodule
