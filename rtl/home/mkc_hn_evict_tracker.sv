// One eviction tracker: back-invalidation of a snoop filter victim for the request that needs its way.
module mkc_hn_evict_tracker
  import mkc_fabric_pkg::*;
  import mkc_home_pkg::*;
  import mkc_hn_tracker_pkg::*;
#(
  parameter int unsigned NUM_CPU_PORTS = 4
) (
  input  logic                   clk,
  input  logic                   rst_n,

  // PIPELINE
  input  logic                   start,          // load record naming this tracker for a victim
  input  mkc_hn_load_t           load,
  output mkc_hn_update_want_t    update_want,
  input  logic                   update_picked,
  input  logic                   update_taken,
  output logic                   released,       // victim way written invalid

  // SNOOP UNIT
  input  logic                   snoop_done_hit,
  input  mkc_hn_snoop_done_t     snoop_done,

  // MEMORY PORT
  output mkc_hn_mem_want_t       mem_want,
  input  logic                   mem_picked,
  input  logic                   mem_taken,
  input  logic                   write_done_hit,

  // TIMEOUTS
  input  mkc_hn_phases_t         timeout_hit,
  output mkc_hn_phases_t         timeout_taken,
  output mkc_hn_phases_t         phase_open,
  output mkc_hn_phases_t         phase_arm,

  // STATUS
  output mkc_hn_tracker_status_t status
);

  localparam mkc_hn_presence_t PORT_MASK = mkc_hn_port_mask(NUM_CPU_PORTS);

  mkc_hn_evict_state_e state_q;
  mkc_hn_evict_state_e state_d;
  mkc_hn_way_t         way_q;
  mkc_hn_way_t         way_d;
  logic                snoop_open_q;
  logic                snoop_open_d;
  logic                snoop_timed_q;
  logic                snoop_timed_d;
  mkc_hn_mem_want_t    mem_want_q;
  mkc_hn_mem_want_t    mem_want_d;
  logic                mem_open_q;
  logic                mem_open_d;
  logic                mem_issued_q;
  logic                mem_issued_d;
  logic                mem_timed_q;
  logic                mem_timed_d;
  logic                update_flight_q;
  logic                update_flight_d;
  mkc_hn_update_want_t update_q;
  mkc_hn_update_want_t update_d;
  logic                free_q;

  // NEXT STATE
  logic                done_event;
  logic                settled;
  logic                outstanding;
  logic                update_owed;
  logic                victim_held;

  assign victim_held = |(load.victim_entry.presence & PORT_MASK);

  always_comb begin
    state_d         = state_q;
    way_d           = way_q;
    snoop_open_d    = snoop_open_q;
    snoop_timed_d   = snoop_timed_q;
    mem_want_d      = mem_want_q;
    mem_open_d      = mem_open_q;
    mem_issued_d    = mem_issued_q;
    mem_timed_d     = mem_timed_q;
    update_flight_d = update_flight_q;
    update_d        = update_q;
    timeout_taken   = '0;
    phase_arm       = '0;
    settled         = 1'b0;

    // START
    // The pipeline queued the SnpUnique to every holder of the victim with this load.
    if (start && state_q == EVICT_IDLE) begin
      state_d         = victim_held ? EVICT_SNOOP : EVICT_UPDATE;
      way_d           = load.way;
      snoop_open_d    = victim_held;
      snoop_timed_d   = 1'b0;
      mem_want_d      = '0;
      mem_open_d      = 1'b0;
      mem_issued_d    = 1'b0;
      mem_timed_d     = 1'b0;
      update_flight_d = 1'b0;
      update_d        = '0;
      settled         = ~victim_held;
      phase_arm[PHASE_SNOOP] = victim_held;
    end

    // MEMORY
    if (mem_picked) begin
      mem_want_d.valid = 1'b0;
      mem_open_d       = 1'b1;
      mem_issued_d     = 1'b0;
    end
    if (mem_taken) begin
      mem_issued_d = 1'b1;
      phase_arm[PHASE_MEMORY] = 1'b1;
    end
    if (write_done_hit && mem_open_q) begin
      mem_open_d = 1'b0;
    end

    // SNOOP RESPONSES
    done_event = snoop_done_hit & snoop_open_q;
    if (done_event) begin
      snoop_open_d = 1'b0;
      if (!snoop_timed_q) begin
        settled = 1'b1;
        if (snoop_done.dirty) begin
          mem_want_d = '{valid: 1'b1, write: 1'b1, line: DBUF_OWN, merge: 1'b0, partial: 1'b0};
        end
      end
    end

    // TIMEOUTS
    // After a snoop timeout the way is still written invalid and handed on.
    timeout_taken[PHASE_SNOOP]  = timeout_hit[PHASE_SNOOP] & snoop_open_q & ~snoop_timed_q &
                                  ~done_event;
    timeout_taken[PHASE_MEMORY] = timeout_hit[PHASE_MEMORY] & mem_open_q & mem_issued_q &
                                  ~mem_timed_q & ~write_done_hit;
    if (timeout_taken[PHASE_SNOOP]) begin
      snoop_timed_d = 1'b1;
      settled       = 1'b1;
    end
    if (timeout_taken[PHASE_MEMORY]) begin
      mem_timed_d = 1'b1;
    end

    // INVALIDATION
    if (settled) begin
      update_d = '{valid: 1'b1, way: way_d, entry_valid: 1'b0, exclusive: 1'b0, presence: '0};
    end
    if (update_picked) begin
      update_d.valid  = 1'b0;
      update_flight_d = 1'b1;
    end
    if (update_taken) begin
      update_flight_d = 1'b0;
    end

    // PROGRESS
    outstanding = snoop_open_d | mem_want_d.valid | mem_open_d;
    update_owed = update_d.valid | update_flight_d;
    unique case (state_q)
      EVICT_SNOOP: begin
        if (settled) begin
          state_d = mem_want_d.valid ? EVICT_WRITE : EVICT_UPDATE;
        end
      end
      EVICT_WRITE: begin
        if (!mem_want_d.valid && !mem_open_d) begin
          state_d = update_owed ? EVICT_UPDATE : (outstanding ? EVICT_DRAIN : EVICT_IDLE);
        end
      end
      EVICT_UPDATE: begin
        if (!update_owed) begin
          state_d = outstanding ? EVICT_DRAIN : EVICT_IDLE;
        end
      end
      EVICT_DRAIN: begin
        if (!outstanding) begin
          state_d = EVICT_IDLE;
        end
      end
      default: ;
    endcase
  end

  // REGISTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q         <= EVICT_IDLE;
      way_q           <= '0;
      snoop_open_q    <= 1'b0;
      snoop_timed_q   <= 1'b0;
      mem_want_q      <= '0;
      mem_open_q      <= 1'b0;
      mem_issued_q    <= 1'b0;
      mem_timed_q     <= 1'b0;
      update_flight_q <= 1'b0;
      update_q        <= '0;
      free_q          <= 1'b0;
    end else begin
      state_q         <= state_d;
      way_q           <= way_d;
      snoop_open_q    <= snoop_open_d;
      snoop_timed_q   <= snoop_timed_d;
      mem_want_q      <= mem_want_d;
      mem_open_q      <= mem_open_d;
      mem_issued_q    <= mem_issued_d;
      mem_timed_q     <= mem_timed_d;
      update_flight_q <= update_flight_d;
      update_q        <= update_d;
      free_q          <= (state_q != EVICT_IDLE) & (state_d == EVICT_IDLE);
    end
  end

  // OUTPUTS
  assign update_want = update_q;
  assign mem_want    = mem_want_q;
  assign released    = update_taken & (state_q != EVICT_IDLE);

  assign phase_open[PHASE_SNOOP]     = snoop_open_q & ~snoop_timed_q;
  assign phase_open[PHASE_MEMORY]    = mem_open_q & mem_issued_q & ~mem_timed_q;
  assign phase_open[PHASE_REQUESTER] = 1'b0;

  assign status.busy          = (state_q != EVICT_IDLE);
  assign status.free          = free_q;
  assign status.bridge        = 1'b0;
  assign status.answered      = 1'b0;
  assign status.data_expected = 1'b0;
  assign status.ack_expected  = 1'b0;
  assign status.leave_chain   = 1'b0;
  assign status.read_live     = 1'b0;
  assign status.write_live    = mem_open_q & ~mem_timed_q;
  assign status.port          = NO_PORT;
  assign status.tag           = '0;

  // UNUSED FIELDS
  // An eviction has no requester, so its requester phase never opens.
  logic unused_fields;
  assign unused_fields = ^{load.valid, load.id, load.hit, load.entry, load.victim, load.evict_index,
                           load.victim_entry.valid, load.victim_entry.exclusive,
                           load.victim_entry.tag, snoop_done.valid, snoop_done.id,
                           snoop_done.kept, timeout_hit[PHASE_REQUESTER]};

endmodule
