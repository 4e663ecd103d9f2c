// One home tracker: a caching request or a bridge read from allocation to its end point.
module mkc_hn_home_tracker
  import mkc_fabric_pkg::*;
  import mkc_home_pkg::*;
  import mkc_hn_tracker_pkg::*;
#(
  parameter int unsigned DATA_WIDTH     = 512,
  parameter int unsigned NUM_CPU_PORTS  = 4,
  parameter int unsigned EVICT_TRACKERS = 4,
  localparam int unsigned EVICT_W       = (EVICT_TRACKERS > 1) ? $clog2(EVICT_TRACKERS) : 1
) (
  input  logic                      clk,
  input  logic                      rst_n,

  // PIPELINE
  input  logic                      alloc_hit,
  input  mkc_hn_alloc_t             alloc,
  input  logic                      load_hit,
  input  mkc_hn_load_t              load,
  input  logic [EVICT_TRACKERS-1:0] evict_released,  // victim way written invalid
  output mkc_hn_update_want_t       update_want,
  input  logic                      update_picked,
  input  logic                      update_taken,

  // INGRESS
  input  logic                      ack_hit,
  input  logic                      link_down,        // bridge transactions are abandoned
  input  logic                      leave_grant,      // may leave its chain this cycle

  // SNOOP UNIT
  input  logic                      snoop_done_hit,
  input  mkc_hn_snoop_done_t        snoop_done,
  input  mkc_hn_presence_t          snoop_pending,

  // DATA BUFFER
  input  logic                      written_hit,
  input  mkc_hn_dbuf_written_t      written,

  // MEMORY PORT
  output mkc_hn_mem_want_t          mem_want,
  input  logic                      mem_picked,
  input  logic                      mem_taken,
  input  logic                      beat_hit,
  input  mkc_hn_mem_beat_t          beat,
  input  logic                      read_done_hit,
  input  logic                      write_done_hit,
  input  mkc_fab_status_e           write_status,

  // EGRESS
  output mkc_hn_tx_want_t           want_q,
  input  logic                      grant_sent,
  input  logic                      completion_sent,
  input  logic                      data_sent,

  // TIMEOUTS
  input  mkc_hn_phases_t            timeout_hit,
  output mkc_hn_phases_t            timeout_taken,
  output mkc_hn_phases_t            phase_open,
  output mkc_hn_phases_t            phase_arm,

  // STATUS
  output mkc_hn_tracker_status_t    status
);

  localparam mkc_hn_beats_t BEATS_USED = mkc_hn_beats_used(DATA_WIDTH);
  localparam mkc_hn_presence_t PORT_MASK = mkc_hn_port_mask(NUM_CPU_PORTS);

  // RECORD
  mkc_hn_home_state_e            state_q;
  mkc_hn_home_state_e            state_d;
  mkc_hn_op_e                    op_q;
  mkc_hn_op_e                    op_d;
  mkc_hn_port_t                  port_q;
  mkc_hn_port_t                  port_d;
  mkc_tag_t                      tag_q;
  mkc_tag_t                      tag_d;
  mkc_hn_way_t                   way_q;
  mkc_hn_way_t                   way_d;
  mkc_hn_presence_t              presence_q;       // entry as the lookup found it
  mkc_hn_presence_t              presence_d;
  logic                          exclusive_q;
  logic                          exclusive_d;
  logic [EVICT_W-1:0]            evict_index_q;
  logic [EVICT_W-1:0]            evict_index_d;

  // FLOW
  logic                          data_flow_q;      // answered with data flits
  logic                          data_flow_d;
  logic                          as_unique_q;      // ReadUnique, or CleanUnique from a non-holder
  logic                          as_unique_d;
  logic                          upgrade_q;        // CleanUnique from a holder
  logic                          upgrade_d;
  logic                          alone_q;          // ReadShared with no other holder
  logic                          alone_d;
  logic                          snoop_shared_q;   // SnpShared to the owner
  logic                          snoop_shared_d;
  mkc_hn_presence_t              targets_q;
  mkc_hn_presence_t              targets_d;
  mkc_chi_state_e                grant_state_q;
  mkc_chi_state_e                grant_state_d;

  // SNOOP PHASE
  logic                          snoop_open_q;     // snoops sent, done not yet in
  logic                          snoop_open_d;
  logic                          snoop_timed_q;
  logic                          snoop_timed_d;
  logic                          dirty_q;
  logic                          dirty_d;
  mkc_hn_presence_t              kept_q;
  mkc_hn_presence_t              kept_d;
  mkc_hn_presence_t              missing_q;
  mkc_hn_presence_t              missing_d;

  // MEMORY
  mkc_hn_mem_want_t              mem_want_q;
  mkc_hn_mem_want_t              mem_want_d;
  logic                          read_asked_q;
  logic                          read_asked_d;
  logic                          mem_open_q;       // picked, last R beat or B not yet in
  logic                          mem_open_d;
  logic                          mem_issued_q;     // taken by the memory port
  logic                          mem_issued_d;
  logic                          mem_write_q;
  logic                          mem_write_d;
  logic                          mem_timed_q;
  logic                          mem_timed_d;

  // ANSWER
  logic                          send_q;           // flits may go
  logic                          send_d;
  mkc_hn_beats_t                 known_q;          // status of the row is final
  mkc_hn_beats_t                 known_d;
  mkc_hn_beats_t                 ready_q;          // row can be read for its flit
  mkc_hn_beats_t                 ready_d;
  mkc_hn_beats_t                 sent_q;
  mkc_hn_beats_t                 sent_d;
  mkc_fab_status_e [MAX_BEATS-1:0] beat_status_q;
  mkc_fab_status_e [MAX_BEATS-1:0] beat_status_d;
  logic                          grant_want_q;
  logic                          grant_want_d;
  logic                          grant_sent_q;
  logic                          grant_sent_d;
  logic                          data_in_q;
  logic                          data_in_d;
  logic                          completion_want_q;
  logic                          completion_want_d;
  mkc_fab_status_e               completion_status_q;
  mkc_fab_status_e               completion_status_d;
  logic                          answered_q;
  logic                          answered_d;
  logic                          ack_q;
  logic                          ack_d;

  // UPDATE
  logic                          update_asked_q;
  logic                          update_asked_d;
  logic                          update_flight_q;  // in the pick register
  logic                          update_flight_d;
  mkc_hn_update_want_t           update_q;
  mkc_hn_update_want_t           update_d;

  // LINK RESET AND END
  logic                          abandon_q;
  logic                          abandon_d;
  logic                          free_q;
  logic                          data_expected_q;
  logic                          ack_expected_q;
  mkc_hn_tx_want_t               want_d;

  // DECIDE
  // Taken from the load, or with an empty entry once the victim way is written invalid.
  mkc_hn_presence_t              requester_bit;
  mkc_hn_presence_t              decide_presence;
  logic                          decide_exclusive;
  logic                          decide_holder;
  mkc_hn_presence_t              decide_others;
  logic                          decide_any_others;
  logic                          decide_owner_other;
  logic                          decide;
  logic                          loading;
  logic                          is_read_shared;
  logic                          is_read_unique;
  logic                          is_clean_unique;
  logic                          is_write_back;
  logic                          is_evict;
  logic                          is_snapshot;
  logic                          is_nosnoop;
  logic                          needs_ack;

  assign requester_bit      = mkc_hn_port_bit(port_q, NUM_CPU_PORTS);
  assign loading            = (state_q == HOME_WAIT_LINE) | (state_q == HOME_LOOKUP);
  assign decide             = (load_hit & loading & ~load.victim) |
                              ((state_q == HOME_WAIT_EVICT) & evict_released[evict_index_q]);
  assign decide_presence    = (load_hit & load.hit) ? (load.entry.presence & PORT_MASK) : '0;
  assign decide_exclusive   = load_hit & load.hit & load.entry.exclusive;
  assign decide_holder      = |(decide_presence & requester_bit);
  assign decide_others      = decide_presence & ~requester_bit;
  assign decide_any_others  = |decide_others;
  assign decide_owner_other = decide_exclusive & decide_any_others;

  assign is_read_shared  = (op_q == HN_OP_READ_SHARED);
  assign is_read_unique  = (op_q == HN_OP_READ_UNIQUE);
  assign is_clean_unique = (op_q == HN_OP_CLEAN_UNIQUE);
  assign is_write_back   = (op_q == HN_OP_WRITE_BACK);
  assign is_evict        = (op_q == HN_OP_EVICT);
  assign is_snapshot     = (op_q == HN_OP_RD_SNAPSHOT);
  assign is_nosnoop      = (op_q == HN_OP_RD_NOSNOOP);
  assign needs_ack       = is_read_shared | is_read_unique | is_clean_unique;

  // NEXT STATE
  logic            bypass_taken;
  logic            done_event;
  logic            settled;          // snoop phase over this cycle, answered or timed out
  logic            no_data_answer;
  logic            update_due;
  logic            granted;
  logic            answer_known;
  logic            mem_busy;
  logic            outstanding;
  logic            decide_as_unique;
  logic            decide_upgrade;
  logic            decide_snoop_shared;
  logic            decide_snoop_unique;
  logic            decide_snoop_once;
  logic            decide_snoops;
  mkc_hn_presence_t gone;
  mkc_hn_presence_t remaining;
  logic            exclusive_left;
  mkc_hn_home_state_e finish_state;
  mkc_hn_beats_t   pending_beats;

  always_comb begin
    state_d             = state_q;
    op_d                = op_q;
    port_d              = port_q;
    tag_d               = tag_q;
    way_d               = way_q;
    presence_d          = presence_q;
    exclusive_d         = exclusive_q;
    evict_index_d       = evict_index_q;
    data_flow_d         = data_flow_q;
    as_unique_d         = as_unique_q;
    upgrade_d           = upgrade_q;
    alone_d             = alone_q;
    snoop_shared_d      = snoop_shared_q;
    targets_d           = targets_q;
    grant_state_d       = grant_state_q;
    snoop_open_d        = snoop_open_q;
    snoop_timed_d       = snoop_timed_q;
    dirty_d             = dirty_q;
    kept_d              = kept_q;
    missing_d           = missing_q;
    mem_want_d          = mem_want_q;
    read_asked_d        = read_asked_q;
    mem_open_d          = mem_open_q;
    mem_issued_d        = mem_issued_q;
    mem_write_d         = mem_write_q;
    mem_timed_d         = mem_timed_q;
    send_d              = send_q;
    known_d             = known_q;
    ready_d             = ready_q;
    sent_d              = sent_q;
    beat_status_d       = beat_status_q;
    grant_want_d        = grant_want_q;
    grant_sent_d        = grant_sent_q;
    data_in_d           = data_in_q;
    completion_want_d   = completion_want_q;
    completion_status_d = completion_status_q;
    answered_d          = answered_q;
    ack_d               = ack_q;
    update_asked_d      = update_asked_q;
    update_flight_d     = update_flight_q;
    update_d            = update_q;
    abandon_d           = abandon_q;
    timeout_taken       = '0;
    phase_arm           = '0;
    settled             = 1'b0;
    no_data_answer      = 1'b0;

    // ALLOCATION
    if (alloc_hit && state_q == HOME_IDLE) begin
      state_d             = alloc.waiting ? HOME_WAIT_LINE : HOME_LOOKUP;
      op_d                = alloc.op;
      port_d              = alloc.port;
      tag_d               = alloc.tag;
      presence_d          = '0;
      exclusive_d         = 1'b0;
      data_flow_d         = 1'b0;
      as_unique_d         = 1'b0;
      upgrade_d           = 1'b0;
      alone_d             = 1'b0;
      snoop_shared_d      = 1'b0;
      targets_d           = '0;
      grant_state_d       = CHI_STATE_S;
      snoop_open_d        = 1'b0;
      snoop_timed_d       = 1'b0;
      dirty_d             = 1'b0;
      kept_d              = '0;
      missing_d           = '0;
      mem_want_d          = '0;
      read_asked_d        = 1'b0;
      mem_open_d          = 1'b0;
      mem_issued_d        = 1'b0;
      mem_write_d         = 1'b0;
      mem_timed_d         = 1'b0;
      send_d              = 1'b0;
      known_d             = ~BEATS_USED;
      ready_d             = '0;
      sent_d              = ~BEATS_USED;
      beat_status_d       = '{default: FAB_OK};
      grant_want_d        = 1'b0;
      grant_sent_d        = 1'b0;
      data_in_d           = 1'b0;
      completion_want_d   = 1'b0;
      completion_status_d = FAB_OK;
      answered_d          = 1'b0;
      ack_d               = 1'b0;
      update_asked_d      = 1'b0;
      update_flight_d     = 1'b0;
      update_d            = '0;
      abandon_d           = 1'b0;
    end else if (alloc_hit && loading) begin
      // a waiter passing the hazard stage again
      state_d = alloc.waiting ? HOME_WAIT_LINE : HOME_LOOKUP;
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
    end
    bypass_taken = data_sent & ~want_q.data & want_q.data_bypass & beat_hit;
    if (data_sent && want_q.data) begin
      sent_d[want_q.data_beat]  = 1'b1;
      ready_d[want_q.data_beat] = 1'b0;
    end

    // MEMORY
    if (mem_picked) begin
      mem_want_d.valid = 1'b0;
      mem_open_d       = 1'b1;
      mem_issued_d     = 1'b0;
      mem_write_d      = mem_want_q.write;
    end
    if (mem_taken) begin
      mem_issued_d = 1'b1;
      phase_arm[PHASE_MEMORY] = 1'b1;
    end
    if (beat_hit && mem_open_q && !mem_write_q && !mem_timed_q && !abandon_q &&
        !known_q[beat.beat]) begin
      known_d[beat.beat]       = 1'b1;
      beat_status_d[beat.beat] = beat.status;
      if (bypass_taken) begin
        sent_d[beat.beat] = 1'b1;
      end else begin
        ready_d[beat.beat] = 1'b1;
      end
    end
    if (read_done_hit && mem_open_q && !mem_write_q) begin
      mem_open_d = 1'b0;
    end
    if (write_done_hit && mem_open_q && mem_write_q) begin
      mem_open_d = 1'b0;
      if (!mem_timed_q && is_write_back) begin
        completion_want_d   = 1'b1;
        completion_status_d = write_status;
      end
    end

    // The last flit out answers a read.
    if (data_flow_q && (&sent_d)) begin
      answered_d = 1'b1;
    end

    // SNOOP RESPONSES
    done_event = snoop_done_hit & snoop_open_q;
    if (done_event) begin
      snoop_open_d = 1'b0;
      if (!snoop_timed_q) begin
        settled = 1'b1;
        dirty_d = snoop_done.dirty;
        kept_d  = snoop_done.kept & PORT_MASK;
      end
    end

    // WRITEBACK DATA
    if (written_hit && written.source == DATA_SRC_WRITE_BACK && written.last && grant_sent_q) begin
      data_in_d = 1'b1;
    end

    // ACKNOWLEDGE
    if (ack_hit && ack_expected_q) begin
      ack_d = 1'b1;
    end

    // TIMEOUTS
    // A response in the cycle of its timeout wins.
    timeout_taken[PHASE_SNOOP]     = timeout_hit[PHASE_SNOOP] & snoop_open_q & ~snoop_timed_q &
                                     ~done_event;
    timeout_taken[PHASE_MEMORY]    = timeout_hit[PHASE_MEMORY] & mem_open_q & mem_issued_q &
                                     ~mem_timed_q & ~read_done_hit & ~write_done_hit;
    timeout_taken[PHASE_REQUESTER] = timeout_hit[PHASE_REQUESTER] &
                                     ((grant_sent_q & ~data_in_q & ~data_in_d) |
                                      (ack_expected_q & ~ack_d));
    if (timeout_taken[PHASE_SNOOP]) begin
      snoop_timed_d = 1'b1;
      missing_d     = snoop_pending & PORT_MASK;
      settled       = 1'b1;
    end
    if (timeout_taken[PHASE_MEMORY]) begin
      mem_timed_d = 1'b1;
    end
    no_data_answer = (timeout_taken[PHASE_SNOOP] | timeout_taken[PHASE_MEMORY]) & ~answered_q &
                     ~abandon_q;
    if (no_data_answer) begin
      if (data_flow_q) begin
        for (int unsigned b = 0; b < MAX_BEATS; b++) begin
          if (!sent_d[b]) begin
            known_d[b]       = 1'b1;
            ready_d[b]       = 1'b1;
            beat_status_d[b] = FAB_NONDATA_ERR;
          end
        end
        send_d = 1'b1;
      end else begin
        completion_want_d   = 1'b1;
        completion_status_d = FAB_NONDATA_ERR;
      end
    end

    // LINK RESET
    // A bridge read awaits no acknowledge, so it is abandoned as soon as the link is down.
    if (link_down && port_d == IO_PORT && state_d != HOME_IDLE) begin
      abandon_d = 1'b1;
    end

    // LOOKUP RESULT
    decide_as_unique    = is_read_unique | (is_clean_unique & ~decide_holder);
    decide_upgrade      = is_clean_unique & decide_holder;
    decide_snoop_shared = is_read_shared & decide_owner_other;
    decide_snoop_unique = (decide_as_unique | decide_upgrade) & decide_any_others;
    decide_snoop_once   = is_snapshot & decide_exclusive & (|decide_presence);
    decide_snoops       = decide_snoop_shared | decide_snoop_unique | decide_snoop_once;

    if (load_hit && loading) begin
      way_d = load.way;
      if (load.victim) begin
        state_d       = HOME_WAIT_EVICT;
        evict_index_d = EVICT_W'(load.evict_index);
        presence_d    = '0;
        exclusive_d   = 1'b0;
      end
    end

    if (decide) begin
      presence_d     = decide_presence;
      exclusive_d    = decide_exclusive;
      data_flow_d    = is_read_shared | decide_as_unique | is_snapshot | is_nosnoop;
      as_unique_d    = decide_as_unique;
      upgrade_d      = decide_upgrade;
      alone_d        = is_read_shared & ~decide_any_others;
      snoop_shared_d = decide_snoop_shared;
      targets_d      = decide_snoop_once ? decide_presence :
                       (decide_snoops ? decide_others : '0);
      grant_state_d  = (is_read_shared & decide_any_others) ? CHI_STATE_S : CHI_STATE_UC;

      if (decide_snoops) begin
        snoop_open_d = 1'b1;
        phase_arm[PHASE_SNOOP] = 1'b1;
      end

      // Every holder of a ReadUnique line but the owner is in S, so the read goes out with
      // the snoops when no other agent is unique.
      if (!abandon_d && ((is_read_shared & ~decide_owner_other) |
                         (decide_as_unique & ~decide_owner_other) |
                         (is_snapshot & ~decide_snoop_once) | is_nosnoop)) begin
        mem_want_d   = '{valid: 1'b1, write: 1'b0, line: DBUF_OWN, merge: 1'b0, partial: 1'b0};
        read_asked_d = 1'b1;
      end

      send_d = (is_read_shared & ~decide_owner_other) | (decide_as_unique & ~decide_any_others) |
               (is_snapshot & ~decide_snoop_once) | is_nosnoop;

      if ((decide_upgrade & ~decide_any_others) | is_evict | (is_write_back & ~decide_holder)) begin
        completion_want_d   = 1'b1;
        completion_status_d = FAB_OK;
      end
      if (is_write_back & decide_holder) begin
        grant_want_d = 1'b1;
      end

      // A WriteBack or Evict from a holder fixes the new presence at the lookup.
      if ((is_write_back | is_evict) & decide_holder) begin
        update_asked_d       = 1'b1;
        update_d.valid       = 1'b1;
        update_d.way         = way_d;
        update_d.presence    = decide_others;
        update_d.exclusive   = decide_exclusive & decide_any_others;
        update_d.entry_valid = decide_any_others;
      end

      if (abandon_d) begin
        state_d = decide_snoops ? HOME_SNOOP : HOME_DRAIN;
      end else if (is_write_back & decide_holder) begin
        state_d = HOME_WAIT_DATA;
      end else if ((decide_upgrade & ~decide_any_others) | is_evict | is_write_back) begin
        state_d = HOME_SEND;
      end else if (decide_snoops) begin
        state_d = HOME_SNOOP;
      end else begin
        state_d = HOME_READ;
      end
    end

    // SNOOP PHASE OVER
    if (settled && !abandon_d && !snoop_timed_d) begin
      if (snoop_shared_q) begin
        // The owner's dirty line goes to the requester and to memory.
        if (dirty_d) begin
          known_d    = '1;
          ready_d    = BEATS_USED;
          mem_want_d = '{valid: 1'b1, write: 1'b1, line: DBUF_OWN, merge: 1'b0, partial: 1'b0};
        end else begin
          mem_want_d   = '{valid: 1'b1, write: 1'b0, line: DBUF_OWN, merge: 1'b0, partial: 1'b0};
          read_asked_d = 1'b1;
        end
        send_d = 1'b1;
      end else if (upgrade_q) begin
        completion_want_d   = 1'b1;
        completion_status_d = FAB_OK;
      end else begin
        if (dirty_d) begin
          known_d       = '1;
          ready_d       = BEATS_USED & ~sent_d;
          beat_status_d = '{default: FAB_OK};
          if (as_unique_q) begin
            grant_state_d = CHI_STATE_UD;
          end
        end else if (!read_asked_q) begin
          mem_want_d   = '{valid: 1'b1, write: 1'b0, line: DBUF_OWN, merge: 1'b0, partial: 1'b0};
          read_asked_d = 1'b1;
        end
        send_d = 1'b1;
      end
    end

    if (abandon_d) begin
      mem_want_d.valid  = mem_want_d.valid & mem_want_d.write;
      send_d            = 1'b0;
      grant_want_d      = 1'b0;
      completion_want_d = 1'b0;
    end

    // FILTER UPDATE
    // The new presence is fixed once the snoops are over and the status of the answer is
    // final. Snooped agents leave the entry, except an owner that kept S and agents still
    // silent at a timeout. The requester is listed only when no flit carries a non-data error,
    // except that a failed upgrade leaves it in S.
    answer_known = upgrade_d | (&known_d);
    granted      = upgrade_d ? ~snoop_timed_d :
                   ~(((beat_status_d[0] == FAB_NONDATA_ERR) & BEATS_USED[0]) |
                     ((beat_status_d[1] == FAB_NONDATA_ERR) & BEATS_USED[1]));
    update_due   = ~update_asked_q & needs_ack & (data_flow_d | upgrade_d) & ~abandon_d &
                   (~snoop_open_d | snoop_timed_d) & answer_known;

    if (snoop_shared_d) begin
      gone = snoop_timed_d ? '0 : (targets_d & ~kept_d);
    end else begin
      gone = snoop_timed_d ? (targets_d & ~missing_d) : targets_d;
    end
    remaining      = presence_d & ~gone;
    exclusive_left = exclusive_d & (~(|targets_d) | (|(targets_d & missing_d)));

    if (update_due) begin
      update_asked_d = 1'b1;
      update_d.valid = 1'b1;
      update_d.way   = way_d;
      if (granted && (as_unique_d || upgrade_d)) begin
        update_d.presence  = requester_bit;
        update_d.exclusive = 1'b1;
      end else if (granted) begin
        update_d.presence  = remaining | requester_bit;
        update_d.exclusive = alone_d;
      end else if (upgrade_d) begin
        update_d.presence  = remaining;
        update_d.exclusive = exclusive_left;
      end else begin
        update_d.presence  = remaining & ~requester_bit;
        update_d.exclusive = exclusive_left;
      end
      update_d.entry_valid = |update_d.presence;
      update_d.exclusive   = update_d.exclusive & update_d.entry_valid;
    end
    if (update_picked) begin
      update_d.valid  = 1'b0;
      update_flight_d = 1'b1;
    end
    if (update_taken) begin
      update_flight_d = 1'b0;
    end

    // PROGRESS
    mem_busy     = mem_want_d.valid | mem_open_d;
    outstanding  = snoop_open_d | mem_busy;
    finish_state = (update_d.valid | update_flight_d) ? HOME_UPDATE :
                   (outstanding ? HOME_DRAIN : HOME_IDLE);

    unique case (state_q)
      HOME_WAIT_LINE: begin
        if (abandon_d && leave_grant && !load_hit && !alloc_hit) begin
          state_d = HOME_IDLE;
        end
      end
      HOME_LOOKUP: begin
        // The pipeline drops a bridge lookup while the link is down.
        if (abandon_d && !load_hit) begin
          state_d = HOME_IDLE;
        end
      end
      HOME_SNOOP: begin
        if (abandon_d) begin
          state_d = finish_state;
        end else if (settled) begin
          state_d = (snoop_timed_d | upgrade_q | dirty_d) ? HOME_SEND : HOME_READ;
        end
      end
      HOME_READ, HOME_SEND: begin
        if (abandon_d) begin
          state_d = finish_state;
        end else if (answered_d) begin
          state_d = needs_ack ? HOME_WAIT_ACK : finish_state;
        end else if (&known_d) begin
          state_d = HOME_SEND;
        end
      end
      HOME_WAIT_DATA: begin
        if (data_in_d) begin
          mem_want_d = '{valid: 1'b1, write: 1'b1, line: DBUF_OWN, merge: 1'b0, partial: 1'b0};
          state_d    = HOME_WRITE;
        end
      end
      HOME_WRITE: begin
        if (completion_want_d) begin
          state_d = HOME_SEND;
        end
      end
      HOME_WAIT_ACK: begin
        if (ack_d && (!mem_busy || mem_timed_d)) begin
          state_d = finish_state;
        end
      end
      HOME_UPDATE: begin
        if (!update_d.valid && !update_flight_d) begin
          state_d = outstanding ? HOME_DRAIN : HOME_IDLE;
        end
      end
      HOME_DRAIN: begin
        if (!outstanding && !update_d.valid && !update_flight_d) begin
          state_d = HOME_IDLE;
        end
      end
      default: ;
    endcase

    // REQUESTER PHASE
    if (needs_ack && answered_d && !answered_q) begin
      phase_arm[PHASE_REQUESTER] = 1'b1;
    end

    // WANTS
    pending_beats           = ready_d & ~sent_d & BEATS_USED;
    want_d                  = '0;
    want_d.port             = port_d;
    want_d.tag              = tag_d;
    want_d.grant            = grant_want_d & (state_d != HOME_IDLE);
    want_d.completion       = completion_want_d & (state_d != HOME_IDLE);
    want_d.completion_status = completion_status_d;
    want_d.data             = send_d & (|pending_beats) & (state_d != HOME_IDLE);
    want_d.data_beat        = ~pending_beats[0];
    want_d.data_status      = beat_status_d[want_d.data_beat];
    want_d.data_state       = (want_d.data_status == FAB_NONDATA_ERR) ? CHI_STATE_S : grant_state_d;
    want_d.data_bypass      = send_d & ~want_d.data & mem_open_d & ~mem_write_d & ~mem_timed_d &
                              (|(~known_d & BEATS_USED)) & (state_d != HOME_IDLE);
  end

  // REGISTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q             <= HOME_IDLE;
      op_q                <= HN_OP_READ_SHARED;
      port_q              <= NO_PORT;
      tag_q               <= '0;
      way_q               <= '0;
      presence_q          <= '0;
      exclusive_q         <= 1'b0;
      evict_index_q       <= '0;
      data_flow_q         <= 1'b0;
      as_unique_q         <= 1'b0;
      upgrade_q           <= 1'b0;
      alone_q             <= 1'b0;
      snoop_shared_q      <= 1'b0;
      targets_q           <= '0;
      grant_state_q       <= CHI_STATE_S;
      snoop_open_q        <= 1'b0;
      snoop_timed_q       <= 1'b0;
      dirty_q             <= 1'b0;
      kept_q              <= '0;
      missing_q           <= '0;
      mem_want_q          <= '0;
      read_asked_q        <= 1'b0;
      mem_open_q          <= 1'b0;
      mem_issued_q        <= 1'b0;
      mem_write_q         <= 1'b0;
      mem_timed_q         <= 1'b0;
      send_q              <= 1'b0;
      known_q             <= '1;
      ready_q             <= '0;
      sent_q              <= '1;
      beat_status_q       <= '{default: FAB_OK};
      grant_want_q        <= 1'b0;
      grant_sent_q        <= 1'b0;
      data_in_q           <= 1'b0;
      completion_want_q   <= 1'b0;
      completion_status_q <= FAB_OK;
      answered_q          <= 1'b0;
      ack_q               <= 1'b0;
      update_asked_q      <= 1'b0;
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
      port_q              <= port_d;
      tag_q               <= tag_d;
      way_q               <= way_d;
      presence_q          <= presence_d;
      exclusive_q         <= exclusive_d;
      evict_index_q       <= evict_index_d;
      data_flow_q         <= data_flow_d;
      as_unique_q         <= as_unique_d;
      upgrade_q           <= upgrade_d;
      alone_q             <= alone_d;
      snoop_shared_q      <= snoop_shared_d;
      targets_q           <= targets_d;
      grant_state_q       <= grant_state_d;
      snoop_open_q        <= snoop_open_d;
      snoop_timed_q       <= snoop_timed_d;
      dirty_q             <= dirty_d;
      kept_q              <= kept_d;
      missing_q           <= missing_d;
      mem_want_q          <= mem_want_d;
      read_asked_q        <= read_asked_d;
      mem_open_q          <= mem_open_d;
      mem_issued_q        <= mem_issued_d;
      mem_write_q         <= mem_write_d;
      mem_timed_q         <= mem_timed_d;
      send_q              <= send_d;
      known_q             <= known_d;
      ready_q             <= ready_d;
      sent_q              <= sent_d;
      beat_status_q       <= beat_status_d;
      grant_want_q        <= grant_want_d;
      grant_sent_q        <= grant_sent_d;
      data_in_q           <= data_in_d;
      completion_want_q   <= completion_want_d;
      completion_status_q <= completion_status_d;
      answered_q          <= answered_d;
      ack_q               <= ack_d;
      update_asked_q      <= update_asked_d;
      update_flight_q     <= update_flight_d;
      update_q            <= update_d;
      abandon_q           <= abandon_d;
      free_q              <= (state_q != HOME_IDLE) & (state_d == HOME_IDLE);
      data_expected_q     <= grant_sent_d & ~data_in_d & (state_d != HOME_IDLE);
      ack_expected_q      <= needs_ack & answered_d & ~ack_d & (state_d != HOME_IDLE);
      want_q              <= want_d;
    end
  end

  // OUTPUTS
  assign update_want = update_q;
  assign mem_want    = mem_want_q;

  assign phase_open[PHASE_SNOOP]     = snoop_open_q & ~snoop_timed_q;
  assign phase_open[PHASE_MEMORY]    = mem_open_q & mem_issued_q & ~mem_timed_q;
  assign phase_open[PHASE_REQUESTER] = (grant_sent_q & ~data_in_q) | ack_expected_q;

  assign status.busy          = (state_q != HOME_IDLE);
  assign status.free          = free_q;
  assign status.bridge        = (state_q != HOME_IDLE) & (port_q == IO_PORT);
  assign status.answered      = answered_q;
  assign status.data_expected = data_expected_q;
  assign status.ack_expected  = ack_expected_q;
  assign status.leave_chain   = (state_q == HOME_WAIT_LINE) & abandon_q;
  assign status.read_live     = mem_open_q & ~mem_write_q & ~mem_timed_q;
  assign status.write_live    = mem_open_q & mem_write_q & ~mem_timed_q;
  assign status.port          = port_q;
  assign status.tag           = tag_q;

  // UNUSED FIELDS
  // The victim entry belongs to the eviction tracker.
  logic unused_fields;
  assign unused_fields = ^{load.id, load.victim_entry, load.valid, alloc.valid, alloc.id,
                           snoop_done.valid, snoop_done.id, written.valid, written.id,
                           written.line, written.poison, beat.valid, beat.id, beat.last};

endmodule
