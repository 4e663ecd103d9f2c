// Cross-agent coherence checker of the home. The reference model calls it at the
// points where an agent's copy of a line changes, and the agent models may add
// their own loads and stores through agent_load() and agent_store().
//
//   granted(agent, line, state, data, poison, data_valid)   read data handed out
//   upgraded(agent, line)                                   CleanUnique completed OK
//   release_requested(agent, line)                          WriteBack or Evict accepted
//   released(agent, line, written, data)                    WriteBack or Evict completed
//   denied(agent, line)                                     read answered with non-data error
//   snooped(agent, line)                                    snoop at the agent's port
//   snoop_answered(agent, line, kind, shared, data)         snoop response taken
//   snoop_data(agent, line, data, poison)                   snoop data line complete
//   listing_kept(agent, line)                               filter still lists an agent that gave the line up
//   data_lost(line)                                         dirty snoop data dropped after a timeout
//   memory_written(line, data, mask, no_snoop)              bridge write reached memory
//   agent_store(agent, line, data, mask)                    store into the agent's copy
//   agent_load(agent, line, data)                           hit in the agent's copy
//   reset()                                                 main reset
//   final_check()                                           end of test

typedef enum int {
  COH_I,
  COH_S,
  COH_UC,
  COH_UD
} mkc_hn_coh_state_e;

class mkc_hn_coh_line;
  mkc_hn_coh_state_e state[MKC_HN_REF_MAX_AGENTS];
  bit                dirty[MKC_HN_REF_MAX_AGENTS];      // copy newer than memory
  bit                releasing[MKC_HN_REF_MAX_AGENTS];  // WriteBack or Evict not yet served
  bit                stale_allowed[MKC_HN_REF_MAX_AGENTS];  // copy predates a no-snoop write
  bit                listed[MKC_HN_REF_MAX_AGENTS];  // listed after a timed-out snoop, may be snooped in I
  mkc_hn_ref_data_t  copy[MKC_HN_REF_MAX_AGENTS];
  bit                copy_valid[MKC_HN_REF_MAX_AGENTS];
  mkc_hn_ref_data_t  snoop_copy[MKC_HN_REF_MAX_AGENTS];  // copy when the last snoop arrived
  bit                snoop_dirty[MKC_HN_REF_MAX_AGENTS];
  mkc_hn_ref_data_t  committed = '0;
  mkc_hn_ref_mask_t  committed_known = '0;                  // byte mask
endclass

class mkc_hn_coherence;
  int               num_agents;
  bit               quiet;
  int               errors;
  string            first_error = "";
  longint           cycle;
  mkc_hn_coh_line   lines[longint];

  function new(int num_agents);
    this.num_agents = num_agents;
  endfunction

  function void fail(string text);
    errors++;
    if (first_error == "") first_error = text;
    if (!quiet) $display("ERROR: cycle %0d: coherence: %s", cycle, text);
  endfunction

  function mkc_hn_coh_line line_of(longint line);
    if (!lines.exists(line)) begin
      mkc_hn_coh_line entry = new();
      for (int agent = 0; agent < MKC_HN_REF_MAX_AGENTS; agent++) entry.state[agent] = COH_I;
      lines[line] = entry;
    end
    return lines[line];
  endfunction

  function void reset();
    lines.delete();
  endfunction

  // A byte differs when both sides know it and the values disagree.
  function bit differs(mkc_hn_ref_data_t left, mkc_hn_ref_data_t right, mkc_hn_ref_mask_t known);
    mkc_hn_ref_data_t bits = mkc_hn_ref_byte_bits(known);
    return ((left ^ right) & bits) != '0;
  endfunction

  // INVARIANTS
  function void check_owners(longint line);
    mkc_hn_coh_line entry = line_of(line);
    int unique_count = 0;
    int shared_count = 0;
    for (int agent = 0; agent < num_agents; agent++) begin
      if (entry.state[agent] inside {COH_UC, COH_UD}) unique_count++;
      if (entry.state[agent] == COH_S) shared_count++;
    end
    if (unique_count > 1)
      fail($sformatf("line 0x%0h held unique by %0d agents", line, unique_count));
    if (unique_count == 1 && shared_count > 0) begin
      fail($sformatf("line 0x%0h held unique by one agent and shared by %0d", line, shared_count));
    end
  endfunction

  function void take_committed(mkc_hn_coh_line entry, mkc_hn_ref_data_t data);
    entry.committed = data;
    entry.committed_known = '1;
  endfunction

  // HOME EVENTS
  function void granted(int agent, longint line, mkc_chi_state_e state, mkc_hn_ref_data_t data,
                        bit data_valid);
    mkc_hn_coh_line entry = line_of(line);
    bit stale = differs(data, entry.committed, entry.committed_known);
    if (data_valid && !entry.stale_allowed[agent] && stale) begin
      fail($sformatf("line 0x%0h: agent %0d granted stale data", line, agent));
    end
    if (data_valid && entry.committed_known != '1) begin
      entry.committed = (entry.committed & mkc_hn_ref_byte_bits(entry.committed_known))
          | (data & ~mkc_hn_ref_byte_bits(entry.committed_known));
      entry.committed_known = '1;
    end
    case (state)
      CHI_STATE_UD: entry.state[agent] = COH_UD;
      CHI_STATE_UC: entry.state[agent] = COH_UC;
      default:      entry.state[agent] = COH_S;
    endcase
    entry.dirty[agent] = state == CHI_STATE_UD;
    entry.copy[agent] = data;
    entry.copy_valid[agent] = data_valid;
    entry.stale_allowed[agent] = 0;
    entry.listed[agent] = 0;
    check_owners(line);
  endfunction

  function void upgraded(int agent, longint line);
    mkc_hn_coh_line entry = line_of(line);
    if (entry.state[agent] != COH_S) begin
      fail($sformatf("line 0x%0h: agent %0d upgraded from outside S", line, agent));
    end
    entry.state[agent] = COH_UC;
    check_owners(line);
  endfunction

  function void denied(int agent, longint line);
    mkc_hn_coh_line entry = line_of(line);
    entry.state[agent] = COH_I;
    entry.dirty[agent] = 0;
    entry.copy_valid[agent] = 0;
  endfunction

  function void release_requested(int agent, longint line);
    mkc_hn_coh_line entry = line_of(line);
    entry.releasing[agent] = 1;
  endfunction

  function void released(int agent, longint line, bit written, mkc_hn_ref_data_t data);
    mkc_hn_coh_line entry = line_of(line);
    if (written) begin
      bit changed = differs(data, entry.copy[agent], '1);
      if (entry.copy_valid[agent] && entry.dirty[agent] && changed) begin
        fail($sformatf("line 0x%0h: agent %0d wrote back other data than it held", line, agent));
      end
      take_committed(entry, data);
    end else if (entry.dirty[agent] && entry.state[agent] != COH_I) begin
      fail($sformatf("line 0x%0h: agent %0d gave up a dirty line without writing it", line, agent));
    end
    entry.state[agent] = COH_I;
    entry.dirty[agent] = 0;
    entry.copy_valid[agent] = 0;
    entry.releasing[agent] = 0;
  endfunction

  function void snooped(int agent, longint line);
    mkc_hn_coh_line entry = line_of(line);
    if (entry.state[agent] == COH_I && !entry.releasing[agent] && !entry.listed[agent]) begin
      fail($sformatf("line 0x%0h: agent %0d snooped without holding the line", line, agent));
    end
    entry.listed[agent] = 0;
    entry.snoop_copy[agent]  = entry.copy[agent];
    entry.snoop_dirty[agent] = entry.copy_valid[agent] && entry.dirty[agent];
  endfunction

  function void snoop_answered(int agent, longint line, mkc_chi_rxreq_e kind, bit shared, bit data);
    mkc_hn_coh_line entry = line_of(line);
    // SnpOnce leaves the line with the agent, which may store to it in the cycle the snoop
    // arrives, so its answer is held against the dirty state of the snoop's arrival.
    bit dirty = (kind == CHI_SNP_ONCE) ? entry.snoop_dirty[agent] : entry.dirty[agent];
    if (dirty && entry.state[agent] != COH_I && !data) begin
      fail($sformatf("line 0x%0h: agent %0d answered a snoop without its dirty data", line, agent));
    end
    case (kind)
      CHI_SNP_SHARED: begin
        entry.state[agent] = shared && entry.state[agent] != COH_I ? COH_S : COH_I;
        entry.dirty[agent] = 0;
      end
      CHI_SNP_UNIQUE: begin
        entry.state[agent] = COH_I;
        entry.dirty[agent] = 0;
      end
      default: ;
    endcase
    if (entry.state[agent] == COH_I) entry.copy_valid[agent] = 0;
    check_owners(line);
  endfunction

  function void snoop_data(int agent, longint line, mkc_hn_ref_data_t data);
    mkc_hn_coh_line entry = line_of(line);
    // An agent that keeps the line may store to it before its snoop data leaves, so the data
    // is held against the copy of the snoop's arrival.
    if (entry.snoop_dirty[agent] && differs(data, entry.snoop_copy[agent], '1)) begin
      fail($sformatf("line 0x%0h: snoop data of agent %0d differs from its copy", line, agent));
    end

    // A store after a SnpOnce, which leaves the line dirty at the agent, stays the latest value.
    if (entry.state[agent] != COH_I && entry.copy_valid[agent]
        && differs(entry.copy[agent], data, '1)) begin
      return;
    end
    take_committed(entry, data);
  endfunction

  function void memory_written(longint line, mkc_hn_ref_data_t data, mkc_hn_ref_mask_t mask,
                               bit no_snoop);
    mkc_hn_coh_line entry = line_of(line);
    mkc_hn_ref_data_t bits = mkc_hn_ref_byte_bits(mask);
    entry.committed = (entry.committed & ~bits) | (data & bits);
    entry.committed_known |= mask;
    if (no_snoop) begin
      for (int agent = 0; agent < num_agents; agent++) begin
        if (entry.state[agent] != COH_I) entry.stale_allowed[agent] = 1;
      end
    end
  endfunction

  function void listing_kept(int agent, longint line);
    mkc_hn_coh_line entry = line_of(line);
    entry.listed[agent] = 1;
  endfunction

  // The latest value of the line went with the dropped data, so any value may follow.
  function void data_lost(longint line);
    mkc_hn_coh_line entry = line_of(line);
    entry.committed_known = '0;
  endfunction

  // A memory value learned from a read of a line nobody has written yet.
  function void memory_read(longint line, mkc_hn_ref_data_t data, mkc_hn_ref_mask_t mask);
    mkc_hn_coh_line entry = line_of(line);
    mkc_hn_ref_mask_t fresh = mask & ~entry.committed_known;
    mkc_hn_ref_data_t bits = mkc_hn_ref_byte_bits(fresh);
    entry.committed = (entry.committed & ~bits) | (data & bits);
    entry.committed_known |= fresh;
  endfunction

  // AGENT EVENTS
  function void agent_store(int agent, longint line, mkc_hn_ref_data_t data,
                            mkc_hn_ref_mask_t mask);
    mkc_hn_coh_line entry = line_of(line);
    mkc_hn_ref_data_t bits = mkc_hn_ref_byte_bits(mask);
    if (!(entry.state[agent] inside {COH_UC, COH_UD})) begin
      fail($sformatf("line 0x%0h: agent %0d stores without unique ownership", line, agent));
      return;
    end
    entry.state[agent] = COH_UD;
    entry.dirty[agent] = 1;
    entry.copy[agent] = (entry.copy[agent] & ~bits) | (data & bits);
    entry.committed = (entry.committed & ~bits) | (data & bits);
    entry.committed_known |= mask;
  endfunction

  function void agent_load(int agent, longint line, mkc_hn_ref_data_t data);
    mkc_hn_coh_line entry = line_of(line);
    bit stale = differs(data, entry.committed, entry.committed_known);
    if (entry.state[agent] == COH_I) begin
      fail($sformatf("line 0x%0h: agent %0d hits on a line it does not hold", line, agent));
    end else if (entry.copy_valid[agent] && !entry.stale_allowed[agent] && stale) begin
      fail($sformatf("line 0x%0h: agent %0d hits on stale data", line, agent));
    end
  endfunction

  function void final_check();
    foreach (lines[line]) check_owners(line);
  endfunction
endclass
