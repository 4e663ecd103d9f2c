class mkc_sys_config;
  int num_slices      = 8;
  int num_cpu_ports   = 2;
  int num_wr_trackers = 64;
  int num_rd_trackers = 96;

  // FABRIC
  int fabric_latency  = 2;
  int fabric_credits  = 32;  // per bridge counter
  int home_up_credits = 16;  // per home tx counter

  // MEMORY
  int mem_latency_min = 40;
  int mem_latency_max = 70;
  int mem_ready_percent = 100;

  // AGENTS
  int snoop_delay_min  = 10;
  int snoop_delay_max  = 30;
  int agent_percent    = 0;   // chance per cycle that a random agent starts something
  int agent_outstanding = 8;
  int agent_capacity   = 24;
  int observer_percent = 0;
  int observer_evict_percent = 5;

  function void read_plusargs();
    void'($value$plusargs("fabric_latency=%d", fabric_latency));
    void'($value$plusargs("mem_lat_min=%d", mem_latency_min));
    void'($value$plusargs("mem_lat_max=%d", mem_latency_max));
    void'($value$plusargs("mem_ready=%d", mem_ready_percent));
    void'($value$plusargs("snoop_min=%d", snoop_delay_min));
    void'($value$plusargs("snoop_max=%d", snoop_delay_max));
    void'($value$plusargs("agent=%d", agent_percent));
    void'($value$plusargs("observer=%d", observer_percent));
    void'($value$plusargs("outstanding=%d", agent_outstanding));
    void'($value$plusargs("fabric_credits=%d", fabric_credits));
    void'($value$plusargs("up_credits=%d", home_up_credits));
  endfunction
endclass
