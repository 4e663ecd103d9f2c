// Turns what crosses the ports in a cycle into calls of the reference model, in the order it
// takes them: the home's outputs, then the requesters' responses, data and requests, then
// the memory's responses.
class mkc_hn_tb_monitor;
  mkc_hn_tb_config    cfg;
  mkc_hn_ref_settings settings;
  mkc_hn_ref_model    ref_model;
  bit                 in_reset_q = 1;
  bit                 link_reset_q = 1;

  // statistics
  int                 io_requests[8];
  int                 cpu_requests[8];
  int                 snoops[8];
  int                 states_granted[4];
  int                 statuses_seen[4];
  int                 mem_errors;
  int                 link_resets;
  int                 main_resets;

  function new(mkc_hn_tb_config config_value);
    cfg                        = config_value;
    settings                   = new();
    settings.data_width        = cfg.data_width;
    settings.num_cpu_ports     = cfg.num_cpu_ports;
    settings.home_trackers     = cfg.home_trackers;
    settings.io_write_trackers = cfg.io_write_trackers;
    settings.io_write_tags     = cfg.io_write_tags;
    settings.evict_trackers    = cfg.evict_trackers;
    settings.sf_sets           = cfg.sf_sets;
    settings.sf_ways           = cfg.sf_ways;
    settings.slice_id          = cfg.slice_id;
    ref_model                  = new(settings);
  endfunction

  function int errors();
    return ref_model.total_errors();
  endfunction

  function string first_error();
    if (ref_model.first_error != "") return ref_model.first_error;
    return ref_model.coherence.first_error;
  endfunction

  // CYCLE
  function void step(longint now, mkc_hn_io_wires_t io, mkc_hn_cpu_wires_t cpu[],
                     mkc_hn_mem_wires_t mem, bit in_reset, bit link_reset);
    ref_model.clock(now);
    if (in_reset) begin
      if (!in_reset_q) begin
        main_resets++;
        ref_model.reset();
      end
      in_reset_q   = 1;
      link_reset_q = 1;
      return;
    end
    in_reset_q = 0;

    if (link_reset && !link_reset_q) begin
      link_resets++;
      ref_model.io_link_reset();
    end
    link_reset_q = link_reset;

    // home outputs
    if (!link_reset) io_outputs(io);
    foreach (cpu[port]) cpu_outputs(port, cpu[port]);
    memory_requests(mem);

    // requester inputs
    if (!link_reset) begin
      if (io.rxreq_rd_credit || io.rxreq_wr_credit || io.rxrsp_credit || io.rxdat_credit) begin
        ref_model.io_credit();
      end
      if (io.rxrsp_valid) ref_model.io_ack(io.rxrsp);
    end
    foreach (cpu[port]) cpu_responses(port, cpu[port]);
    if (!link_reset && io.rxdat_valid) begin
      ref_model.io_write_data(io.rxdat, io.rxdat_data, io.rxdat_mask, io.rxdat_poison);
    end
    foreach (cpu[port]) cpu_data(port, cpu[port]);
    if (!link_reset) begin
      if (io.rxreq_wr_valid) io_request(io.rxreq_wr, 1);
      if (io.rxreq_rd_valid) io_request(io.rxreq_rd, 0);
    end
    foreach (cpu[port]) cpu_requests_in(port, cpu[port]);
    memory_responses(mem);
  endfunction

  // I/O PORT
  function void io_outputs(mkc_hn_io_wires_t io);
    if (io.txreq_valid) begin
      ref_model.io_message_slice(int'(io.txreq.slice));
      if (io.txreq.kind == FAB_CREDIT_GRANT) ref_model.io_credit_grant();
      else ref_model.io_dbgrant(int'(io.txreq.tag));
    end
    if (io.txrsp_valid) begin
      ref_model.io_message_slice(int'(io.txrsp.slice));
      if (io.txrsp.kind == FAB_RETRY) begin
        ref_model.io_retry(int'(io.txrsp.tag));
      end else begin
        statuses_seen[io.txrsp.status]++;
        ref_model.io_completion(int'(io.txrsp.tag), int'(io.txrsp.status));
      end
    end
    if (io.txdat_valid) begin
      statuses_seen[io.txdat.status]++;
      ref_model.io_read_data(io.txdat, io.txdat_data, io.txdat_poison);
    end
  endfunction

  function void io_request(mkc_fab_req_t request, bit write_lane);
    io_requests[request.opcode]++;
    ref_model.io_request(request, write_lane);
  endfunction

  // CPU PORTS
  function void cpu_outputs(int port, mkc_hn_cpu_wires_t wires);
    if (port >= cfg.num_cpu_ports) return;
    if (wires.txreq_valid) begin
      case (wires.txreq.kind)
        CHI_SNP_SHARED, CHI_SNP_UNIQUE, CHI_SNP_ONCE: begin
          snoops[wires.txreq.kind]++;
          ref_model.cpu_snoop(port, wires.txreq);
        end
        CHI_DBGRANT: ref_model.cpu_dbgrant(port, wires.txreq);
        default: ref_model.cpu_credit_grant(port, wires.txreq);
      endcase
    end
    if (wires.txrsp_valid) begin
      if (wires.txrsp.kind == FAB_RETRY) begin
        ref_model.cpu_retry(port, wires.txrsp);
      end else begin
        statuses_seen[wires.txrsp.status]++;
        ref_model.cpu_completion(port, wires.txrsp);
      end
    end
    if (wires.txdat_valid) begin
      states_granted[wires.txdat.state]++;
      statuses_seen[wires.txdat.status]++;
      ref_model.cpu_read_data(port, wires.txdat, wires.txdat_data, wires.txdat_poison);
    end
  endfunction

  function void cpu_responses(int port, mkc_hn_cpu_wires_t wires);
    if (port >= cfg.num_cpu_ports || !wires.rxrsp_valid) return;
    if (wires.rxrsp.kind == CHI_COMP_ACK) ref_model.cpu_ack(port, int'(wires.rxrsp.id[TAG_W-1:0]));
    else ref_model.cpu_snoop_response(port, wires.rxrsp);
  endfunction

  function void cpu_data(int port, mkc_hn_cpu_wires_t wires);
    if (port >= cfg.num_cpu_ports || !wires.rxdat_valid) return;
    if (wires.rxdat.kind == CHI_SNOOP_DATA) begin
      ref_model.cpu_snoop_data(port, wires.rxdat, wires.rxdat_data, wires.rxdat_poison);
    end else begin
      ref_model.cpu_writeback_data(port, wires.rxdat, wires.rxdat_data, wires.rxdat_poison);
    end
  endfunction

  function void cpu_requests_in(int port, mkc_hn_cpu_wires_t wires);
    if (port >= cfg.num_cpu_ports || !wires.rxreq_valid) return;
    cpu_requests[wires.rxreq.opcode]++;
    ref_model.cpu_request(port, wires.rxreq);
  endfunction

  // The agent's own stores, which no port shows.
  function void agent_store(int port, longint line, mkc_hn_line_t data);
    ref_model.coherence.agent_store(port, line, data, '1);
  endfunction

  function void agent_load(int port, longint line, mkc_hn_line_t data);
    ref_model.coherence.agent_load(port, line, data);
  endfunction

  // MEMORY PORT
  function void memory_requests(mkc_hn_mem_wires_t mem);
    ref_model.mem_valid(mem.arvalid, mem.awvalid);
    if (mem.arvalid && mem.arready) begin
      ref_model.mem_ar(int'(mem.arid), mem.araddr, mem.arlen, mem.arsize, mem.arburst);
    end
    if (mem.awvalid && mem.awready) begin
      ref_model.mem_aw(int'(mem.awid), mem.awaddr, mem.awlen, mem.awsize, mem.awburst);
    end
    if (mem.wvalid && mem.wready) ref_model.mem_w(mem.wdata, mem.wstrb, mem.wlast, mem.wuser);
  endfunction

  function void memory_responses(mkc_hn_mem_wires_t mem);
    if (mem.rvalid && mem.rready) begin
      if (mem.rresp >= 2'd2) mem_errors++;
      ref_model.mem_r(int'(mem.rid), mem.rdata, mem.rresp, mem.rlast, mem.ruser);
    end
    if (mem.bvalid && mem.bready) begin
      if (mem.bresp >= 2'd2) mem_errors++;
      ref_model.mem_b(int'(mem.bid), mem.bresp);
    end
  endfunction

  // A register write, applied after the cycle's messages because it takes effect at the end of
  // its access cycle.
  function void register_write(int address, logic [31:0] data, logic [3:0] strobe);
    ref_model.register_write(address, data, strobe);
  endfunction

  // Contents the testbench gave a line before any traffic.
  function void preload(longint line, mkc_hn_line_t data, mkc_hn_poison_t poison);
    ref_model.memory_preload(line, data, poison);
  endfunction

  function void final_check();
    ref_model.final_check();
  endfunction

  function void summary();
    $display("NOTE: requests io %0d/%0d/%0d/%0d/%0d cpu %0d/%0d/%0d/%0d/%0d, snoops %0d/%0d/%0d",
             io_requests[0], io_requests[1], io_requests[2], io_requests[3], io_requests[4],
             cpu_requests[0], cpu_requests[1], cpu_requests[2], cpu_requests[3], cpu_requests[4],
             snoops[0], snoops[1], snoops[2]);
    $display("NOTE: granted S %0d UC %0d UD %0d, statuses OK %0d data error %0d non-data error %0d",
             states_granted[0], states_granted[1], states_granted[2], statuses_seen[0],
             statuses_seen[1], statuses_seen[2]);
  endfunction
endclass
