// A line of data put together from its flits or beats.
class mkc_hn_tb_assembly;
  bit [ROWS_MAX-1:0] rows;
  mkc_hn_line_t      data;
  mkc_hn_mask_t      mask;
  mkc_hn_poison_t    poison;
  int                status[ROWS_MAX];

  function void add(int row, int row_bytes, mkc_hn_line_t row_data, mkc_hn_mask_t row_mask,
                    mkc_hn_poison_t row_poison, int row_status);
    for (int lane = 0; lane < row_bytes; lane++) begin
      data[(row*row_bytes+lane)*8+:8] = row_data[lane*8+:8];
      mask[row*row_bytes+lane]        = row_mask[lane];
    end
    for (int chunk = 0; chunk < row_bytes / 8; chunk++) begin
      poison[row*(row_bytes/8)+chunk] = row_poison[chunk];
    end
    rows[row]   = 1'b1;
    status[row] = row_status;
  endfunction
endclass

// Turns what crosses the ports in a cycle into calls of the reference model, in a fixed
// order within the cycle: requests, then acknowledges, then data, then the home's answers,
// then memory.
class mkc_hn_tb_monitor;
  mkc_hn_tb_config   cfg;
  mkc_hn_tb_memory   memory;
  mkc_hn_ref_model   ref_model;

  // LINE ASSEMBLY
  mkc_hn_tb_assembly io_write_rows[int];          // by bridge tag
  mkc_hn_tb_assembly io_read_rows[int];
  mkc_hn_tb_assembly cpu_in_rows[int];            // by port and id
  mkc_hn_tb_assembly cpu_out_rows[int];           // by port and tag
  mkc_hn_tb_assembly mem_write_rows[$];           // in AW order
  int                mem_write_ids[$];
  longint            mem_write_lines[$];
  mkc_hn_tb_assembly mem_read_rows[int];          // by ID
  longint            mem_read_lines[int][$];      // lines of the open reads of each ID
  bit                in_reset_q = 1;
  bit                link_reset_q = 1;

  // statistics
  int                io_requests[8];
  int                cpu_requests[5];
  int                snoops[3];
  int                states_granted[3];
  int                statuses_seen[3];
  int                link_resets;
  int                main_resets;

  function new(mkc_hn_tb_config config_value);
    cfg       = config_value;
    ref_model = new(config_value.num_cpu_ports, config_value.data_width);
  endfunction

  function int errors();
    return ref_model.errors();
  endfunction

  function string first_error();
    return ref_model.first_error();
  endfunction

  function int cpu_key(int port, int id);
    return port * 1024 + id;
  endfunction

  function mkc_hn_tb_assembly assembly(ref mkc_hn_tb_assembly table_value[int], int key);
    if (!table_value.exists(key)) table_value[key] = new();
    return table_value[key];
  endfunction

  function bit complete(mkc_hn_tb_assembly rows);
    return rows.rows == (1 << cfg.rows_per_line) - 1;
  endfunction

  // CYCLE
  function void step(longint now, mkc_hn_io_wires_t io, mkc_hn_cpu_wires_t cpu[],
                     mkc_hn_mem_wires_t mem, bit in_reset, bit link_reset);
    if (in_reset) begin
      if (!in_reset_q) begin
        main_resets++;
        io_write_rows.delete();
        io_read_rows.delete();
        cpu_in_rows.delete();
        cpu_out_rows.delete();
        mem_write_rows.delete();
        mem_write_ids.delete();
        mem_write_lines.delete();
        mem_read_rows.delete();
        mem_read_lines.delete();
        ref_model.main_reset(now);
      end
      in_reset_q   = 1;
      link_reset_q = 1;
      return;
    end
    in_reset_q = 0;

    if (link_reset) begin
      if (!link_reset_q) begin
        link_resets++;
        io_write_rows.delete();
        io_read_rows.delete();
        ref_model.link_reset(now);
      end
      link_reset_q = 1;
    end else begin
      link_reset_q = 0;
      io_inputs(now, io);
    end
    foreach (cpu[port]) begin
      if (port < cfg.num_cpu_ports) cpu_inputs(now, port, cpu[port]);
    end
    if (!link_reset) io_outputs(now, io);
    foreach (cpu[port]) begin
      if (port < cfg.num_cpu_ports) cpu_outputs(now, port, cpu[port]);
    end
    memory_port(now, mem);
    ref_model.step(now);
  endfunction

  // I/O PORT
  function void io_inputs(longint now, mkc_hn_io_wires_t io);
    if (io.rxrsp_valid) begin
      ref_model.io_ack(now, int'(io.rxrsp.tag), io.rxrsp.commit);
    end
    if (io.rxreq_wr_valid) io_request(now, io.rxreq_wr);
    if (io.rxreq_rd_valid) io_request(now, io.rxreq_rd);
    if (io.rxdat_valid) begin
      int                tag = int'(io.rxdat.tag);
      mkc_hn_tb_assembly rows = assembly(io_write_rows, tag);
      rows.add(int'(io.rxdat.beat), cfg.row_bytes, io.rxdat_data, io.rxdat_mask,
               io.rxdat_poison, 0);
      if (complete(rows)) begin
        ref_model.io_write_data(now, tag, rows.data, rows.mask, rows.poison);
        io_write_rows.delete(tag);
      end
    end
  endfunction

  function void io_request(longint now, mkc_fab_req_t request);
    if (int'(request.opcode) < 8) io_requests[request.opcode]++;
    ref_model.io_request(now, int'(request.tag), request.opcode, longint'(request.line_addr),
                         request.reserved);
  endfunction

  function void io_outputs(longint now, mkc_hn_io_wires_t io);
    if (io.txreq_valid) begin
      if (io.txreq.kind == FAB_CREDIT_GRANT) ref_model.credit_grant(now, IO_PORT);
      else ref_model.io_grant(now, int'(io.txreq.tag));
    end
    if (io.txrsp_valid) begin
      if (io.txrsp.kind == FAB_RETRY) ref_model.retry(now, IO_PORT, int'(io.txrsp.tag));
      else begin
        if (int'(io.txrsp.status) < 3) statuses_seen[io.txrsp.status]++;
        ref_model.io_completion(now, int'(io.txrsp.tag), int'(io.txrsp.status));
      end
    end
    if (io.txdat_valid) begin
      int row = int'(io.txdat.beat);
      if (int'(io.txdat.status) < 3) statuses_seen[io.txdat.status]++;
      ref_model.io_read_flit(now, int'(io.txdat.tag), row, int'(io.txdat.status),
                             io.txdat_data, io.txdat_poison);
    end
  endfunction

  // CPU PORTS
  function void cpu_inputs(longint now, int port, mkc_hn_cpu_wires_t wires);
    if (wires.rxrsp_valid) begin
      if (wires.rxrsp.kind == CHI_COMP_ACK) begin
        ref_model.cpu_ack(now, port, int'(wires.rxrsp.id[TAG_W-1:0]));
      end else begin
        ref_model.snoop_response(now, port, int'(wires.rxrsp.id), wires.rxrsp.shared,
                                 wires.rxrsp.data);
      end
    end
    if (wires.rxreq_valid) begin
      if (int'(wires.rxreq.opcode) < 5) cpu_requests[wires.rxreq.opcode]++;
      ref_model.cpu_request(now, port, int'(wires.rxreq.tag), wires.rxreq.opcode,
                            longint'(wires.rxreq.line_addr), wires.rxreq.reserved);
    end
    if (wires.rxdat_valid) begin
      int                key = cpu_key(port, int'(wires.rxdat.id));
      mkc_hn_tb_assembly rows = assembly(cpu_in_rows, key);
      rows.add(int'(wires.rxdat.beat), cfg.row_bytes, wires.rxdat_data, '1, wires.rxdat_poison, 0);
      if (complete(rows)) begin
        if (wires.rxdat.kind == CHI_SNOOP_DATA) begin
          ref_model.snoop_data(now, port, int'(wires.rxdat.id), rows.data, rows.poison);
        end else begin
          ref_model.cpu_write_back_data(now, port, int'(wires.rxdat.id[TAG_W-1:0]), rows.data,
                                        rows.poison);
        end
        cpu_in_rows.delete(key);
      end
    end
  endfunction

  function void cpu_outputs(longint now, int port, mkc_hn_cpu_wires_t wires);
    if (wires.txreq_valid) begin
      case (wires.txreq.kind)
        CHI_SNP_SHARED, CHI_SNP_UNIQUE, CHI_SNP_ONCE: begin
          snoops[wires.txreq.kind]++;
          ref_model.snoop(now, port, int'(wires.txreq.id), wires.txreq.kind,
                          longint'(wires.txreq.line_addr));
        end
        CHI_DBGRANT: ref_model.cpu_grant(now, port, int'(wires.txreq.id[TAG_W-1:0]));
        default: ref_model.credit_grant(now, port);
      endcase
    end
    if (wires.txrsp_valid) begin
      if (wires.txrsp.kind == FAB_RETRY) ref_model.retry(now, port, int'(wires.txrsp.tag));
      else begin
        if (int'(wires.txrsp.status) < 3) statuses_seen[wires.txrsp.status]++;
        ref_model.cpu_completion(now, port, int'(wires.txrsp.tag), int'(wires.txrsp.status));
      end
    end
    if (wires.txdat_valid) begin
      if (int'(wires.txdat.state) < 3) states_granted[wires.txdat.state]++;
      if (int'(wires.txdat.status) < 3) statuses_seen[wires.txdat.status]++;
      ref_model.cpu_read_flit(now, port, int'(wires.txdat.tag), int'(wires.txdat.beat),
                              int'(wires.txdat.status), wires.txdat.state, wires.txdat_data,
                              wires.txdat_poison);
    end
  endfunction

  // The agent's own stores, which no port shows.
  function void agent_store(int port, longint line, mkc_hn_line_t data, mkc_hn_poison_t poison,
                            longint now);
    ref_model.agent_store(now, port, line, data, poison);
  endfunction

  // MEMORY PORT
  // Writes are reported once their last W beat is in and reads once their last R beat is
  // taken, each with the ID the home gave the burst.
  function void memory_port(longint now, mkc_hn_mem_wires_t mem);
    if (mem.awvalid && mem.awready) begin
      mkc_hn_tb_assembly rows = new();
      mem_write_rows.push_back(rows);
      mem_write_ids.push_back(int'(mem.awid));
      mem_write_lines.push_back(longint'(mem.awaddr) >> OFFSET_W);
      ref_model.mem_aw(now, int'(mem.awid), longint'(mem.awaddr) >> OFFSET_W);
    end
    if (mem.wvalid && mem.wready && mem_write_rows.size() > 0) begin
      mkc_hn_tb_assembly rows = mem_write_rows[0];
      int                row = 0;
      while (row < ROWS_MAX && rows.rows[row]) row++;
      rows.add(row, cfg.row_bytes, mem.wdata, mem.wstrb, mem.wuser, 0);
      if (mem.wlast) begin
        ref_model.mem_write(now, mem_write_ids[0], mem_write_lines[0], rows.data, rows.mask,
                            rows.poison);
        void'(mem_write_rows.pop_front());
        void'(mem_write_ids.pop_front());
        void'(mem_write_lines.pop_front());
      end
    end
    if (mem.bvalid && mem.bready) ref_model.mem_b(now, int'(mem.bid), int'(mem.bresp));
    if (mem.arvalid && mem.arready) begin
      mem_read_lines[int'(mem.arid)].push_back(longint'(mem.araddr) >> OFFSET_W);
      ref_model.mem_ar(now, int'(mem.arid), longint'(mem.araddr) >> OFFSET_W);
    end
    if (mem.rvalid && mem.rready) begin
      int                id = int'(mem.rid);
      mkc_hn_tb_assembly rows = assembly(mem_read_rows, id);
      int                row = 0;
      while (row < ROWS_MAX && rows.rows[row]) row++;
      rows.add(row, cfg.row_bytes, mem.rdata, '1, mem.ruser, int'(mem.rresp));
      if (mem.rlast) begin
        longint line = -1;
        if (mem_read_lines.exists(id) && mem_read_lines[id].size() > 0) begin
          line = mem_read_lines[id].pop_front();
        end
        ref_model.mem_read(now, id, line, rows.data, rows.poison, rows.status[0],
                           rows.status[cfg.rows_per_line-1]);
        mem_read_rows.delete(id);
      end
    end
  endfunction

  function void final_check();
    ref_model.final_check();
  endfunction

  function void dump_state();
    ref_model.dump_state();
  endfunction
endclass
