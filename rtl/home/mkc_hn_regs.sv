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

  // ERROR LOG
  logic                      log_pop;
  logic                      log_valid;
  mkc_hn_err_record_t        log_head;
  logic [LOG_LEVEL_W-1:0]    log_level;
  logic [NUM_ERR_TYPES-1:0]  type_seen;
  logic [NUM_ERR_TYPES-1:0]  type_seen_q;
  logic [SOURCE_COUNT_W-1:0] type_count_q [NUM_ERR_TYPES];
  logic [SOURCE_COUNT_W:0]   lost_count_q;

  mkc_hn_log #(
    .NUM_CPU_PORTS     (NUM_CPU_PORTS),
    .HOME_TRACKERS     (HOME_TRACKERS),
    .IO_WRITE_TRACKERS (IO_WRITE_TRACKERS),
    .EVICT_TRACKERS    (EVICT_TRACKERS)
  ) u_log (
    .clk                (clk),
    .rst_n              (rst_n),
    .in_rg_err          (in_rg_err),
    .in_rg_unexpected_q (in_rg_unexpected_q),
    .in_rg_poisoned_q   (in_rg_poisoned_q),
    .pl_rg_err          (pl_rg_err),
    .tk_rg_err          (tk_rg_err),
    .sn_rg_err          (sn_rg_err),
    .dt_rg_err          (dt_rg_err),
    .mem_rg_err         (mem_rg_err),
    .pl_all_line_q      (pl_all_line_q),
    .tk_all_want_q      (tk_all_want_q),
    .pop                (log_pop),
    .head_valid         (log_valid),
    .head               (log_head),
    .level              (log_level),
    .type_seen          (type_seen),
    .type_seen_q        (type_seen_q),
    .type_count_q       (type_count_q),
    .lost_count_q       (lost_count_q)
  );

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
  // An event in the cycle of a clear of its bit leaves the bit set. Event bits are set in the
  // cycle the event arrives, and the overflow bit a cycle later from the registered lost count,
  // which keeps the count's adder tree out of the status path.
  logic [15:0] int_status_q;
  logic [15:0] int_set;
  logic        irq_q;
  logic        irq_fatal_q;
  logic [15:0] int_pending;

  always_comb begin
    int_set                   = '0;
    int_set[NUM_ERR_TYPES-1:0] = type_seen;
    int_set[INT_OVERFLOW_BIT] = (lost_count_q != '0);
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
      end else if (type_seen_q[k]) begin
        counter_q[k] <= add_saturating(counter_q[k], (SOURCE_COUNT_W + 1)'(type_count_q[k]));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overflow_q <= '0;
    end else if (lost_count_q != '0) begin
      overflow_q <= add_saturating(overflow_q, lost_count_q);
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
