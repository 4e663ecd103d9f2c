// Self-test of the home reference model on hand-written flows, legal and broken.
module tb_home_ref;
  import mkc_fabric_pkg::*;
  import mkc_hn_ref_test_pkg::*;

  localparam longint LINE = 42'h1000;
  localparam longint VICTIM = 42'h100;  // set 0 of a four-set filter
  localparam longint OTHER = 42'h104;  // set 0 as well
  localparam mkc_hn_ref_mask_t PARTIAL = 64'h0000_FF00_0000_FFFF;  // bytes 0 to 15 and 40 to 47
  localparam int NUM_FLOWS = 27;

  string flow_names[NUM_FLOWS] = '{
      "read_shared_alone",
      "read_shared_owned_data",
      "read_shared_owned_clean",
      "read_shared_shared",
      "read_unique_shared",
      "read_unique_owned",
      "clean_unique_holder",
      "clean_unique_non_holder",
      "write_back_holder",
      "write_back_non_holder",
      "write_back_crossing",
      "evict_holder",
      "evict_non_holder",
      "read_snapshot_owned",
      "read_snapshot_memory",
      "read_no_snoop",
      "write_full",
      "write_partial_clean",
      "write_partial_dirty",
      "write_no_snoop",
      "commit_full_dirty",
      "abort_dirty",
      "abort_clean",
      "eviction",
      "line_order_reversed",
      "line_order_arrival",
      "retry_and_link_reset"
  };
  int flow_variants[NUM_FLOWS] = '{3, 3, 2, 2, 3, 3, 3, 2, 3, 1, 1, 2, 1, 3, 2, 2, 3, 2, 3, 1, 1, 2,
                                   1, 2, 1, 1, 5};

  // DATA
  // Every byte differs from its neighbours, so a row or byte taken from the wrong
  // place shows.
  function automatic mkc_hn_ref_data_t pattern(byte base);
    mkc_hn_ref_data_t data;
    for (int index = 0; index < LINE_BYTES; index++) data[8*index+:8] = base + 8'(3 * index);
    return data;
  endfunction

  function automatic mkc_hn_ref_data_t select_bytes(
      mkc_hn_ref_data_t masked, mkc_hn_ref_data_t other, mkc_hn_ref_mask_t mask);
    mkc_hn_ref_data_t data;
    for (int index = 0; index < LINE_BYTES; index++) begin
      data[8*index+:8] = mask[index] ? masked[8*index+:8] : other[8*index+:8];
    end
    return data;
  endfunction

  function automatic int home_id(int index);
    return index;
  endfunction

  function automatic int write_id(int index);
    return 128 + index;
  endfunction

  function automatic int evict_id(int index);
    return 256 + index;
  endfunction

  // SETUP SEQUENCES
  function automatic void unique_clean(mkc_hn_ref_script s, int port, int tag, longint line, int id,
                                       mkc_hn_ref_data_t data);
    s.request(port, CHI_READ_SHARED, tag, line);
    s.memory_read(id, line, data);
    s.read_data(port, tag, CHI_STATE_UC, data);
    s.ack(port, tag);
  endfunction

  function automatic void join_shared(mkc_hn_ref_script s, int port, int tag, longint line, int id,
                                      int owner, mkc_hn_ref_data_t data);
    s.request(port, CHI_READ_SHARED, tag, line);
    s.snoop(owner, CHI_SNP_SHARED, id, line);
    s.snoop_response(owner, id, 1, 0);
    s.memory_read(id, line, data);
    s.read_data(port, tag, CHI_STATE_S, data);
    s.ack(port, tag);
  endfunction

  // FLOWS
  // Variant 0 is the legal sequence. Every other variant breaks it once and must be
  // rejected.
  function automatic mkc_hn_ref_script run_flow(int flow, int width, int variant);
    mkc_hn_ref_script s;
    mkc_hn_ref_data_t a = pattern(8'hA0);
    mkc_hn_ref_data_t b = pattern(8'hB1);
    mkc_hn_ref_data_t c = pattern(8'hC2);
    mkc_hn_ref_data_t d = pattern(8'hD3);
    mkc_hn_ref_data_t e = pattern(8'hE4);
    if (flow == 23) s = new(width, 4, variant == 1 ? 2 : 1);
    else if (flow == 26) s = new(width, 1024, 8, 8);
    else s = new(width);
    s.model.memory_preload(LINE, a, 0);
    case (flow)
      0: begin  // ReadShared, no other holder: memory data as UC
        s.request(0, CHI_READ_SHARED, 1, LINE);
        if (variant == 3) s.read_data(0, 1, CHI_STATE_UC, a);
        s.memory_read(home_id(0), LINE, a);
        s.read_data(0, 1, variant == 2 ? CHI_STATE_S : CHI_STATE_UC, variant == 1 ? b : a);
        s.ack(0, 1);
      end
      1: begin  // ReadShared, owner returns dirty data: written to memory, S to both
        unique_clean(s, 1, 1, LINE, home_id(1), a);
        s.request(0, CHI_READ_SHARED, 2, LINE);
        if (variant != 1) begin
          s.snoop(1, CHI_SNP_SHARED, home_id(0), LINE);
          s.snoop_response(1, home_id(0), 1, 1);
          s.snoop_data(1, home_id(0), d);
        end
        if (variant == 3) s.memory_read(home_id(0), LINE, a);
        else if (variant != 1) s.memory_write(home_id(0), LINE, d);
        s.read_data(0, 2, variant == 2 ? CHI_STATE_UC : CHI_STATE_S, d);
        s.ack(0, 2);
        s.request(2, CHI_READ_UNIQUE, 3, LINE);
        s.snoop(0, CHI_SNP_UNIQUE, home_id(2), LINE);
        s.snoop(1, CHI_SNP_UNIQUE, home_id(2), LINE);
        s.snoop_response(0, home_id(2), 0, 0);
        s.snoop_response(1, home_id(2), 0, 0);
        s.memory_read(home_id(2), LINE, d);
        s.read_data(2, 3, CHI_STATE_UC, d);
        s.ack(2, 3);
      end
      2: begin  // ReadShared, owner clean: memory read after its response
        unique_clean(s, 1, 1, LINE, home_id(1), a);
        s.request(0, CHI_READ_SHARED, 2, LINE);
        s.snoop(1, CHI_SNP_SHARED, home_id(0), LINE);
        if (variant == 1) s.ar(home_id(0), LINE);
        s.snoop_response(1, home_id(0), 0, 0);
        if (variant == 2) s.memory_write(home_id(0), LINE, a);
        else begin
          if (variant != 1) s.ar(home_id(0), LINE);
          s.r(home_id(0), a);
        end
        s.read_data(0, 2, CHI_STATE_S, a);
        s.ack(0, 2);
      end
      3: begin  // ReadShared, shared: no snoop, S
        unique_clean(s, 1, 1, LINE, home_id(1), a);
        join_shared(s, 2, 2, LINE, home_id(2), 1, a);
        s.request(0, CHI_READ_SHARED, 3, LINE);
        if (variant == 1) begin
          s.snoop(1, CHI_SNP_SHARED, home_id(0), LINE);
          s.snoop_response(1, home_id(0), 1, 0);
        end
        s.memory_read(home_id(0), LINE, a);
        s.read_data(0, 3, variant == 2 ? CHI_STATE_UC : CHI_STATE_S, a);
        s.ack(0, 3);
      end
      4: begin  // ReadUnique over two sharers: SnpUnique to both, early read, UC
        unique_clean(s, 1, 1, LINE, home_id(1), a);
        join_shared(s, 2, 2, LINE, home_id(2), 1, a);
        s.request(0, CHI_READ_UNIQUE, 3, LINE);
        s.snoop(1, CHI_SNP_UNIQUE, home_id(0), LINE);
        if (variant != 1) s.snoop(2, CHI_SNP_UNIQUE, home_id(0), LINE);
        s.ar(home_id(0), LINE);
        s.snoop_response(1, home_id(0), 0, 0);
        s.r(home_id(0), a);
        if (variant == 3) s.read_data(0, 3, CHI_STATE_UC, a);
        if (variant != 1) s.snoop_response(2, home_id(0), 0, 0);
        if (variant != 3) s.read_data(0, 3, variant == 2 ? CHI_STATE_UD : CHI_STATE_UC, a);
        s.ack(0, 3);
      end
      5: begin  // ReadUnique, owner returns data: UD, no memory access
        unique_clean(s, 1, 1, LINE, home_id(1), a);
        s.request(0, CHI_READ_UNIQUE, 2, LINE);
        s.snoop(1, CHI_SNP_UNIQUE, home_id(0), LINE);
        s.snoop_response(1, home_id(0), 0, 1);
        s.snoop_data(1, home_id(0), d);
        if (variant == 1) s.memory_read(home_id(0), LINE, a);
        s.read_data(0, 2, variant == 2 ? CHI_STATE_UC : CHI_STATE_UD, variant == 3 ? a : d);
        s.ack(0, 2);
        s.request(2, CHI_READ_SHARED, 3, LINE);
        s.snoop(0, CHI_SNP_SHARED, home_id(2), LINE);
        s.snoop_response(0, home_id(2), 1, 1);
        s.snoop_data(0, home_id(2), e);
        s.memory_write(home_id(2), LINE, e);
        s.read_data(2, 3, CHI_STATE_S, e);
        s.ack(2, 3);
      end
      6: begin  // CleanUnique from a holder: SnpUnique to the other sharer, completion
        unique_clean(s, 0, 1, LINE, home_id(0), a);
        join_shared(s, 1, 2, LINE, home_id(1), 0, a);
        s.request(0, CHI_CLEAN_UNIQUE, 3, LINE);
        if (variant != 1) s.snoop(1, CHI_SNP_UNIQUE, home_id(0), LINE);
        if (variant == 2) s.completion(0, 3);
        if (variant != 1) s.snoop_response(1, home_id(0), 0, 0);
        if (variant == 3) s.memory_read(home_id(0), LINE, a);
        if (variant != 2) s.completion(0, 3);
        s.ack(0, 3);
      end
      7: begin  // CleanUnique from a non-holder: as ReadUnique
        unique_clean(s, 1, 1, LINE, home_id(1), a);
        join_shared(s, 2, 2, LINE, home_id(2), 1, a);
        s.request(0, CHI_CLEAN_UNIQUE, 3, LINE);
        s.snoop(1, CHI_SNP_UNIQUE, home_id(0), LINE);
        s.snoop(2, CHI_SNP_UNIQUE, home_id(0), LINE);
        s.snoop_response(1, home_id(0), 0, 0);
        s.snoop_response(2, home_id(0), 0, 0);
        if (variant == 1) s.completion(0, 3);
        else begin
          s.memory_read(home_id(0), LINE, a);
          s.read_data(0, 3, variant == 2 ? CHI_STATE_S : CHI_STATE_UC, a);
        end
        s.ack(0, 3);
      end
      8: begin  // WriteBack from a holder: grant, full-line write, completion after B
        unique_clean(s, 0, 1, LINE, home_id(0), a);
        s.request(0, CHI_WRITE_BACK, 2, LINE);
        s.dbgrant(0, 2);
        s.writeback_data(0, 2, e, 8'h02);
        s.aw(home_id(0), LINE);
        s.w(variant == 2 ? a : e, variant == 3 ? 64'h0000_0000_FFFF_FFFF : '1, 8'h02);
        if (variant == 1) s.completion(0, 2);
        s.b(home_id(0));
        if (variant != 1) s.completion(0, 2);
        s.request(1, CHI_READ_SHARED, 3, LINE);
        s.memory_read(home_id(1), LINE, e, 8'h02);
        s.read_data(1, 3, CHI_STATE_UC, e, 8'h02);
        s.ack(1, 3);
      end
      9: begin  // WriteBack from a non-holder: completion, no grant
        s.request(0, CHI_WRITE_BACK, 2, LINE);
        if (variant == 1) s.dbgrant(0, 2);
        s.completion(0, 2);
      end
      10: begin  // WriteBack crossed by a ReadUnique that takes the dirty line first
        unique_clean(s, 0, 1, LINE, home_id(0), a);
        s.request(0, CHI_WRITE_BACK, 2, LINE);
        s.request(1, CHI_READ_UNIQUE, 3, LINE);
        s.snoop(0, CHI_SNP_UNIQUE, home_id(1), LINE);
        s.snoop_response(0, home_id(1), 0, 1);
        s.snoop_data(0, home_id(1), d);
        s.read_data(1, 3, CHI_STATE_UD, d);
        s.ack(1, 3);
        if (variant == 1) s.dbgrant(0, 2);
        s.completion(0, 2);
      end
      11: begin  // Evict from a holder: completion, the entry is freed
        unique_clean(s, 0, 1, LINE, home_id(0), a);
        s.request(0, CHI_EVICT, 2, LINE);
        if (variant == 1) begin
          s.snoop(0, CHI_SNP_UNIQUE, home_id(0), LINE);
          s.snoop_response(0, home_id(0), 0, 0);
        end
        s.completion(0, 2, variant == 2 ? 1 : 0);
        s.request(1, CHI_READ_SHARED, 3, LINE);
        s.memory_read(home_id(1), LINE, a);
        s.read_data(1, 3, CHI_STATE_UC, a);
        s.ack(1, 3);
      end
      12: begin  // Evict from a non-holder
        s.request(0, CHI_EVICT, 2, LINE);
        if (variant == 1) s.dbgrant(0, 2);
        s.completion(0, 2);
      end
      13: begin  // read-snapshot of an owned line: SnpOnce, data forwarded, owner stays dirty
        unique_clean(s, 1, 1, LINE, home_id(1), a);
        s.io_request(FAB_RD_SNAPSHOT, 70, LINE);
        s.snoop(1, variant == 2 ? CHI_SNP_SHARED : CHI_SNP_ONCE, home_id(0), LINE);
        s.snoop_response(1, home_id(0), 1, 1);
        s.snoop_data(1, home_id(0), d);
        if (variant == 1) s.memory_write(home_id(0), LINE, d);
        s.io_read_data(70, variant == 3 ? a : d);
        s.request(2, CHI_READ_SHARED, 3, LINE);
        s.snoop(1, CHI_SNP_SHARED, home_id(2), LINE);
        s.snoop_response(1, home_id(2), 1, 1);
        s.snoop_data(1, home_id(2), d);
        s.memory_write(home_id(2), LINE, d);
        s.read_data(2, 3, CHI_STATE_S, d);
        s.ack(2, 3);
      end
      14: begin  // read-snapshot with no owner: memory
        s.io_request(FAB_RD_SNAPSHOT, 70, LINE);
        if (variant == 1) begin
          s.snoop(1, CHI_SNP_ONCE, home_id(0), LINE);
          s.snoop_response(1, home_id(0), 0, 0);
        end
        s.memory_read(home_id(0), LINE, a);
        s.io_read_data(70, variant == 2 ? b : a);
      end
      15: begin  // read-no-snoop returns memory even while an agent holds newer data
        unique_clean(s, 1, 1, LINE, home_id(1), a);
        s.io_request(FAB_RD_SNAPSHOT, 70, LINE);
        s.snoop(1, CHI_SNP_ONCE, home_id(0), LINE);
        s.snoop_response(1, home_id(0), 1, 1);
        s.snoop_data(1, home_id(0), d);
        s.io_read_data(70, d);
        s.io_request(FAB_RD_NOSNOOP, 71, LINE);
        if (variant == 1) begin
          s.snoop(1, CHI_SNP_ONCE, home_id(0), LINE);
          s.snoop_response(1, home_id(0), 1, 1);
          s.snoop_data(1, home_id(0), d);
        end
        s.memory_read(home_id(0), LINE, a);
        s.io_read_data(71, variant == 2 ? d : a);
      end
      16: begin  // write-full over a clean owner: SnpUnique, commit writes the new line
        unique_clean(s, 1, 1, LINE, home_id(1), a);
        s.io_request(FAB_WR_FULL, 3, LINE);
        s.io_dbgrant(3);
        if (variant == 3) s.io_completion(3);
        s.io_write_data(3, c);
        if (variant != 2) begin
          s.snoop(1, CHI_SNP_UNIQUE, write_id(0), LINE);
          s.snoop_response(1, write_id(0), 0, 0);
        end
        if (variant != 3) s.io_completion(3);
        if (variant == 1) s.aw(write_id(0), LINE);
        s.io_ack(3, 1);
        if (variant != 1) s.aw(write_id(0), LINE);
        s.w(c);
        s.b(write_id(0));
        s.request(0, CHI_READ_SHARED, 4, LINE);
        s.memory_read(home_id(0), LINE, c);
        s.read_data(0, 4, CHI_STATE_UC, c);
        s.ack(0, 4);
      end
      17: begin  // write-partial, old line empty: masked bytes, poison of masked chunks only
        s.io_request(FAB_WR_PARTIAL, 3, LINE);
        s.io_dbgrant(3);
        s.io_write_data(3, c, PARTIAL, 8'h81);
        s.io_completion(3);
        s.io_ack(3, 1);
        s.aw(write_id(0), LINE);
        s.w(c, variant == 1 ? '1 : PARTIAL, variant == 2 ? 8'h81 : 8'h01);
        s.b(write_id(0));
        s.request(0, CHI_READ_SHARED, 4, LINE);
        s.memory_read(home_id(0), LINE, select_bytes(c, a, PARTIAL), 8'h01);
        s.read_data(0, 4, CHI_STATE_UC, select_bytes(c, a, PARTIAL), 8'h01);
        s.ack(0, 4);
      end
      18: begin  // write-partial over dirty data: merged line, every strobe, merged poison
        unique_clean(s, 1, 1, LINE, home_id(1), a);
        s.io_request(FAB_WR_PARTIAL, 3, LINE);
        s.io_dbgrant(3);
        s.io_write_data(3, c, PARTIAL, 8'h01);
        s.snoop(1, CHI_SNP_UNIQUE, write_id(0), LINE);
        s.snoop_response(1, write_id(0), 0, 1);
        s.snoop_data(1, write_id(0), d, 8'h40);
        s.io_completion(3);
        s.io_ack(3, 1);
        s.aw(write_id(0), LINE);
        s.w(variant == 3 ? c : select_bytes(c, d, PARTIAL), variant == 1 ? PARTIAL : '1,
            variant == 2 ? 8'h01 : 8'h41);
        s.b(write_id(0));
        s.request(0, CHI_READ_SHARED, 4, LINE);
        s.memory_read(home_id(0), LINE, select_bytes(c, d, PARTIAL), 8'h41);
        s.read_data(0, 4, CHI_STATE_UC, select_bytes(c, d, PARTIAL), 8'h41);
        s.ack(0, 4);
      end
      19: begin  // write-no-snoop: no snoop even with a holder, masked write
        unique_clean(s, 1, 1, LINE, home_id(1), a);
        s.io_request(FAB_WR_NOSNOOP, 3, LINE);
        s.io_dbgrant(3);
        s.io_write_data(3, c, PARTIAL, 8'h00);
        if (variant == 1) begin
          s.snoop(1, CHI_SNP_UNIQUE, write_id(0), LINE);
          s.snoop_response(1, write_id(0), 0, 0);
        end
        s.io_completion(3);
        s.io_ack(3, 1);
        s.memory_write(write_id(0), LINE, c, PARTIAL, 8'h00);
      end
      20: begin  // write-full commit over dirty data: the new line, the old one dropped
        unique_clean(s, 1, 1, LINE, home_id(1), a);
        s.io_request(FAB_WR_FULL, 3, LINE);
        s.io_dbgrant(3);
        s.io_write_data(3, c);
        s.snoop(1, CHI_SNP_UNIQUE, write_id(0), LINE);
        s.snoop_response(1, write_id(0), 0, 1);
        s.snoop_data(1, write_id(0), d);
        s.io_completion(3);
        s.io_ack(3, 1);
        s.memory_write(write_id(0), LINE, variant == 1 ? d : c);
      end
      21: begin  // abort over dirty data: the old line goes back to memory
        unique_clean(s, 1, 1, LINE, home_id(1), a);
        s.io_request(FAB_WR_FULL, 3, LINE);
        s.io_dbgrant(3);
        s.io_write_data(3, c);
        s.snoop(1, CHI_SNP_UNIQUE, write_id(0), LINE);
        s.snoop_response(1, write_id(0), 0, 1);
        s.snoop_data(1, write_id(0), d, 8'h04);
        s.io_completion(3);
        s.io_ack(3, 0);
        if (variant != 2)
          s.memory_write(write_id(0), LINE, variant == 1 ? c : d, '1, variant == 1 ? 8'h00 : 8'h04);
        s.request(0, CHI_READ_SHARED, 4, LINE);
        s.memory_read(home_id(0), LINE, d, 8'h04);
        s.read_data(0, 4, CHI_STATE_UC, d, 8'h04);
        s.ack(0, 4);
      end
      22: begin  // abort with an empty old line: nothing written
        s.io_request(FAB_WR_FULL, 3, LINE);
        s.io_dbgrant(3);
        s.io_write_data(3, c);
        s.io_completion(3);
        s.io_ack(3, 0);
        if (variant == 1) s.memory_write(write_id(0), LINE, c);
        s.request(0, CHI_READ_SHARED, 4, LINE);
        s.memory_read(home_id(0), LINE, a);
        s.read_data(0, 4, CHI_STATE_UC, a);
        s.ack(0, 4);
      end
      23: begin  // eviction in a one-way set, dirty victim written back, then evicted in turn
        s.model.memory_preload(VICTIM, a, 0);
        s.model.memory_preload(OTHER, b, 0);
        unique_clean(s, 1, 1, VICTIM, home_id(1), a);
        s.request(0, CHI_READ_SHARED, 2, OTHER);
        s.snoop(1, CHI_SNP_UNIQUE, evict_id(0), VICTIM);
        s.snoop_response(1, evict_id(0), 0, 1);
        s.snoop_data(1, evict_id(0), d);
        if (variant != 2) s.memory_write(evict_id(0), VICTIM, d);
        s.memory_read(home_id(0), OTHER, b);
        s.read_data(0, 2, CHI_STATE_UC, b);
        s.ack(0, 2);
        s.request(2, CHI_READ_SHARED, 3, VICTIM);
        s.snoop(0, CHI_SNP_UNIQUE, evict_id(1), OTHER);
        s.snoop_response(0, evict_id(1), 0, 0);
        s.memory_read(home_id(2), VICTIM, d);
        s.read_data(2, 3, CHI_STATE_UC, d);
        s.ack(2, 3);
      end
      24: begin  // two requests on one line, served against arrival order
        s.request(0, CHI_READ_SHARED, 1, LINE);
        s.request(1, CHI_READ_UNIQUE, 2, LINE);
        s.memory_read(home_id(1), LINE, a);
        s.read_data(1, 2, CHI_STATE_UC, a);
        if (variant == 1) s.snoop(1, CHI_SNP_SHARED, home_id(0), LINE);
        s.ack(1, 2);
        if (variant != 1) s.snoop(1, CHI_SNP_SHARED, home_id(0), LINE);
        s.snoop_response(1, home_id(0), 1, 0);
        s.memory_read(home_id(0), LINE, a);
        s.read_data(0, 1, CHI_STATE_S, a);
        s.ack(0, 1);
      end
      25: begin  // two requests on one line, served in arrival order
        s.request(0, CHI_READ_SHARED, 1, LINE);
        s.request(1, CHI_READ_UNIQUE, 2, LINE);
        s.memory_read(home_id(0), LINE, a);
        s.read_data(0, 1, CHI_STATE_UC, a);
        if (variant == 1) s.snoop(0, CHI_SNP_UNIQUE, home_id(1), LINE);
        s.ack(0, 1);
        if (variant != 1) s.snoop(0, CHI_SNP_UNIQUE, home_id(1), LINE);
        s.snoop_response(0, home_id(1), 0, 0);
        s.memory_read(home_id(1), LINE, a);
        s.read_data(1, 2, CHI_STATE_UC, a);
        s.ack(1, 2);
      end
      26: begin  // refusal with eight trackers, then a link reset in a snooping write
        for (int port = 0; port < 3; port++) begin
          if (variant != 1 || port != 2) begin
            s.request(port, CHI_READ_SHARED, 1, LINE + 1 + port);
          end
        end
        s.request(3, CHI_READ_SHARED, 1, LINE + 4);
        s.retry(3, 1);
        s.credit_grant(3);
        if (variant == 3) s.credit_grant(3);
        s.request(3, CHI_READ_SHARED, 1, LINE + 4, 1);
        if (variant == 2) s.retry(3, 1);
        for (int port = 0; port < 4; port++) begin
          if (variant != 1 || port != 2) begin
            s.memory_read(home_id(port), LINE + 1 + port, b);
            s.read_data(port, 1, CHI_STATE_UC, b);
            s.ack(port, 1);
          end
        end
        unique_clean(s, 1, 2, LINE, home_id(1), a);
        s.io_request(FAB_WR_FULL, 3, LINE);
        s.io_dbgrant(3);
        s.io_write_data(3, c);
        s.snoop(1, CHI_SNP_UNIQUE, write_id(0), LINE);
        s.step();
        s.model.io_link_reset();
        if (variant == 5) s.io_completion(3);
        s.snoop_response(1, write_id(0), 0, 1);
        s.snoop_data(1, write_id(0), d);
        if (variant == 4) begin
          s.step();
          s.model.io_credit();
        end
        s.memory_write(write_id(0), LINE, d);
        s.step();
        s.model.io_credit();
        s.request(0, CHI_READ_SHARED, 4, LINE);
        s.memory_read(home_id(0), LINE, d);
        s.read_data(0, 4, CHI_STATE_UC, d);
        s.ack(0, 4);
      end
      default: ;
    endcase
    s.step();
    s.model.final_check();
    return s;
  endfunction

  // RUN
  initial begin
    int widths[2];
    int legal_passed;
    int legal_failed;
    int rejected;
    int missed;
    mkc_hn_ref_script s;
    widths = '{512, 256};
    legal_passed = 0;
    legal_failed = 0;
    rejected = 0;
    missed = 0;
    foreach (widths[w]) begin
      for (int flow = 0; flow < NUM_FLOWS; flow ++) begin
        s = run_flow(flow, widths[w], 0);
        if (s.errors() == 0) legal_passed++;
        else begin
          legal_failed++;
          $display("ERROR: %s at %0d bits: legal sequence rejected: %s", flow_names[flow],
                   widths[w], s.first_error());
        end
        for (int variant = 1; variant <= flow_variants[flow]; variant++) begin
          s = run_flow(flow, widths[w], variant);
          if (s.errors() > 0) begin
            rejected++;
            $display("NOTE: %s at %0d bits: variant %0d rejected: %s", flow_names[flow], widths[w],
                     variant, s.first_error());
          end else begin
            missed++;
            $display("ERROR: %s at %0d bits: broken variant %0d accepted", flow_names[flow],
                     widths[w], variant);
          end
        end
      end
    end
    $display("RESULT legal %0d/%0d broken rejected %0d/%0d", legal_passed,
             legal_passed + legal_failed, rejected, rejected + missed);
    if (legal_failed == 0 && missed == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end
endmodule
