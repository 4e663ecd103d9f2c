class mkc_tb_config;

  // BUILD
  int data_width      = 512;
  int row_bytes       = 64;
  int rows_per_line   = 1;
  int num_wr_trackers = 64;
  int num_rd_trackers = 96;
  int num_streams     = 32;
  int num_slices      = 8;

  // RUN
  string test            = "rand";
  int    seed            = 1;
  int    num_bursts      = 600;
  int    watchdog_cycles = 20000;
  int    max_cycles      = 200000;
  int    verbose         = 0;
  int    trace_from      = -1;
  int    trace_to        = -1;
  int    dump_at         = -1;

  // HOME
  int wr_latency_min[MAX_SLICES];
  int wr_latency_max[MAX_SLICES];
  int rd_latency_min[MAX_SLICES];
  int rd_latency_max[MAX_SLICES];
  int grant_delay_min   = 1;
  int grant_delay_max   = 4;
  int retry_permille    = 0;
  int refuse_delay_max  = 4;   // retry within this many cycles of arrival
  int credit_grant_min  = 8;   // credit grant after the retry
  int credit_grant_max  = 24;
  bit grant_first       = 0;   // credit grant sent ahead of its retry
  int tx_credits        = 32;  // home credits per bridge counter
  int credit_return_max = 0;   // extra random delay on credit returns
  int request_credits   = -1;  // credits per request lane, -1 tx_credits
  int request_delay_max = -1;  // the same for request lane credits, -1 credit_return_max
  int ack_delay_max     = 2;   // acknowledge reaches the slice this much later
  int ack_slice_delay[MAX_SLICES];  // fixed extra delay per slice
  bit ack_order_per_slice = 0; // acknowledges keep port order only within a slice
  int cmp_error_permille  = 0;
  int rd_error_permille   = 0;
  int rd_poison_permille  = 0;
  int drop_permille       = 0;
  int late_permille       = 0;
  int late_cycles         = 40000;
  int cpu_poll_percent    = 50;

  // AXI MASTER
  int aw_valid_percent  = 80;
  int w_valid_percent   = 85;
  int ar_valid_percent  = 80;
  int bready_percent    = 70;
  int rready_percent    = 70;
  int w_lag_max         = 64;
  int w_early_percent   = 0;   // bursts whose W beats may lead their AW
  int sparse_percent    = 25;
  int relaxed_percent   = 20;
  int nosnoop_percent   = 10;
  int poison_percent    = 0;
  int read_percent      = 40;
  int num_ids           = 8;
  int write_line_limit  = 0;   // hold AW while this many write lines are open
  int shared_percent    = 0;   // random bursts to the two shared lines, if the test sets none

  function new();
    for (int slice = 0; slice < MAX_SLICES; slice++) begin
      wr_latency_min[slice] = 30;
      wr_latency_max[slice] = 60;
      rd_latency_min[slice] = 30;
      rd_latency_max[slice] = 60;
      ack_slice_delay[slice] = 0;
    end
  endfunction

  function void set_build(int data_width_value, int num_wr, int num_rd, int num_streams_value,
                          int num_slices_value);
    data_width      = data_width_value;
    row_bytes       = data_width / 8;
    rows_per_line   = LINE_BYTES / row_bytes;
    num_wr_trackers = num_wr;
    num_rd_trackers = num_rd;
    num_streams     = num_streams_value;
    num_slices      = num_slices_value;
  endfunction

  function void set_wr_latency(int low, int high);
    for (int slice = 0; slice < MAX_SLICES; slice++) begin
      wr_latency_min[slice] = low;
      wr_latency_max[slice] = high;
    end
  endfunction

  function void set_rd_latency(int low, int high);
    for (int slice = 0; slice < MAX_SLICES; slice++) begin
      rd_latency_min[slice] = low;
      rd_latency_max[slice] = high;
    end
  endfunction

  // Plusargs are read after the test has set its own values, so a run line can override them.
  function void read_plusargs();
    int value;
    int high;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("bursts=%d", num_bursts));
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("verbose=%d", verbose));
    void'($value$plusargs("error_limit=%d", mkc_tb_error_limit));
    void'($value$plusargs("trace_from=%d", trace_from));
    void'($value$plusargs("trace_to=%d", trace_to));
    void'($value$plusargs("dump_at=%d", dump_at));
    if ($value$plusargs("wr_lat_min=%d", value) && $value$plusargs("wr_lat_max=%d", high)) begin
      set_wr_latency(value, high);
    end
    if ($value$plusargs("rd_lat_min=%d", value) && $value$plusargs("rd_lat_max=%d", high)) begin
      set_rd_latency(value, high);
    end
    if ($test$plusargs("slice_skew")) begin
      for (int slice = 0; slice < MAX_SLICES; slice++) begin
        wr_latency_min[slice] += 8 * slice;
        wr_latency_max[slice] += 8 * slice;
        rd_latency_min[slice] += 8 * slice;
        rd_latency_max[slice] += 8 * slice;
      end
    end
    void'($value$plusargs("retry=%d", retry_permille));
    void'($value$plusargs("grant_first=%d", grant_first));
    void'($value$plusargs("tx_credits=%d", tx_credits));
    void'($value$plusargs("credit_delay=%d", credit_return_max));
    void'($value$plusargs("request_credits=%d", request_credits));
    void'($value$plusargs("request_delay=%d", request_delay_max));
    void'($value$plusargs("ack_delay=%d", ack_delay_max));
    void'($value$plusargs("cmp_error=%d", cmp_error_permille));
    void'($value$plusargs("rd_error=%d", rd_error_permille));
    void'($value$plusargs("rd_poison=%d", rd_poison_permille));
    void'($value$plusargs("drop=%d", drop_permille));
    void'($value$plusargs("late=%d", late_permille));
    void'($value$plusargs("late_cycles=%d", late_cycles));
    void'($value$plusargs("bready=%d", bready_percent));
    void'($value$plusargs("rready=%d", rready_percent));
    void'($value$plusargs("w_lag=%d", w_lag_max));
    void'($value$plusargs("w_early=%d", w_early_percent));
    void'($value$plusargs("sparse=%d", sparse_percent));
    void'($value$plusargs("relaxed=%d", relaxed_percent));
    void'($value$plusargs("nosnoop=%d", nosnoop_percent));
    void'($value$plusargs("poison=%d", poison_percent));
    void'($value$plusargs("reads=%d", read_percent));
    void'($value$plusargs("ids=%d", num_ids));
    void'($value$plusargs("shared=%d", shared_percent));

    // Held-back responses are silent on purpose, so the watchdog waits them out.
    if (late_permille > 0 && watchdog_cycles <= late_cycles) watchdog_cycles = late_cycles + 20000;
  endfunction

endclass
