// Home APB4 registers, error log, counters and interrupts.
module mkc_hn_regs
  import mkc_fabric_pkg::*;
  import mkc_home_pkg::*;
#(
  parameter int unsigned DATA_WIDTH        = 512,
  parameter int unsigned NUM_CPU_PORTS     = 4,
  parameter int unsigned HOME_TRACKERS     = 64,
  parameter int unsigned IO_WRITE_TRACKERS = 64,
  parameter int unsigned IO_WRITE_TAGS     = 64,
  parameter int unsigned EVICT_TRACKERS    = 4,
  parameter int unsigned SF_SETS           = 1024,
  parameter int unsigned SF_WAYS           = 8,
  parameter int unsigned NUM_SLICES        = 8,
  localparam int unsigned NUM_TRACKERS     = HOME_TRACKERS + IO_WRITE_TRACKERS + EVICT_TRACKERS,
  localparam int unsigned IN_CHANNELS      = 3 * NUM_CPU_PORTS + 4,  // ingress lanes, responses, data
  localparam int unsigned IN_PORTS         = NUM_CPU_PORTS + 1
) (
  input  logic                  clk,
  input  logic                  rst_n,
  input  logic [SLICE_W-1:0]    slice_id,

  // APB4
  input  logic                  apb_psel,
  input  logic                  apb_penable,
  input  logic                  apb_pwrite,
  input  logic [APB_ADDR_W-1:0] apb_paddr,
  input  logic [31:0]           apb_pwdata,
  input  logic [3:0]            apb_pstrb,
  input  logic [2:0]            apb_pprot,
  output logic                  apb_pready,
  output logic [31:0]           apb_prdata,
  output logic                  apb_pslverr,

  // INTERRUPTS
  output logic                  irq,
  output logic                  irq_fatal,

  // CONFIGURATION
  output logic [TIMEOUT_W-1:0]  rg_tk_snoop_timeout,
  output logic [TIMEOUT_W-1:0]  rg_tk_mem_timeout,
  output logic [TIMEOUT_W-1:0]  rg_tk_req_timeout,

  // ERROR EVENTS
  input  mkc_hn_err_event_t     in_rg_err [IN_ERR_PORTS],
  input  logic [IN_CHANNELS-1:0] in_rg_unexpected_q,          // every channel behind in_rg_err[0]
  input  logic [IN_PORTS-1:0]   in_rg_poisoned_q,            // every port behind in_rg_err[1]
  input  mkc_hn_err_event_t     pl_rg_err [PL_ERR_PORTS],
  input  mkc_hn_err_event_t     tk_rg_err [TK_ERR_PORTS],
  input  mkc_hn_err_event_t     sn_rg_err [SN_ERR_PORTS],
  input  mkc_hn_err_event_t     dt_rg_err [DT_ERR_PORTS],
  input  mkc_hn_err_event_t     mem_rg_err [MEM_ERR_PORTS],
  input  mkc_line_addr_t        pl_all_line_q [NUM_TRACKERS],  // for events naming a tracker
  input  mkc_hn_tx_want_t       tk_all_want_q [NUM_TRACKERS]
);

  localparam int unsigned SOURCES = IN_ERR_PORTS + PL_ERR_PORTS + TK_ERR_PORTS + SN_ERR_PORTS +
                                    DT_ERR_PORTS + MEM_ERR_PORTS;
  localparam int unsigned SOURCE_COUNT_W = $clog2(SOURCES + IN_CHANNELS);
  localparam int unsigned TYPE_W = $clog2(NUM_ERR_TYPES);
  localparam int unsigned RECORD_W = $bits(mkc_hn_err_record_t);
  localparam int unsigned LOG_LEVEL_W = $clog2(LOG_DEPTH + 1);
  localparam logic [15:0] INT_BITS = 16'h8FFF;  // event types and the log overflow

  // Read and write behaviour of an address, fixed in the setup phase.
  typedef enum logic [1:0] {
    ACCESS_NONE,
    ACCESS_RO,
    ACCESS_RW,
    ACCESS_WO
  } mkc_hn_access_e;

  typedef enum logic [4:0] {
    READ_ZERO,
    READ_ID,
    READ_PARAM0,
    READ_PARAM1,
    READ_PARAM2,
    READ_INT_STATUS,
    READ_INT_MASK,
    READ_LOG_STATUS,
    READ_LOG_HEAD0,
    READ_LOG_HEAD1,
    READ_LOG_HEAD2,
    READ_LOG_HEAD3,
    READ_LOG_OVERFLOW,
    READ_COUNTER,
    READ_SNOOP_TIMEOUT,
    READ_MEM_TIMEOUT,
    READ_REQ_TIMEOUT
  } mkc_hn_read_e;

  // EVENT SOURCES
  // Every source in one array, in a fixed order that also breaks ties inside a type.
  mkc_hn_err_event_t source[SOURCES];

  always_comb begin
    for (int unsigned i = 0; i < IN_ERR_PORTS; i++) begin
      source[i] = in_rg_err[i];
    end
    for (int unsigned i = 0; i < PL_ERR_PORTS; i++) begin
      source[IN_ERR_PORTS+i] = pl_rg_err[i];
    end
    for (int unsigned i = 0; i < TK_ERR_PORTS; i++) begin
      source[IN_ERR_PORTS+PL_ERR_PORTS+i] = tk_rg_err[i];
    end
    for (int unsigned i = 0; i < SN_ERR_PORTS; i++) begin
      source[IN_ERR_PORTS+PL_ERR_PORTS+TK_ERR_PORTS+i] = sn_rg_err[i];
    end
    for (int unsigned i = 0; i < DT_ERR_PORTS; i++) begin
      source[IN_ERR_PORTS+PL_ERR_PORTS+TK_ERR_PORTS+SN_ERR_PORTS+i] = dt_rg_err[i];
    end
    for (int unsigned i = 0; i < MEM_ERR_PORTS; i++) begin
      source[SOURCES-MEM_ERR_PORTS+i] = mem_rg_err[i];
    end
  end

  // RECORD COMPLETION
  // An event that names a tracker takes the tracker's line, and its requester's port and tag
  // when the source left the tag invalid, in the cycle it reaches its holding register.
  function automatic logic tracker_known(mkc_hn_tracker_t id);
    case (id.kind)
      HN_KIND_HOME:     return int'(id.index) < HOME_TRACKERS;
      HN_KIND_IO_WRITE: return int'(id.index) < IO_WRITE_TRACKERS;
      HN_KIND_EVICT:    return int'(id.index) < EVICT_TRACKERS;
      default:          return 1'b0;
    endcase
  endfunction

  mkc_hn_port_t want_port [NUM_TRACKERS];
  mkc_tag_t     want_tag [NUM_TRACKERS];
  logic [NUM_TRACKERS-1:0] unused_want;

  for (genvar t = 0; t < NUM_TRACKERS; t++) begin : g_want
    assign want_port[t]   = tk_all_want_q[t].port;
    assign want_tag[t]    = tk_all_want_q[t].tag;
    assign unused_want[t] = ^tk_all_want_q[t];
  end

  function automatic mkc_hn_err_record_t complete(mkc_hn_err_record_t record_in,
                                                  logic from_tracker);
    mkc_hn_err_record_t record;
    int unsigned        flat;
    mkc_line_addr_t     line;
    mkc_hn_port_t       port;
    mkc_tag_t           tag;
    record = record_in;
    flat   = mkc_hn_flat(record_in.id, HOME_TRACKERS, IO_WRITE_TRACKERS);
    line   = '0;
    port   = NO_PORT;
    tag    = '0;
    for (int unsigned t = 0; t < NUM_TRACKERS; t++) begin
      if (flat == t) begin
        line = pl_all_line_q[t];
        port = want_port[t];
        tag  = want_tag[t];
      end
    end
    if (from_tracker && tracker_known(record_in.id)) begin
      record.id_valid   = 1'b1;
      record.line_valid = 1'b1;
      record.line_addr  = line;
      if (!record_in.tag_valid) begin
        record.port      = port;
        record.tag_valid = (port != NO_PORT);
        record.tag       = tag;
      end
    end

    // A field whose valid bit is clear reads zero.
    if (!record.tag_valid) begin
      record.tag = '0;
    end
    if (!record.id_valid) begin
      record.id = '0;
    end
    if (!record.line_valid) begin
      record.line_addr = '0;
    end
    if (!record.set_valid) begin
      record.set = '0;
      record.way = '0;
    end
    return record;
  endfunction

  // EVENTS PER TYPE
  // A record is the event without its valid and from_tracker bits.
  localparam int unsigned RECORD_TAIL_W = RECORD_W - $bits(mkc_hn_err_type_e) - PORT_W;

  logic [SOURCE_COUNT_W-1:0] type_count [NUM_ERR_TYPES];
  logic [NUM_ERR_TYPES-1:0]  type_seen;
  mkc_hn_err_record_t        type_first [NUM_ERR_TYPES];
  logic [NUM_ERR_TYPES-1:0]  type_from_tracker;
  logic [SOURCE_COUNT_W-1:0] source_events [SOURCES];

  // The first ingress source stands for every unexpected message of its cycle, and the
  // second for every poisoned line.
  always_comb begin
    for (int unsigned s = 0; s < SOURCES; s++) begin
      source_events[s] = SOURCE_COUNT_W'(1);
    end
    source_events[0] = '0;
    for (int unsigned c = 0; c < IN_CHANNELS; c++) begin
      source_events[0] = source_events[0] + SOURCE_COUNT_W'(in_rg_unexpected_q[c]);
    end
    source_events[1] = '0;
    for (int unsigned p = 0; p < IN_PORTS; p++) begin
      source_events[1] = source_events[1] + SOURCE_COUNT_W'(in_rg_poisoned_q[p]);
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < NUM_ERR_TYPES; k++) begin
      type_count[k] = '0;
      type_seen[k]  = 1'b0;
      type_first[k] = '0;
      type_from_tracker[k] = 1'b0;
      for (int unsigned s = 0; s < SOURCES; s++) begin
        if (source[s].valid && (int'(source[s].kind) == k)) begin
          type_count[k] = type_count[k] + source_events[s];
          if (!type_seen[k]) begin
            type_first[k]        = {source[s].kind, source[s].port, source[s][RECORD_TAIL_W-1:0]};
            type_from_tracker[k] = source[s].from_tracker;
          end
          type_seen[k] = 1'b1;
        end
      end
    end
  end

  // HOLDING REGISTERS
  logic [NUM_ERR_TYPES-1:0] hold_valid_q;
  mkc_hn_err_record_t       hold_q [NUM_ERR_TYPES];
  logic [NUM_ERR_TYPES-1:0] hold_take;       // drained into the log (or lost there) this cycle
  logic [NUM_ERR_TYPES-1:0] hold_load;
  logic [TYPE_W-1:0]        hold_pick_index;
  logic                     hold_pick_valid;
  logic [NUM_ERR_TYPES-1:0] hold_pick;

  mkc_rr_arbiter #(
    .N(NUM_ERR_TYPES)
  ) u_hold_pick (
    .clk     (clk),
    .rst_n   (rst_n),
    .req_i   (hold_valid_q),
    .take_i  (hold_pick_valid),
    .valid_o (hold_pick_valid),
    .grant_o (hold_pick),
    .index_o (hold_pick_index)
  );

  assign hold_take = hold_pick;

  for (genvar k = 0; k < NUM_ERR_TYPES; k++) begin : g_hold
    assign hold_load[k] = type_seen[k] & (~hold_valid_q[k] | hold_take[k]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hold_valid_q[k] <= 1'b0;
      end else if (hold_load[k] || hold_take[k]) begin
        hold_valid_q[k] <= hold_load[k];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hold_q[k] <= '0;
      end else if (hold_load[k]) begin
        hold_q[k] <= complete(type_first[k], type_from_tracker[k]);
      end
    end
  end

  // ERROR LOG
  logic                   log_push;
  logic                   log_room;
  logic                   log_valid;
  logic                   log_pop;
  logic [RECORD_W-1:0]    log_head_bits;
  mkc_hn_err_record_t     log_head;
  logic [LOG_LEVEL_W-1:0] log_level;
  logic                   log_lost;
  logic                   unused_log_ready;

  mkc_fifo #(
    .WIDTH (RECORD_W),
    .DEPTH (LOG_DEPTH)
  ) u_log (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (log_push),
    .in_ready  (unused_log_ready),
    .in_data   (hold_q[hold_pick_index]),
    .out_valid (log_valid),
    .out_ready (log_pop),
    .out_data  (log_head_bits),
    .level     (log_level)
  );

  // The log counts as full only when no pop makes room in the same cycle.
  assign log_room = (log_level != LOG_LEVEL_W'(LOG_DEPTH)) | log_pop;
  assign log_push = hold_pick_valid & log_room;
  assign log_lost = hold_pick_valid & ~log_room;
  assign log_head = log_valid ? mkc_hn_err_record_t'(log_head_bits) : '0;

  // LOST RECORDS
  logic [SOURCE_COUNT_W:0] lost_count;

  always_comb begin
    lost_count = (SOURCE_COUNT_W + 1)'(log_lost);
    for (int unsigned k = 0; k < NUM_ERR_TYPES; k++) begin
      if (type_seen[k]) begin
        lost_count = lost_count + (SOURCE_COUNT_W + 1)'(type_count[k]) -
                     (SOURCE_COUNT_W + 1)'(hold_load[k]);
      end
    end
  end

  // APB DECODE
  // The address is decoded in the setup phase and the read data is taken from the registers
  // in the access cycle, so a read returns the values of the cycle in which it completes.
  mkc_hn_access_e access;
  mkc_hn_read_e   read_select;
  logic [TYPE_W-1:0] counter_select;
  logic           setup;
  logic           access_phase;
  logic           pready_q;
  logic           pslverr_q;
  mkc_hn_access_e access_q;
  mkc_hn_read_e   read_select_q;
  logic [APB_ADDR_W-1:0] write_addr_q;
  logic [TYPE_W-1:0] counter_select_q;

  always_comb begin
    access         = ACCESS_NONE;
    read_select    = READ_ZERO;
    counter_select = '0;
    if (apb_paddr[1:0] == 2'b00) begin
      unique case (apb_paddr)
        REG_ID: begin
          access      = ACCESS_RO;
          read_select = READ_ID;
        end
        REG_PARAM0: begin
          access      = ACCESS_RO;
          read_select = READ_PARAM0;
        end
        REG_PARAM1: begin
          access      = ACCESS_RO;
          read_select = READ_PARAM1;
        end
        REG_PARAM2: begin
          access      = ACCESS_RO;
          read_select = READ_PARAM2;
        end
        REG_INT_STATUS: begin
          access      = ACCESS_RO;
          read_select = READ_INT_STATUS;
        end
        REG_INT_MASK: begin
          access      = ACCESS_RW;
          read_select = READ_INT_MASK;
        end
        REG_INT_CLEAR: begin
          access = ACCESS_WO;
        end
        REG_LOG_STATUS: begin
          access      = ACCESS_RO;
          read_select = READ_LOG_STATUS;
        end
        REG_LOG_HEAD0: begin
          access      = ACCESS_RO;
          read_select = READ_LOG_HEAD0;
        end
        REG_LOG_HEAD1: begin
          access      = ACCESS_RO;
          read_select = READ_LOG_HEAD1;
        end
        REG_LOG_HEAD2: begin
          access      = ACCESS_RO;
          read_select = READ_LOG_HEAD2;
        end
        REG_LOG_HEAD3: begin
          access      = ACCESS_RO;
          read_select = READ_LOG_HEAD3;
        end
        REG_LOG_POP: begin
          access = ACCESS_WO;
        end
        REG_LOG_OVERFLOW: begin
          access      = ACCESS_RO;
          read_select = READ_LOG_OVERFLOW;
        end
        REG_SNOOP_TIMEOUT: begin
          access      = ACCESS_RW;
          read_select = READ_SNOOP_TIMEOUT;
        end
        REG_MEM_TIMEOUT: begin
          access      = ACCESS_RW;
          read_select = READ_MEM_TIMEOUT;
        end
        REG_REQ_TIMEOUT: begin
          access      = ACCESS_RW;
          read_select = READ_REQ_TIMEOUT;
        end
        default: begin
        end
      endcase

      for (int unsigned t = 0; t < NUM_ERR_TYPES; t++) begin
        if (apb_paddr == REG_COUNTER_BASE + APB_ADDR_W'(4 * t)) begin
          access         = ACCESS_RO;
          read_select    = READ_COUNTER;
          counter_select = TYPE_W'(t);
        end
      end
    end
  end

  assign setup        = apb_psel & ~apb_penable;
  assign access_phase = apb_psel & apb_penable & pready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pready_q         <= 1'b0;
      pslverr_q        <= 1'b0;
      access_q         <= ACCESS_NONE;
      read_select_q    <= READ_ZERO;
      write_addr_q     <= '0;
      counter_select_q <= '0;
    end else begin
      pready_q <= 1'b1;
      if (setup) begin
        pslverr_q        <= (access == ACCESS_NONE) | (apb_pwrite & (access == ACCESS_RO));
        access_q         <= access;
        read_select_q    <= apb_pwrite ? READ_ZERO : read_select;
        write_addr_q     <= apb_paddr;
        counter_select_q <= counter_select;
      end
    end
  end

  // WRITES
  // A write takes effect at the end of its access cycle, on the bytes its strobes enable.
  logic        write_en;
  logic [15:0] write_mask;
  logic [15:0] write_value;
  logic [15:0] int_clear;

  assign write_en = access_phase & apb_pwrite & ~pslverr_q &
                    ((access_q == ACCESS_RW) | (access_q == ACCESS_WO));

  always_comb begin
    for (int unsigned b = 0; b < 2; b++) begin
      write_mask[8*b+:8] = {8{apb_pstrb[b]}};
    end
  end

  assign write_value = apb_pwdata[15:0] & write_mask;
  assign log_pop     = write_en & (write_addr_q == REG_LOG_POP) & log_valid;
  assign int_clear   = (write_en && (write_addr_q == REG_INT_CLEAR)) ? write_value : '0;

  // CONFIGURATION REGISTERS
  logic [15:0]          int_mask_q;
  logic [TIMEOUT_W-1:0] snoop_timeout_q;
  logic [TIMEOUT_W-1:0] mem_timeout_q;
  logic [TIMEOUT_W-1:0] req_timeout_q;

  function automatic logic [15:0] merge(logic [15:0] old_value, logic [15:0] mask,
                                        logic [15:0] value);
    return (old_value & ~mask) | value;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_mask_q      <= INT_MASK_RESET;
      snoop_timeout_q <= SNOOP_TIMEOUT_RESET;
      mem_timeout_q   <= MEM_TIMEOUT_RESET;
      req_timeout_q   <= REQ_TIMEOUT_RESET;
    end else if (write_en) begin
      if (write_addr_q == REG_INT_MASK) begin
        int_mask_q <= merge(int_mask_q, write_mask, write_value) & INT_BITS;
      end
      if (write_addr_q == REG_SNOOP_TIMEOUT) begin
        snoop_timeout_q <= merge(snoop_timeout_q, write_mask, write_value);
      end
      if (write_addr_q == REG_MEM_TIMEOUT) begin
        mem_timeout_q <= merge(mem_timeout_q, write_mask, write_value);
      end
      if (write_addr_q == REG_REQ_TIMEOUT) begin
        req_timeout_q <= merge(req_timeout_q, write_mask, write_value);
      end
    end
  end

  assign rg_tk_snoop_timeout = snoop_timeout_q;
  assign rg_tk_mem_timeout   = mem_timeout_q;
  assign rg_tk_req_timeout   = req_timeout_q;

  // INTERRUPT STATUS
  // An event in the cycle of a clear of its bit leaves the bit set.
  logic [15:0] int_status_q;
  logic [15:0] int_set;
  logic        irq_q;
  logic        irq_fatal_q;
  logic [15:0] int_pending;

  always_comb begin
    int_set                   = '0;
    int_set[NUM_ERR_TYPES-1:0] = type_seen;
    int_set[INT_OVERFLOW_BIT] = (lost_count != '0);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_status_q <= '0;
    end else if ((int_set != '0) || (int_clear != '0)) begin
      int_status_q <= ((int_status_q & ~int_clear) | int_set) & INT_BITS;
    end
  end

  assign int_pending = int_status_q & ~int_mask_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_q       <= 1'b0;
      irq_fatal_q <= 1'b0;
    end else begin
      irq_q       <= |(int_pending & IRQ_BITS);
      irq_fatal_q <= |(int_pending & IRQ_FATAL_BITS);
    end
  end

  assign irq       = irq_q;
  assign irq_fatal = irq_fatal_q;

  // COUNTERS
  logic [COUNTER_W-1:0] counter_q [NUM_ERR_TYPES];
  logic [COUNTER_W-1:0] overflow_q;

  function automatic logic [COUNTER_W-1:0] add_saturating(logic [COUNTER_W-1:0] value,
                                                          logic [SOURCE_COUNT_W:0] amount);
    logic [COUNTER_W:0] sum;
    sum = {1'b0, value} + (COUNTER_W + 1)'(amount);
    return sum[COUNTER_W] ? '1 : sum[COUNTER_W-1:0];
  endfunction

  for (genvar k = 0; k < NUM_ERR_TYPES; k++) begin : g_counter
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        counter_q[k] <= '0;
      end else if (type_seen[k]) begin
        counter_q[k] <= add_saturating(counter_q[k], (SOURCE_COUNT_W + 1)'(type_count[k]));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overflow_q <= '0;
    end else if (lost_count != '0) begin
      overflow_q <= add_saturating(overflow_q, lost_count);
    end
  end

  // READ DATA
  logic [31:0] read_value;

  always_comb begin
    read_value = '0;
    unique case (read_select_q)
      READ_ID: begin
        read_value = HOME_ID_VALUE;
      end
      READ_PARAM0: begin
        read_value = {
          4'(NUM_CPU_PORTS),
          4'(EVICT_TRACKERS),
          8'(IO_WRITE_TAGS),
          8'(IO_WRITE_TRACKERS),
          8'(HOME_TRACKERS)
        };
      end
      READ_PARAM1: begin
        read_value = {1'b0, slice_id, 4'(NUM_SLICES), 3'b000, 5'(SF_WAYS), 16'(SF_SETS)};
      end
      READ_PARAM2: begin
        read_value = {8'(MEM_ID_W), 8'(MEM_ADDR_W), 16'(DATA_WIDTH)};
      end
      READ_INT_STATUS: begin
        read_value = {16'h0, int_status_q};
      end
      READ_INT_MASK: begin
        read_value = {16'h0, int_mask_q};
      end
      READ_LOG_STATUS: begin
        read_value = {16'h0, 8'(log_level), 7'h0, log_valid};
      end
      READ_LOG_HEAD0: begin
        read_value = {
          log_head.tag,
          3'h0,
          log_head.answered,
          log_head.set_valid,
          log_head.line_valid,
          log_head.id_valid,
          log_head.tag_valid,
          4'h0,
          log_head.port,
          4'h0,
          log_head.kind
        };
      end
      READ_LOG_HEAD1: begin
        read_value = log_head.line_addr[31:0];
      end
      READ_LOG_HEAD2: begin
        read_value = {7'h0, log_head.id, 6'h0, log_head.line_addr[LINE_ADDR_W-1:32]};
      end
      READ_LOG_HEAD3: begin
        read_value = {log_head.agents, 4'h0, log_head.way, 5'h0, log_head.set};
      end
      READ_LOG_OVERFLOW: begin
        read_value = overflow_q;
      end
      READ_COUNTER: begin
        read_value = counter_q[counter_select_q];
      end
      READ_SNOOP_TIMEOUT: begin
        read_value = {16'h0, snoop_timeout_q};
      end
      READ_MEM_TIMEOUT: begin
        read_value = {16'h0, mem_timeout_q};
      end
      READ_REQ_TIMEOUT: begin
        read_value = {16'h0, req_timeout_q};
      end
      default: begin
      end
    endcase
  end

  assign apb_pready  = pready_q;
  assign apb_prdata  = access_phase ? read_value : '0;
  assign apb_pslverr = access_phase & pslverr_q;

  // UNUSED INPUTS
  // Protection attributes are ignored, and no register has a writable bit above bit 15.
  logic [2:0]  unused_pprot;
  logic [17:0] unused_write_high;

  assign unused_pprot      = apb_pprot;
  assign unused_write_high = {apb_pstrb[3:2], apb_pwdata[31:16]};

endmodule
