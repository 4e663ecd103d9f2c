// Records private to the tracker unit and its state machines.
package mkc_hn_tracker_pkg;
  import mkc_fabric_pkg::*;
  import mkc_home_pkg::*;

  // TIMEOUT PHASES
  localparam int unsigned PHASES = 3;
  localparam int unsigned PHASE_SNOOP = 0;
  localparam int unsigned PHASE_MEMORY = 1;
  localparam int unsigned PHASE_REQUESTER = 2;
  localparam int unsigned DEADLINE_W = TIMEOUT_W + 2;  // tick counter, wraps

  typedef logic [PHASES-1:0] mkc_hn_phases_t;

  // BEATS
  // Per-beat flags are two wide in every build. Beat 1 is marked sent from the start at 512 bits.
  localparam int unsigned MAX_BEATS = 2;

  typedef logic [MAX_BEATS-1:0] mkc_hn_beats_t;

  // one tracker's memory burst, held until the command pick takes it
  typedef struct packed {
    logic              valid;
    logic              write;
    mkc_hn_dbuf_line_e line;
    logic              merge;
    logic              partial;
  } mkc_hn_mem_want_t;

  // one tracker's snoop filter update, held until the update pick takes it
  typedef struct packed {
    logic             valid;
    mkc_hn_way_t      way;
    logic             entry_valid;
    logic             exclusive;
    mkc_hn_presence_t presence;
  } mkc_hn_update_want_t;

  // what the unit needs to see of each tracker
  typedef struct packed {
    logic         busy;
    logic         free;               // pulse, the cycle after the tracker went idle
    logic         bridge;             // a transaction of the I/O port
    logic         answered;
    logic         data_expected;
    logic         ack_expected;
    logic         leave_chain;        // abandoned while waiting, asks to free
    logic         read_live;          // read burst outstanding and not timed out
    logic         write_live;
    mkc_hn_port_t port;
    mkc_tag_t     tag;
  } mkc_hn_tracker_status_t;

  localparam mkc_hn_beats_t BEATS_512 = 2'b01;
  localparam mkc_hn_beats_t BEATS_256 = 2'b11;

  function automatic mkc_hn_beats_t mkc_hn_beats_used(int unsigned data_width);
    return (data_width == 256) ? BEATS_256 : BEATS_512;
  endfunction

  // presence bit of a CPU port, none for the I/O port
  function automatic mkc_hn_presence_t mkc_hn_port_bit(mkc_hn_port_t port,
                                                       int unsigned num_cpu_ports);
    mkc_hn_presence_t port_bit;
    port_bit = '0;
    for (int unsigned p = 0; p < MAX_CPU_PORTS; p++) begin
      if (p < num_cpu_ports && port == mkc_hn_port_t'(p)) begin
        port_bit[p] = 1'b1;
      end
    end
    return port_bit;
  endfunction

  function automatic mkc_hn_presence_t mkc_hn_port_mask(int unsigned num_cpu_ports);
    mkc_hn_presence_t mask;
    mask = '0;
    for (int unsigned p = 0; p < MAX_CPU_PORTS; p++) begin
      mask[p] = (p < num_cpu_ports);
    end
    return mask;
  endfunction

endpackage
