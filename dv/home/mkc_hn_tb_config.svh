class mkc_hn_tb_config;

  // BUILD
  int data_width        = 512;
  int row_bytes         = 64;
  int rows_per_line     = 1;
  int num_cpu_ports     = 4;
  int home_trackers     = 64;
  int io_write_trackers = 64;
  int io_write_tags     = 64;
  int evict_trackers    = 4;
  int sf_sets           = 1024;
  int sf_ways           = 8;
  int num_slices        = 8;
  int slice_id          = 0;

  // RUN
  string test            = "rand";
  int    seed            = 1;
  int    watchdog_cycles = 20000;
  int    max_cycles      = 400000;
  int    verbose         = 0;
  int    trace_from      = -1;
  int    trace_to        = -1;

  // LINE POOL
  int pool_lines = 48;        // lines every requester draws from
  int pool_sets  = 8;         // snoop filter sets the pool is spread over, 0 for any

  // BRIDGE
  int io_ops            = 400;   // line operations the bridge issues
  int io_read_tags      = 32;    // read tags above the write tags
  int io_max_writes     = 0;     // writes open at once, 0 for every write tag
  int io_req_percent    = 30;    // chance per cycle and lane of a new request
  int io_read_percent   = 40;
  int io_partial_percent = 30;   // of the snooping writes
  int io_nosnoop_percent = 10;
  int io_relaxed_percent = 20;
  int io_streams        = 4;
  int io_abort_permille = 30;
  int io_poison_percent = 5;
  int io_data_delay_max = 3;     // write data after its grant
  int io_ack_delay_max  = 4;     // acknowledge after the write may be acknowledged
  int io_credit_late_percent = 50;  // credit returned at n+2 rather than n+1
  int io_same_cycle_percent  = 30;  // a tag or line reused in its acknowledge cycle

  // CACHING AGENTS
  int agent_ops             = 300;  // requests per agent
  int cache_lines           = 4;
  int agent_tags            = 16;
  int agent_req_percent     = 20;
  int agent_store_percent   = 30;   // of the actions on a line held unique
  int agent_evict_percent   = 25;   // of the actions on a held line
  int agent_unique_percent  = 35;   // ReadUnique rather than ReadShared on a miss
  int agent_clean_percent   = 60;   // CleanUnique rather than ReadUnique on an upgrade
  int agent_poison_percent  = 3;    // stores that poison a chunk
  int agent_load_percent    = 30;   // chance per cycle of a hit on a held line
  int agent_credits[3]      = '{8, 8, 8};  // request, response, data credits handed to the home
  int agent_credit_delay_max = 2;
  int snoop_delay_min       = 0;
  int snoop_delay_max       = 3;
  int ack_delay_max         = 0;    // the specification allows no condition on the acknowledge

  // MEMORY
  int mem_latency_min      = 10;
  int mem_latency_max      = 40;
  int mem_awready_percent  = 80;
  int mem_wready_percent   = 80;
  int mem_arready_percent  = 80;
  int mem_rd_slverr_permille = 0;
  int mem_rd_decerr_permille = 0;
  int mem_wr_slverr_permille = 0;
  int mem_wr_decerr_permille = 0;
  int mem_poison_permille  = 0;   // per read beat, a random RUSER bit set
  bit mem_in_order         = 0;   // responses in request order across IDs
  int mem_hold_id          = -1;  // no response for this ID until released

  // HOME PORT TIMING
  int link_reset_credit_max = 16;  // first I/O credit after a link reset with nothing to abandon

  function void set_build(int data_width_value, int cpu_ports, int trackers, int write_trackers,
                          int write_tags, int evictors, int sets, int ways, int slices);
    data_width        = data_width_value;
    row_bytes         = data_width / 8;
    rows_per_line     = LINE_BYTES / row_bytes;
    num_cpu_ports     = cpu_ports;
    home_trackers     = trackers;
    io_write_trackers = write_trackers;
    io_write_tags     = write_tags;
    evict_trackers    = evictors;
    sf_sets           = sets;
    sf_ways           = ways;
    num_slices        = slices;
    if (io_write_tags + io_read_tags > 256) io_read_tags = 256 - io_write_tags;
  endfunction

  // First credit of a port after the main reset, at the latest.
  function int first_credit_limit();
    return sf_sets / 4 + 16;
  endfunction

  function int sf_set_bits();
    return $clog2(sf_sets);
  endfunction

  // Plusargs are read after the test has set its own values, so a run line can override them.
  function void read_plusargs();
    int value;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("verbose=%d", verbose));
    void'($value$plusargs("error_limit=%d", mkc_hn_tb_error_limit));
    void'($value$plusargs("trace_from=%d", trace_from));
    void'($value$plusargs("trace_to=%d", trace_to));
    void'($value$plusargs("slice_id=%d", slice_id));
    void'($value$plusargs("pool_lines=%d", pool_lines));
    void'($value$plusargs("pool_sets=%d", pool_sets));
    void'($value$plusargs("io_ops=%d", io_ops));
    void'($value$plusargs("io_read_tags=%d", io_read_tags));
    void'($value$plusargs("io_max_writes=%d", io_max_writes));
    void'($value$plusargs("io_req=%d", io_req_percent));
    void'($value$plusargs("io_reads=%d", io_read_percent));
    void'($value$plusargs("io_partial=%d", io_partial_percent));
    void'($value$plusargs("io_nosnoop=%d", io_nosnoop_percent));
    void'($value$plusargs("io_relaxed=%d", io_relaxed_percent));
    void'($value$plusargs("io_streams=%d", io_streams));
    void'($value$plusargs("io_abort=%d", io_abort_permille));
    void'($value$plusargs("io_poison=%d", io_poison_percent));
    void'($value$plusargs("io_ack_delay=%d", io_ack_delay_max));
    void'($value$plusargs("agent_ops=%d", agent_ops));
    void'($value$plusargs("cache_lines=%d", cache_lines));
    void'($value$plusargs("agent_tags=%d", agent_tags));
    void'($value$plusargs("agent_req=%d", agent_req_percent));
    void'($value$plusargs("agent_store=%d", agent_store_percent));
    void'($value$plusargs("agent_evict=%d", agent_evict_percent));
    void'($value$plusargs("agent_unique=%d", agent_unique_percent));
    void'($value$plusargs("agent_clean=%d", agent_clean_percent));
    void'($value$plusargs("agent_poison=%d", agent_poison_percent));
    void'($value$plusargs("agent_load=%d", agent_load_percent));
    if ($value$plusargs("agent_credits=%d", value)) begin
      for (int channel = 0; channel < 3; channel++) agent_credits[channel] = value;
    end
    void'($value$plusargs("agent_credit_delay=%d", agent_credit_delay_max));
    void'($value$plusargs("snoop_delay_min=%d", snoop_delay_min));
    void'($value$plusargs("snoop_delay_max=%d", snoop_delay_max));
    void'($value$plusargs("mem_lat_min=%d", mem_latency_min));
    void'($value$plusargs("mem_lat_max=%d", mem_latency_max));
    void'($value$plusargs("mem_awready=%d", mem_awready_percent));
    void'($value$plusargs("mem_wready=%d", mem_wready_percent));
    void'($value$plusargs("mem_arready=%d", mem_arready_percent));
    void'($value$plusargs("mem_rd_slverr=%d", mem_rd_slverr_permille));
    void'($value$plusargs("mem_rd_decerr=%d", mem_rd_decerr_permille));
    void'($value$plusargs("mem_wr_slverr=%d", mem_wr_slverr_permille));
    void'($value$plusargs("mem_wr_decerr=%d", mem_wr_decerr_permille));
    void'($value$plusargs("mem_poison=%d", mem_poison_permille));
    void'($value$plusargs("mem_in_order=%d", mem_in_order));

    // An agent must hand out between 1 and 255 credits per channel.
    for (int channel = 0; channel < 3; channel++) begin
      if (agent_credits[channel] < 1) agent_credits[channel] = 1;
      if (agent_credits[channel] > 255) agent_credits[channel] = 255;
    end
    if (io_write_tags + io_read_tags > 256) io_read_tags = 256 - io_write_tags;
    if (agent_tags > 256) agent_tags = 256;
    if (cache_lines > pool_lines) cache_lines = pool_lines;
  endfunction

  function string describe();
    return $sformatf(
        "data %0d ports %0d trackers %0d+%0d (tags %0d) evict %0d filter %0dx%0d slices %0d slice %0d",
        data_width,
        num_cpu_ports,
        home_trackers,
        io_write_trackers,
        io_write_tags,
        evict_trackers,
        sf_sets,
        sf_ways,
        num_slices,
        slice_id
    );
  endfunction

endclass
