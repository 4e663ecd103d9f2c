// Bridge, caching agent and memory models, monitor and settings of the home testbench.
package mkc_hn_tb_pkg;
  import mkc_fabric_pkg::*;

  localparam int MAX_CPU_PORTS = 8;
  localparam int MEM_ID_W = HN_ID_W;
  localparam int MEM_LEN_W = 8;
  localparam int APB_ADDR_W = 12;
  localparam int IO_PORT = 8;  // port number of the I/O port in records and the reference model
  localparam int MEM_PORT = 9;
  localparam int HOME_RX_CREDITS = 8;  // credits the home hands out per rx channel
  localparam int BRIDGE_RX_CREDITS = 8;  // credits the bridge hands out per home channel
  localparam int ROWS_MAX = 2;

  typedef logic [LINE_BITS-1:0] mkc_hn_line_t;
  typedef logic [LINE_BYTES-1:0] mkc_hn_mask_t;
  typedef logic [CHUNKS-1:0] mkc_hn_poison_t;

  typedef enum int {
    CACHE_I,
    CACHE_S,
    CACHE_UC,
    CACHE_UD
  } mkc_hn_cache_state_e;

  // PORT SAMPLES
  // Every wire of a port as it stood in one cycle, both directions. Rows are held at the
  // widest width, narrower builds use the low bits.
  typedef struct packed {
    logic           rxreq_rd_valid;
    mkc_fab_req_t   rxreq_rd;
    logic           rxreq_rd_credit;
    logic           rxreq_wr_valid;
    mkc_fab_req_t   rxreq_wr;
    logic           rxreq_wr_credit;
    logic           rxrsp_valid;
    mkc_fab_ack_t   rxrsp;
    logic           rxrsp_credit;
    logic           rxdat_valid;
    mkc_fab_wdat_t  rxdat;
    mkc_hn_line_t   rxdat_data;
    mkc_hn_mask_t   rxdat_mask;
    mkc_hn_poison_t rxdat_poison;
    logic           rxdat_credit;
    logic           txreq_valid;
    mkc_fab_rxreq_t txreq;
    logic           txreq_credit;
    logic           txrsp_valid;
    mkc_fab_rxrsp_t txrsp;
    logic           txrsp_credit;
    logic           txdat_valid;
    mkc_fab_rdat_t  txdat;
    mkc_hn_line_t   txdat_data;
    mkc_hn_poison_t txdat_poison;
    logic           txdat_credit;
  } mkc_hn_io_wires_t;

  typedef struct packed {
    logic           rxreq_valid;
    mkc_chi_req_t   rxreq;
    logic           rxreq_credit;
    logic           rxrsp_valid;
    mkc_chi_rsp_t   rxrsp;
    logic           rxrsp_credit;
    logic           rxdat_valid;
    mkc_chi_wdat_t  rxdat;
    mkc_hn_line_t   rxdat_data;
    mkc_hn_poison_t rxdat_poison;
    logic           rxdat_credit;
    logic           txreq_valid;
    mkc_chi_rxreq_t txreq;
    logic           txreq_credit;
    logic           txrsp_valid;
    mkc_chi_rxrsp_t txrsp;
    logic           txrsp_credit;
    logic           txdat_valid;
    mkc_chi_rdat_t  txdat;
    mkc_hn_line_t   txdat_data;
    mkc_hn_poison_t txdat_poison;
    logic           txdat_credit;
  } mkc_hn_cpu_wires_t;

  typedef struct packed {
    logic                  awvalid;
    logic                  awready;
    logic [MEM_ID_W-1:0]   awid;
    logic [ADDR_W-1:0]     awaddr;
    logic [MEM_LEN_W-1:0]  awlen;
    logic [2:0]            awsize;
    logic [1:0]            awburst;
    logic                  wvalid;
    logic                  wready;
    mkc_hn_line_t          wdata;
    mkc_hn_mask_t          wstrb;
    logic                  wlast;
    mkc_hn_poison_t        wuser;
    logic                  bvalid;
    logic                  bready;
    logic [MEM_ID_W-1:0]   bid;
    logic [1:0]            bresp;
    logic                  arvalid;
    logic                  arready;
    logic [MEM_ID_W-1:0]   arid;
    logic [ADDR_W-1:0]     araddr;
    logic [MEM_LEN_W-1:0]  arlen;
    logic [2:0]            arsize;
    logic [1:0]            arburst;
    logic                  rvalid;
    logic                  rready;
    logic [MEM_ID_W-1:0]   rid;
    mkc_hn_line_t          rdata;
    logic [1:0]            rresp;
    logic                  rlast;
    mkc_hn_poison_t        ruser;
  } mkc_hn_mem_wires_t;

  // REPORTING
  longint mkc_hn_tb_cycle;
  int mkc_hn_tb_errors;
  string mkc_hn_tb_first_error = "";
  int mkc_hn_tb_error_limit = 20;

  function automatic string mkc_hn_first_line(string text);
    for (int position = 0; position < text.len(); position++) begin
      if (text[position] == "\n") return text.substr(0, position - 1);
    end
    return text;
  endfunction

  function automatic void mkc_hn_tb_error(string message);
    mkc_hn_tb_errors++;
    if (mkc_hn_tb_first_error == "") mkc_hn_tb_first_error = mkc_hn_first_line(message);
    if (mkc_hn_tb_errors <= mkc_hn_tb_error_limit) begin
      $display("ERROR: cycle %0d: %s", mkc_hn_tb_cycle, message);
    end
  endfunction

  function automatic void mkc_hn_tb_note(string message);
    $display("NOTE: cycle %0d: %s", mkc_hn_tb_cycle, message);
  endfunction

  // HELPERS
  function automatic int mkc_hn_range(int low, int high);
    if (high <= low) return low;
    return low + int'($urandom_range(high - low));
  endfunction

  function automatic bit mkc_hn_percent(int percent);
    if (percent <= 0) return 0;
    return $urandom_range(99) < percent;
  endfunction

  function automatic bit mkc_hn_permille(int permille);
    if (permille <= 0) return 0;
    return $urandom_range(999) < permille;
  endfunction

  function automatic mkc_hn_line_t mkc_hn_random_line();
    mkc_hn_line_t data;
    for (int word = 0; word < LINE_BITS / 32; word++) data[word*32+:32] = $urandom();
    return data;
  endfunction

  function automatic mkc_hn_mask_t mkc_hn_random_mask();
    mkc_hn_mask_t mask;
    for (int word = 0; word < LINE_BYTES / 32; word++) mask[word*32+:32] = $urandom();
    return mask;
  endfunction

  // Chunk k is poisoned from the byte mask's point of view when any of its bytes is set.
  function automatic mkc_hn_poison_t mkc_hn_chunks_of(mkc_hn_mask_t mask);
    mkc_hn_poison_t chunks;
    for (int chunk = 0; chunk < CHUNKS; chunk++) chunks[chunk] = |mask[chunk*8+:8];
    return chunks;
  endfunction

  function automatic string mkc_hn_state_name(mkc_hn_cache_state_e state);
    case (state)
      CACHE_S:  return "S";
      CACHE_UC: return "UC";
      CACHE_UD: return "UD";
      default:  return "I";
    endcase
  endfunction

  function automatic string mkc_hn_chi_op_name(mkc_chi_op_e opcode);
    case (opcode)
      CHI_READ_SHARED:  return "ReadShared";
      CHI_READ_UNIQUE:  return "ReadUnique";
      CHI_CLEAN_UNIQUE: return "CleanUnique";
      CHI_WRITE_BACK:   return "WriteBack";
      CHI_EVICT:        return "Evict";
      default:          return $sformatf("opcode %0d", opcode);
    endcase
  endfunction

  function automatic string mkc_hn_fab_op_name(mkc_fab_op_e opcode);
    case (opcode)
      FAB_RD_SNAPSHOT: return "read-snapshot";
      FAB_RD_NOSNOOP:  return "read-no-snoop";
      FAB_WR_FULL:     return "write-full";
      FAB_WR_PARTIAL:  return "write-partial";
      FAB_WR_NOSNOOP:  return "write-no-snoop";
      default:         return $sformatf("opcode %0d", opcode);
    endcase
  endfunction

  `include "mkc_hn_tb_config.svh"
  `include "mkc_hn_tb_credit.svh"
  `include "mkc_hn_tb_lines.svh"
  `include "mkc_hn_ref_model.svh"
  `include "mkc_hn_coherence.svh"
  `include "mkc_hn_tb_monitor.svh"
  `include "mkc_hn_tb_memory.svh"
  `include "mkc_hn_tb_bridge.svh"
  `include "mkc_hn_tb_agent.svh"

endpackage
