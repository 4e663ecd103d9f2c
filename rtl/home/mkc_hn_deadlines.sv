// Timeout wheel over every tracker and phase, one tracker visited per cycle.
module mkc_hn_deadlines
  import mkc_home_pkg::*;
  import mkc_hn_tracker_pkg::*;
#(
  parameter int unsigned NUM_TRACKERS = 132,
  localparam int unsigned INDEX_W     = $clog2(NUM_TRACKERS)
) (
  input  logic                 clk,
  input  logic                 rst_n,
  input  logic [TIMEOUT_W-1:0] snoop_timeout,
  input  logic [TIMEOUT_W-1:0] memory_timeout,
  input  logic [TIMEOUT_W-1:0] requester_timeout,
  input  mkc_hn_phases_t       phase_arm [NUM_TRACKERS],   // phase opens, deadline taken now
  input  mkc_hn_phases_t       phase_open [NUM_TRACKERS],
  input  mkc_hn_phases_t       slot_free,                  // room for a record of the phase
  output logic                 fire_valid,
  output logic [INDEX_W-1:0]   fire_index,
  output mkc_hn_phases_t       fire_phases
);

  typedef logic [DEADLINE_W-1:0] deadline_t;

  // A deadline has passed when now minus deadline lands in the lower half of the range.
  function automatic logic deadline_passed(deadline_t now, deadline_t deadline);
    deadline_t difference;
    difference = now - deadline;
    return ~difference[DEADLINE_W-1];
  endfunction

  // TICKS
  logic [TICK_SHIFT-1:0] prescale_q;
  deadline_t             tick_q;
  deadline_t             tick_next;

  assign tick_next = tick_q + deadline_t'(&prescale_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prescale_q <= '0;
      tick_q     <= '0;
    end else begin
      prescale_q <= prescale_q + 1'b1;
      tick_q     <= tick_next;
    end
  end

  // DEADLINE BASES
  // Two ticks are added to the register value, because the phase opens anywhere inside the
  // current tick and a visit may find it up to one tracker round late.
  logic [TIMEOUT_W-1:0] timeout [PHASES];
  deadline_t            base_q [PHASES];
  mkc_hn_phases_t       enable_q;

  assign timeout[PHASE_SNOOP]     = snoop_timeout;
  assign timeout[PHASE_MEMORY]    = memory_timeout;
  assign timeout[PHASE_REQUESTER] = requester_timeout;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= '0;
      base_q   <= '{default: '0};
    end else begin
      for (int unsigned p = 0; p < PHASES; p++) begin
        enable_q[p] <= (timeout[p] != '0);
        base_q[p]   <= tick_next + deadline_t'(timeout[p]) + deadline_t'(2);
      end
    end
  end

  // PER TRACKER
  // The deadlines are reset so that they are built as flops. Several trackers can arm in one
  // cycle, which a RAM with one write port could not take.
  deadline_t      deadline_q [NUM_TRACKERS][PHASES];
  mkc_hn_phases_t armed_q [NUM_TRACKERS];
  mkc_hn_phases_t fired_q [NUM_TRACKERS];
  logic           deliver;

  for (genvar i = 0; i < NUM_TRACKERS; i++) begin : g_tracker
    logic delivered;

    assign delivered = deliver & (fire_index == INDEX_W'(i));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        deadline_q[i] <= '{default: '0};
        armed_q[i]    <= '0;
        fired_q[i]    <= '0;
      end else begin
        for (int unsigned p = 0; p < PHASES; p++) begin
          if (phase_arm[i][p]) begin
            deadline_q[i][p] <= base_q[p];
            armed_q[i][p]    <= enable_q[p];
            fired_q[i][p]    <= 1'b0;
          end else if (delivered && fire_phases[p]) begin
            fired_q[i][p] <= 1'b1;
          end
        end
      end
    end
  end

  // VISIT
  // The compare is registered. A phase armed in the visit cycle, or while the delivery waits
  // for a slot, is skipped, because the deadline that was compared belongs to the phase
  // before. A tracker never closes and reopens one phase in a single cycle.
  logic [INDEX_W-1:0] scan_q;
  mkc_hn_phases_t     due_d;
  logic               visit_valid_q;
  logic [INDEX_W-1:0] visit_index_q;
  mkc_hn_phases_t     visit_due_q;
  mkc_hn_phases_t     rearmed_q;
  logic               hold;
  logic               fire_any;

  always_comb begin
    for (int unsigned p = 0; p < PHASES; p++) begin
      due_d[p] = phase_open[scan_q][p] & armed_q[scan_q][p] & ~fired_q[scan_q][p] &
                 ~phase_arm[scan_q][p] & deadline_passed(tick_q, deadline_q[scan_q][p]);
    end
  end

  assign fire_phases = visit_due_q & phase_open[visit_index_q] & ~rearmed_q &
                       {PHASES{visit_valid_q}};
  assign fire_any    = |fire_phases;
  assign deliver     = fire_any & ((fire_phases & ~slot_free) == '0);
  assign hold        = fire_any & ~deliver;
  assign fire_valid  = deliver;
  assign fire_index  = visit_index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_q        <= '0;
      visit_valid_q <= 1'b0;
      visit_index_q <= '0;
      visit_due_q   <= '0;
      rearmed_q     <= '0;
    end else if (hold) begin
      rearmed_q <= rearmed_q | phase_arm[visit_index_q];
    end else begin
      scan_q        <= (scan_q == INDEX_W'(NUM_TRACKERS - 1)) ? '0 : scan_q + 1'b1;
      visit_valid_q <= 1'b1;
      visit_index_q <= scan_q;
      visit_due_q   <= due_d;
      rearmed_q     <= '0;
    end
  end

endmodule
