// Drives the reference model with port events, one event per cycle, so a sequence
// reads in the order the ports see it.
class mkc_hn_ref_script;
  mkc_hn_ref_model model;
  mkc_hn_ref_settings settings;
  longint cycle;
  int rows;

  function new(int data_width, int sf_sets = 1024, int sf_ways = 8, int home_trackers = 64);
    settings = new();
    settings.data_width = data_width;
    settings.sf_sets = sf_sets;
    settings.sf_ways = sf_ways;
    settings.home_trackers = home_trackers;
    settings.slice_id = 3;
    settings.quiet = 1;
    model = new(settings);
    rows = LINE_BITS / data_width;
    cycle = 0;
  endfunction

  function void step();
    cycle++;
    model.clock(cycle);
  endfunction

  function int errors();
    return model.total_errors();
  endfunction

  function string first_error();
    if (model.first_error != "") return model.first_error;
    return model.coherence.first_error;
  endfunction

  function mkc_hn_ref_data_t row_of(mkc_hn_ref_data_t data, int row);
    return data >> (row * settings.data_width);
  endfunction

  function mkc_hn_ref_mask_t mask_of(mkc_hn_ref_mask_t mask, int row);
    return mask >> (row * settings.data_width / 8);
  endfunction

  function mkc_hn_ref_poison_t poison_of(mkc_hn_ref_poison_t poison, int row);
    return poison >> (row * settings.data_width / 64);
  endfunction

  // CACHING PORT
  function void request(int port, mkc_chi_op_e op, int tag, longint line, bit reserved = 0);
    mkc_chi_req_t message = '0;
    message.opcode = op;
    message.reserved = reserved;
    message.tag = tag;
    message.line_addr = line;
    step();
    model.cpu_request(port, message);
  endfunction

  function void snoop(int port, mkc_chi_rxreq_e kind, int id, longint line);
    mkc_chi_rxreq_t message = '0;
    message.kind = kind;
    message.slice = 3;
    message.id = id;
    message.line_addr = line;
    step();
    model.cpu_snoop(port, message);
  endfunction

  function void snoop_response(int port, int id, bit shared, bit data);
    mkc_chi_rsp_t message = '0;
    message.kind = CHI_SNOOP_RESP;
    message.shared = shared;
    message.data = data;
    message.id = id;
    step();
    model.cpu_snoop_response(port, message);
  endfunction

  function void snoop_data(int port, int id, mkc_hn_ref_data_t data,
                           mkc_hn_ref_poison_t poison = 0);
    for (int row = 0; row < rows; row++) begin
      mkc_chi_wdat_t header = '0;
      header.kind = CHI_SNOOP_DATA;
      header.id = id;
      header.beat = row;
      header.last = row == rows - 1;
      step();
      model.cpu_snoop_data(port, header, row_of(data, row), poison_of(poison, row));
    end
  endfunction

  function void read_data(int port, int tag, mkc_chi_state_e state, mkc_hn_ref_data_t data,
                          mkc_hn_ref_poison_t poison = 0, int status = 0);
    for (int row = 0; row < rows; row++) begin
      mkc_chi_rdat_t header = '0;
      header.status = mkc_fab_status_e'(status);
      header.state = state;
      header.slice = 3;
      header.tag = tag;
      header.beat = row;
      step();
      model.cpu_read_data(port, header, row_of(data, row), poison_of(poison, row));
    end
  endfunction

  function void completion(int port, int tag, int status = 0);
    mkc_chi_rxrsp_t message = '0;
    message.kind = FAB_COMPLETION;
    message.status = mkc_fab_status_e'(status);
    message.slice = 3;
    message.tag = tag;
    step();
    model.cpu_completion(port, message);
  endfunction

  function void retry(int port, int tag);
    mkc_chi_rxrsp_t message = '0;
    message.kind = FAB_RETRY;
    message.slice = 3;
    message.tag = tag;
    step();
    model.cpu_retry(port, message);
  endfunction

  function void credit_grant(int port);
    mkc_chi_rxreq_t message = '0;
    message.kind = CHI_CREDIT_GRANT;
    message.slice = 3;
    step();
    model.cpu_credit_grant(port, message);
  endfunction

  function void dbgrant(int port, int tag);
    mkc_chi_rxreq_t message = '0;
    message.kind = CHI_DBGRANT;
    message.slice = 3;
    message.id = tag;
    step();
    model.cpu_dbgrant(port, message);
  endfunction

  function void writeback_data(int port, int tag, mkc_hn_ref_data_t data,
                               mkc_hn_ref_poison_t poison = 0);
    for (int row = 0; row < rows; row++) begin
      mkc_chi_wdat_t header = '0;
      header.kind = CHI_WB_DATA;
      header.id = tag;
      header.beat = row;
      header.last = row == rows - 1;
      step();
      model.cpu_writeback_data(port, header, row_of(data, row), poison_of(poison, row));
    end
  endfunction

  function void ack(int port, int tag);
    step();
    model.cpu_ack(port, tag);
  endfunction

  // MEMORY PORT
  function void ar(int id, longint line);
    step();
    model.mem_ar(id, line << OFFSET_W, rows - 1, settings.data_width == 512 ? 6 : 5, 1);
  endfunction

  function void r(int id, mkc_hn_ref_data_t data, mkc_hn_ref_poison_t poison = 0, int resp = 0);
    for (int row = 0; row < rows; row++) begin
      step();
      model.mem_r(id, row_of(data, row), resp, row == rows - 1, poison_of(poison, row));
    end
  endfunction

  function void aw(int id, longint line);
    step();
    model.mem_aw(id, line << OFFSET_W, rows - 1, settings.data_width == 512 ? 6 : 5, 1);
  endfunction

  function void w(mkc_hn_ref_data_t data, mkc_hn_ref_mask_t strobe = '1,
                  mkc_hn_ref_poison_t poison = 0);
    for (int row = 0; row < rows; row++) begin
      step();
      model.mem_w(row_of(data, row), mask_of(strobe, row), row == rows - 1, poison_of(poison, row));
    end
  endfunction

  function void b(int id, int resp = 0);
    step();
    model.mem_b(id, resp);
  endfunction

  function void memory_read(int id, longint line, mkc_hn_ref_data_t data,
                            mkc_hn_ref_poison_t poison = 0);
    ar(id, line);
    r(id, data, poison);
  endfunction

  function void memory_write(int id, longint line, mkc_hn_ref_data_t data,
                             mkc_hn_ref_mask_t strobe = '1, mkc_hn_ref_poison_t poison = 0);
    aw(id, line);
    w(data, strobe, poison);
    b(id);
  endfunction

  // I/O PORT
  function void io_request(mkc_fab_op_e op, int tag, longint line, bit reserved = 0);
    mkc_fab_req_t message = '0;
    message.opcode = op;
    message.reserved = reserved;
    message.tag = tag;
    message.line_addr = line;
    step();
    model.io_request(message, op inside {FAB_WR_FULL, FAB_WR_PARTIAL, FAB_WR_NOSNOOP});
  endfunction

  function void io_dbgrant(int tag);
    step();
    model.io_message_slice(3);
    model.io_dbgrant(tag);
  endfunction

  function void io_write_data(int tag, mkc_hn_ref_data_t data, mkc_hn_ref_mask_t mask = '1,
                              mkc_hn_ref_poison_t poison = 0);
    for (int row = 0; row < rows; row++) begin
      mkc_fab_wdat_t header = '0;
      header.tag = tag;
      header.beat = row;
      header.last = row == rows - 1;
      step();
      model.io_write_data(header, row_of(data, row), mask_of(mask, row), poison_of(poison, row));
    end
  endfunction

  function void io_completion(int tag, int status = 0);
    step();
    model.io_message_slice(3);
    model.io_completion(tag, status);
  endfunction

  function void io_ack(int tag, bit commit);
    mkc_fab_ack_t message = '0;
    message.commit = commit;
    message.tag = tag;
    step();
    model.io_ack(message);
  endfunction

  function void io_read_data(int tag, mkc_hn_ref_data_t data, mkc_hn_ref_poison_t poison = 0,
                             int status = 0);
    for (int row = 0; row < rows; row++) begin
      mkc_fab_rdat_t header = '0;
      header.status = mkc_fab_status_e'(status);
      header.tag = tag;
      header.beat = row;
      step();
      model.io_read_data(header, row_of(data, row), poison_of(poison, row));
    end
  endfunction
endclass
