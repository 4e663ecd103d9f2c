// One bridge write tracker: grant, data, snoops, completion, acknowledge and memory write.
module mkc_hn_write_tracker
  import mkc_fabric_pkg::*;
  import mkc_home_pkg::*;
  import mkc_hn_tracker_pkg::*;
#(
  parameter int unsigned NUM_CPU_PORTS = 4
) (
  input  logic                   clk,
  input  logic                   rst_n,

  // PIPELINE
  input  logic                   alloc_hit,
  input  mkc_hn_alloc_t          alloc,
  input  logic                   load_hit,
  input  mkc_hn_load_t           load,
  output mkc_hn_update_want_t    update_want,
  input  logic                   update_picked,
  input  logic                   update_taken,

  // INGRESS
  input  logic                   ack_hit,
  input  logic                   ack_commit,
  input  logic                   link_abort,
  input  logic                   link_down,
  input  logic                   leave_grant,    // may leave its chain this cycle

  // SNOOP UNIT
  input  logic                   snoop_done_hit,
  input  mkc_hn_snoop_done_t     snoop_done,
  input  mkc_hn_presence_t       snoop_pending,

  // DATA BUFFER
  input  logic                   written_hit,
  input  mkc_hn_dbuf_written_t   written,

  // MEMORY PORT
  output mkc_hn_mem_want_t       mem_want,
  input  logic                   mem_picked,
  input  logic                   mem_taken,
  input  logic                   write_done_hit,

  // EGRESS
  output mkc_hn_tx_want_t        want_q,
  input  logic                   grant_sent,
  input  logic                   completion_sent,

  // TIMEOUTS
  input  mkc_hn_phases_t         timeout_hit,
  output mkc_hn_phases_t         timeout_taken,
  output mkc_hn_phases_t         phase_open,
  output mkc_hn_phases_t         phase_arm,

  // STATUS
  output mkc_hn_tracker_status_t status
);

  localparam mkc_hn_presence_t PORT_MASK = mkc_hn_port_mask(NUM_CPU_PORTS);

  // RECORD
  mkc_hn_io_write_state_e state_q;
  mkc_hn_io_write_state_e state_d;
  mkc_hn_op_e             op_q;
  mkc_hn_op_e             op_d;
  mkc_tag_t               tag_q;
  mkc_tag_t               tag_d;
  mkc_hn_way_t            way_q;
  mkc_hn_way_t            way_d;
  mkc_hn_presence_t       presence_q;
  mkc_hn_presence_t       presence_d;
  logic                   exclusive_q;
  logic                   exclusive_d;

  // SNOOP PHASE
  logic                   snoop_open_q;
  logic                   snoop_open_d;
  logic                   snoop_timed_q;
  logic                   snoop_timed_d;
  logic                   dirty_q;           // the old line holds the owner's data
  logic                   dirty_d;

  // DATA AND ANSWER
  logic                   grant_want_q;
  logic                   grant_want_d;
  logic                   grant_sent_q;
  logic                   grant_sent_d;
  logic                   data_in_q;
  logic                   data_in_d;
  logic                   completion_want_q;
  logic                   completion_want_d;
  mkc_fab_status_e        completion_status_q;
  mkc_fab_status_e        completion_status_d;
  logic                   answered_q;
  logic                   answered_d;
  logic                   ack_q;
  logic                   ack_d;
  logic                   commit_q;
  logic                   commit_d;

  // MEMORY
  mkc_hn_mem_want_t       mem_want_q;
  mkc_hn_mem_want_t       mem_want_d;
  logic                   mem_open_q;
  logic                   mem_open_d;
  logic                   mem_issued_q;
  logic                   mem_issued_d;
  logic                   mem_timed_q;
  logic                   mem_timed_d;

  // UPDATE
  logic                   update_flight_q;
  logic                   update_flight_d;
  mkc_hn_update_want_t    update_q;
  mkc_hn_update_want_t    update_d;

  // LINK RESET AND END
  logic                   abandon_q;
  logic                   abandon_d;
  logic                   free_q;
  logic                   data_expected_q;
  logic                   ack_expected_q;
  mkc_hn_tx_want_t        want_d;

  // NEXT STATE
  logic                   loading;
  logic                   snooping;
  logic                   done_event;
  logic                   settled;
  logic                   roll_back;
  logic                   outstanding;
  mkc_hn_presence_t       load_presence;
  mkc_hn_io_write_state_e finish_state;

  assign loading       = (state_q == IOW_WAIT_LINE) | (state_q == IOW_LOOKUP);
  assign load_presence = load.hit ? (load.entry.presence & PORT_MASK) : '0;
  assign snooping      = (op_q != HN_OP_WR_NOSNOOP) & (|load_presence);

  always_comb begin
    state_d             = state_q;
    op_d                = op_q;
    tag_d               = tag_q;
    way_d               = way_q;
    presence_d          = presence_q;
    exclusive_d         = exclusive_q;
    snoop_open_d        = snoop_open_q;
    snoop_timed_d       = snoop_timed_q;
    dirty_d             = dirty_q;
    grant_want_d        = grant_want_q;
    grant_sent_d        = grant_sent_q;
    data_in_d           = data_in_q;
    completion_want_d   = completion_want_q;
    completion_status_d = completion_status_q;
    answered_d          = answered_q;
    ack_d               = ack_q;
    commit_d            = commit_q;
    mem_want_d          = mem_want_q;
    mem_open_d          = mem_open_q;
    mem_issued_d        = mem_issued_q;
    mem_timed_d         = mem_timed_q;
    update_flight_d     = update_flight_q;
    update_d            = update_q;
    abandon_d           = abandon_q;
    timeout_taken       = '0;
    phase_arm           = '0;
    settled             = 1'b0;
    roll_back           = 1'b0;

    // ALLOCATION
    // The grant is asked for at once, whether the line is free or not.
    if (alloc_hit && state_q == IOW_IDLE) begin
      state_d             = alloc.waiting ? IOW_WAIT_LINE : IOW_LOOKUP;
      op_d                = alloc.op;
      tag_d               = alloc.tag;
      presence_d          = '0;
      exclusive_d         = 1'b0;
      snoop_open_d        = 1'b0;
      snoop_timed_d       = 1'b0;
      dirty_d             = 1'b0;
      grant_want_d        = 1'b1;
      grant_sent_d        = 1'b0;
      data_in_d           = 1'b0;
      completion_want_d   = 1'b0;
      completion_status_d = FAB_OK;
      answered_d          = 1'b0;
      ack_d               = 1'b0;
      commit_d            = 1'b0;
      mem_want_d          = '0;
      mem_open_d          = 1'b0;
      mem_issued_d        = 1'b0;
      mem_timed_d         = 1'b0;
      update_flight_d     = 1'b0;
      update_d            = '0;
      abandon_d           = 1'b0;
    end else if (alloc_hit && loading) begin
      state_d = alloc.waiting ? IOW_WAIT_LINE : IOW_LOOKUP;
    end

    // EGRESS
    if (grant_sent) begin
      grant_want_d = 1'b0;
      grant_sent_d = 1'b1;
      phase_arm[PHASE_REQUESTER] = 1'b1;
    end
    if (completion_sent) begin
      completion_want_d = 1'b0;
      answered_d        = 1'b1;
      phase_arm[PHASE_REQUESTER] = 1'b1;
    end

    // WRITE DATA
    if (written_hit && written.source == DATA_SRC_IO_WRITE && written.line == DBUF_OWN &&
        written.last && grant_sent_q && !abandon_q) begin
      data_in_d = 1'b1;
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
        dirty_d = snoop_done.dirty;
      end
    end

    // ACKNOWLEDGE
    // An acknowledge already received is carried out whatever the link does.
    if (ack_hit && ack_expected_q) begin
      ack_d    = 1'b1;
      commit_d = ack_commit;
    end

    // TIMEOUTS
    timeout_taken[PHASE_SNOOP]     = timeout_hit[PHASE_SNOOP] & snoop_open_q & ~snoop_timed_q &
                                     ~done_event;
    timeout_taken[PHASE_MEMORY]    = timeout_hit[PHASE_MEMORY] & mem_open_q & mem_issued_q &
                                     ~mem_timed_q & ~write_done_hit;
    timeout_taken[PHASE_REQUESTER] = timeout_hit[PHASE_REQUESTER] &
                                     ((grant_sent_q & ~data_in_q & ~data_in_d & ~abandon_q) |
                                      (ack_expected_q & ~ack_d));
    if (timeout_taken[PHASE_SNOOP]) begin
      snoop_timed_d = 1'b1;
      settled       = 1'b1;
      if (!answered_q) begin
        completion_status_d = FAB_NONDATA_ERR;
      end
    end
    if (timeout_taken[PHASE_MEMORY]) begin
      mem_timed_d = 1'b1;
    end

    // LINK RESET
    // A write that waits for its acknowledge is abandoned only once the acknowledges queued
    // before the link reset are applied, and every other write as soon as the link is down.
    if ((link_abort || (link_down && !ack_expected_q)) && state_d != IOW_IDLE && !ack_d) begin
      abandon_d = 1'b1;
    end

    // LOOKUP RESULT
    // Only the line is held from here on. A write-no-snoop ignores the entry.
    if (load_hit && loading) begin
      way_d       = load.way;
      presence_d  = snooping ? load_presence : '0;
      exclusive_d = snooping & load.entry.exclusive;
      if (snooping) begin
        snoop_open_d = 1'b1;
        phase_arm[PHASE_SNOOP] = 1'b1;
        state_d = IOW_SNOOP;
      end else begin
        state_d = IOW_WAIT_DATA;
      end
    end

    // FILTER UPDATE
    // The entry is freed once every holder has answered. Agents silent at a timeout stay.
    if (settled) begin
      update_d.valid       = 1'b1;
      update_d.way         = way_d;
      update_d.presence    = snoop_timed_d ? (presence_d & snoop_pending & PORT_MASK) : '0;
      update_d.exclusive   = exclusive_d & (|update_d.presence);
      update_d.entry_valid = |update_d.presence;
    end
    if (update_picked) begin
      update_d.valid  = 1'b0;
      update_flight_d = 1'b1;
    end
    if (update_taken) begin
      update_flight_d = 1'b0;
    end

    // PROGRESS
    unique case (state_q)
      IOW_WAIT_LINE: begin
        if (abandon_d && leave_grant && !load_hit && !alloc_hit) begin
          state_d = IOW_IDLE;
        end
      end
      IOW_LOOKUP: begin
        // The pipeline drops a bridge lookup while the link is down.
        if (abandon_d && !load_hit) begin
          state_d = IOW_IDLE;
        end
      end
      IOW_SNOOP: begin
        if (settled) begin
          state_d   = IOW_WAIT_DATA;
          roll_back = abandon_d;
        end
      end
      IOW_WAIT_DATA: begin
        roll_back = abandon_d;
      end
      IOW_WAIT_ACK: begin
        if (ack_d) begin
          // The acknowledge picks the line that memory gets, or none.
          if (commit_d) begin
            mem_want_d.valid   = 1'b1;
            mem_want_d.write   = 1'b1;
            mem_want_d.line    = DBUF_OWN;
            mem_want_d.merge   = (op_q == HN_OP_WR_PARTIAL) & dirty_d;
            mem_want_d.partial = ~mem_want_d.merge;
            state_d            = IOW_WRITE;
          end else begin
            roll_back = 1'b1;
          end
        end else begin
          roll_back = abandon_d;
        end
      end
      default: ;
    endcase

    // An abort, or the link reset before the acknowledge, restores the previous contents.
    // Memory still holds them unless a snoop moved dirty data into the old line.
    outstanding  = snoop_open_d | mem_open_d;
    finish_state = (update_d.valid | update_flight_d) ? IOW_UPDATE :
                   (outstanding ? IOW_DRAIN : IOW_IDLE);
    if (roll_back) begin
      completion_want_d = 1'b0;
      if (dirty_d) begin
        mem_want_d = '{valid: 1'b1, write: 1'b1, line: DBUF_OLD, merge: 1'b0, partial: 1'b0};
        state_d    = IOW_WRITE;
      end else begin
        state_d = finish_state;
      end
    end

    // The completion needs the data in, the line held and every snoop answered.
    if (state_d == IOW_WAIT_DATA && data_in_d && !abandon_d) begin
      completion_want_d = 1'b1;
      state_d           = IOW_WAIT_ACK;
    end

    unique case (state_q)
      IOW_WRITE: begin
        if (!mem_want_d.valid && !mem_open_d) begin
          state_d = finish_state;
        end
      end
      IOW_UPDATE: begin
        if (!update_d.valid && !update_flight_d) begin
          state_d = outstanding ? IOW_DRAIN : IOW_IDLE;
        end
      end
      IOW_DRAIN: begin
        if (!outstanding && !update_d.valid && !update_flight_d) begin
          state_d = IOW_IDLE;
        end
      end
      default: ;
    endcase

    if (abandon_d) begin
      grant_want_d      = 1'b0;
      completion_want_d = 1'b0;
    end

    // WANTS
    want_d                   = '0;
    want_d.port              = IO_PORT;
    want_d.tag               = tag_d;
    want_d.grant             = grant_want_d & (state_d != IOW_IDLE);
    want_d.completion        = completion_want_d & (state_d != IOW_IDLE);
    want_d.completion_status = completion_status_d;
  end

  // REGISTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q             <= IOW_IDLE;
      op_q                <= HN_OP_WR_FULL;
      tag_q               <= '0;
      way_q               <= '0;
      presence_q          <= '0;
      exclusive_q         <= 1'b0;
      snoop_open_q        <= 1'b0;
      snoop_timed_q       <= 1'b0;
      dirty_q             <= 1'b0;
      grant_want_q        <= 1'b0;
      grant_sent_q        <= 1'b0;
      data_in_q           <= 1'b0;
      completion_want_q   <= 1'b0;
      completion_status_q <= FAB_OK;
      answered_q          <= 1'b0;
      ack_q               <= 1'b0;
      commit_q            <= 1'b0;
      mem_want_q          <= '0;
      mem_open_q          <= 1'b0;
      mem_issued_q        <= 1'b0;
      mem_timed_q         <= 1'b0;
      update_flight_q     <= 1'b0;
      update_q            <= '0;
      abandon_q           <= 1'b0;
      free_q              <= 1'b0;
      data_expected_q     <= 1'b0;
      ack_expected_q      <= 1'b0;
      want_q              <= '0;
    end else begin
      state_q             <= state_d;
      op_q                <= op_d;
      tag_q               <= tag_d;
      way_q               <= way_d;
      presence_q          <= presence_d;
      exclusive_q         <= exclusive_d;
      snoop_open_q        <= snoop_open_d;
      snoop_timed_q       <= snoop_timed_d;
      dirty_q             <= dirty_d;
      grant_want_q        <= grant_want_d;
      grant_sent_q        <= grant_sent_d;
      data_in_q           <= data_in_d;
      completion_want_q   <= completion_want_d;
      completion_status_q <= completion_status_d;
      answered_q          <= answered_d;
      ack_q               <= ack_d;
      commit_q            <= commit_d;
      mem_want_q          <= mem_want_d;
      mem_open_q          <= mem_open_d;
      mem_issued_q        <= mem_issued_d;
      mem_timed_q         <= mem_timed_d;
      update_flight_q     <= update_flight_d;
      update_q            <= update_d;
      abandon_q           <= abandon_d;
      free_q              <= (state_q != IOW_IDLE) & (state_d == IOW_IDLE);
      data_expected_q     <= grant_sent_d & ~data_in_d & ~abandon_d & (state_d != IOW_IDLE);
      ack_expected_q      <= answered_d & ~ack_d & ~abandon_d & (state_d != IOW_IDLE);
      want_q              <= want_d;
    end
  end

  // OUTPUTS
  assign update_want = update_q;
  assign mem_want    = mem_want_q;

  assign phase_open[PHASE_SNOOP]     = snoop_open_q & ~snoop_timed_q;
  assign phase_open[PHASE_MEMORY]    = mem_open_q & mem_issued_q & ~mem_timed_q;
  assign phase_open[PHASE_REQUESTER] = (grant_sent_q & ~data_in_q & ~abandon_q) | ack_expected_q;

  assign status.busy          = (state_q != IOW_IDLE);
  assign status.free          = free_q;
  assign status.bridge        = (state_q != IOW_IDLE);
  assign status.answered      = answered_q;
  assign status.data_expected = data_expected_q;
  assign status.ack_expected  = ack_expected_q;
  assign status.leave_chain   = (state_q == IOW_WAIT_LINE) & abandon_q;
  assign status.read_live     = 1'b0;
  assign status.write_live    = mem_open_q & ~mem_timed_q;
  assign status.port          = IO_PORT;
  assign status.tag           = tag_q;

  // UNUSED FIELDS
  logic unused_fields;
  assign unused_fields = ^{load.id, load.valid, load.victim, load.evict_index, load.victim_entry,
                           load.entry.valid, load.entry.tag, alloc.valid, alloc.id, alloc.port,
                           snoop_done.valid, snoop_done.id, snoop_done.kept, written.valid,
                           written.id, written.poison};

endmodule
