// Fabric, memory, caching agent and scoreboard models of the system testbench.
package mkc_sys_pkg;
  import mkc_fabric_pkg::*;
  import mkc_pkg::*;
  import mkc_tb_pkg::*;

  localparam int SYS_CHANNELS_DOWN = 4;  // read lane, write lane, acknowledge, data
  localparam int SYS_CHANNELS_UP = 3;  // request, response, data
  localparam int SYS_AGENT_TAGS = 256;
  localparam int SYS_HOME_CREDITS = 8;

  typedef enum int {
    LINE_I,
    LINE_S,
    LINE_UC,
    LINE_UD
  } mkc_sys_state_e;

  // Memory lines whose reads fail, so only the bridge's error test touches them.
  typedef enum int {
    MEM_CLEAN,
    MEM_READ_SLVERR,
    MEM_READ_POISON
  } mkc_sys_mem_error_e;

  longint error_region_base = -1;
  int error_region_lines = 0;

  function automatic mkc_sys_mem_error_e mkc_sys_error_kind(longint line);
    if (error_region_base < 0 || line < error_region_base ||
        line >= error_region_base + error_region_lines)
      return MEM_CLEAN;
    return (line[0] == 1'b0) ? MEM_READ_SLVERR : MEM_READ_POISON;
  endfunction

  function automatic line_poison_t mkc_sys_error_poison(longint line);
    return line_poison_t'(8'h01 << line[3:1]);
  endfunction

  // Wires of one home's I/O port, seen from the fabric
  typedef struct {
    bit             req_rd_valid;
    mkc_fab_req_t   req_rd;
    bit             req_wr_valid;
    mkc_fab_req_t   req_wr;
    bit             ack_valid;
    mkc_fab_ack_t   ack;
    bit             dat_valid;
    mkc_fab_wdat_t  dat;
    line_data_t     dat_data;
    line_mask_t     dat_mask;
    line_poison_t   dat_poison;
    bit [2:0]       credit;       // for the home's request, response and data outputs
  } mkc_sys_down_t;

  typedef struct {
    bit             req_valid;
    mkc_fab_rxreq_t req;
    bit             rsp_valid;
    mkc_fab_rxrsp_t rsp;
    bit             dat_valid;
    mkc_fab_rdat_t  dat;
    line_data_t     dat_data;
    line_poison_t   dat_poison;
    bit [3:0]       credit;       // for the home's read lane, write lane, response and data inputs
  } mkc_sys_up_t;

  // Wires of one caching port, seen from the agent
  typedef struct {
    bit             req_valid;
    mkc_chi_req_t   req;
    bit             rsp_valid;
    mkc_chi_rsp_t   rsp;
    bit             dat_valid;
    mkc_chi_wdat_t  dat;
    line_data_t     dat_data;
    line_poison_t   dat_poison;
    bit [2:0]       credit;
  } mkc_sys_cpu_out_t;

  typedef struct {
    bit             req_valid;
    mkc_chi_rxreq_t req;
    bit             rsp_valid;
    mkc_chi_rxrsp_t rsp;
    bit             dat_valid;
    mkc_chi_rdat_t  dat;
    line_data_t     dat_data;
    line_poison_t   dat_poison;
    bit [2:0]       credit;
  } mkc_sys_cpu_in_t;

  // Memory AXI wires, seen from the memory
  typedef struct {
    bit           awvalid;
    int           awid;
    longint       awaddr;
    int           awlen;
    int           awsize;
    int           awburst;
    bit           wvalid;
    line_data_t   wdata;
    line_mask_t   wstrb;
    bit           wlast;
    line_poison_t wuser;
    bit           bready;
    bit           arvalid;
    int           arid;
    longint       araddr;
    int           arlen;
    int           arsize;
    int           arburst;
    bit           rready;
  } mkc_sys_mem_in_t;

  typedef struct {
    bit           awready;
    bit           wready;
    bit           bvalid;
    int           bid;
    int           bresp;
    bit           arready;
    bit           rvalid;
    int           rid;
    line_data_t   rdata;
    int           rresp;
    bit           rlast;
    line_poison_t ruser;
  } mkc_sys_mem_out_t;

  function automatic line_data_t mkc_sys_merge(line_data_t old_data, line_data_t new_data,
                                               line_mask_t mask);
    line_data_t merged = old_data;
    for (int byte_index = 0; byte_index < LINE_BYTES; byte_index++) begin
      if (mask[byte_index]) merged[byte_index*8+:8] = new_data[byte_index*8+:8];
    end
    return merged;
  endfunction

  `include "mkc_sys_config.svh"
  `include "mkc_sys_lines.svh"
  `include "mkc_sys_fabric.svh"
  `include "mkc_sys_memory.svh"
  `include "mkc_sys_agent.svh"

endpackage
