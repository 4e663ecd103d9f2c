// Checker for the home error log: event sources, holding registers and the log FIFO.
module mkc_hn_log_checker
  import mkc_fabric_pkg::*;
  import mkc_home_pkg::*;
#(
  parameter int unsigned NUM_CPU_PORTS = 4,
  localparam int unsigned IN_CHANNELS  = 3 * NUM_CPU_PORTS + 4,
  localparam int unsigned IN_PORTS     = NUM_CPU_PORTS + 1,
  localparam int unsigned SOURCES      = IN_ERR_PORTS + PL_ERR_PORTS + TK_ERR_PORTS +
                                         SN_ERR_PORTS + DT_ERR_PORTS + MEM_ERR_PORTS,
  localparam int unsigned LEVEL_W      = $clog2(LOG_DEPTH + 1)
) (
  input logic                     clk,
  input logic                     rst_n,
  input mkc_hn_err_event_t        source [SOURCES],
  input logic [NUM_ERR_TYPES-1:0] source_hit [SOURCES],
  input logic [IN_CHANNELS-1:0]   in_rg_unexpected_q,
  input logic [IN_PORTS-1:0]      in_rg_poisoned_q,
  input logic [NUM_ERR_TYPES-1:0] hold_valid_q,
  input mkc_hn_err_record_t       hold_q [NUM_ERR_TYPES],
  input logic [NUM_ERR_TYPES-1:0] hold_take,
  input logic                     log_push,
  input logic                     pop,
  input logic                     head_valid,
  input logic [LEVEL_W-1:0]       level
);

  // Poisoned lines, the pipeline, the tracker set and the data buffer name trackers.
  localparam int unsigned PL_FIRST = IN_ERR_PORTS;
  localparam int unsigned SN_FIRST = PL_FIRST + PL_ERR_PORTS + TK_ERR_PORTS;
  localparam int unsigned DT_FIRST = SN_FIRST + SN_ERR_PORTS;
  localparam int unsigned MEM_FIRST = DT_FIRST + DT_ERR_PORTS;

  function automatic logic names_tracker(int unsigned s);
    return (s == 1) || (s >= PL_FIRST && s < SN_FIRST) || (s >= DT_FIRST && s < MEM_FIRST);
  endfunction

  // EVENT SOURCES
  for (genvar s = 0; s < SOURCES; s++) begin : g_source
    property p_type_carried;
      @(posedge clk) disable iff (!rst_n) source[s].valid |-> |source_hit[s];
    endproperty
    assert property (p_type_carried)
    else $error("error log: source %0d sent type %0d, which it does not carry", s, source[s].kind);

    if (!names_tracker(s)) begin : g_plain
      property p_no_tracker;
        @(posedge clk) disable iff (!rst_n) source[s].valid |-> !source[s].from_tracker;
      endproperty
      assert property (p_no_tracker)
      else $error("error log: source %0d, which is not completed, named a tracker", s);
    end
  end

  // The ingress events stand for their channels and ports, so each has at least one.
  property p_unexpected_channels;
    @(posedge clk) disable iff (!rst_n) source[0].valid == |in_rg_unexpected_q;
  endproperty
  assert property (p_unexpected_channels)
  else $error("error log: unexpected-message event and its channel bits disagree");

  property p_poisoned_ports;
    @(posedge clk) disable iff (!rst_n) source[1].valid == |in_rg_poisoned_q;
  endproperty
  assert property (p_poisoned_ports)
  else $error("error log: poisoned-line event and its port bits disagree");

  // HOLDING REGISTERS
  for (genvar k = 0; k < NUM_ERR_TYPES; k++) begin : g_hold
    property p_hold_type;
      @(posedge clk) disable iff (!rst_n) hold_valid_q[k] |-> int'(hold_q[k].kind) == k;
    endproperty
    assert property (p_hold_type)
    else $error("error log: holding register %0d holds a record of type %0d", k, hold_q[k].kind);
  end

  property p_take_held;
    @(posedge clk) disable iff (!rst_n) (hold_take & ~hold_valid_q) == '0;
  endproperty
  assert property (p_take_held)
  else $error("error log: an empty holding register was taken");

  // LOG FIFO
  property p_push_room;
    @(posedge clk) disable iff (!rst_n) log_push |-> level != LEVEL_W'(LOG_DEPTH) || pop;
  endproperty
  assert property (p_push_room)
  else $error("error log: record pushed into a full log");

  property p_pop_head;
    @(posedge clk) disable iff (!rst_n) pop |-> head_valid;
  endproperty
  assert property (p_pop_head)
  else $error("error log: pop of an empty log");

endmodule

bind mkc_hn_log mkc_hn_log_checker #(
  .NUM_CPU_PORTS(NUM_CPU_PORTS)
) u_checker (
  .clk                (clk),
  .rst_n              (rst_n),
  .source             (source),
  .source_hit         (source_hit),
  .in_rg_unexpected_q (in_rg_unexpected_q),
  .in_rg_poisoned_q   (in_rg_poisoned_q),
  .hold_valid_q       (hold_valid_q),
  .hold_q             (hold_q),
  .hold_take          (hold_take),
  .log_push           (log_push),
  .pop                (pop),
  .head_valid         (head_valid),
  .level              (level)
);
