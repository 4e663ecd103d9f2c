class mkc_sys_message;
  int            slice;
  longint        due;
  mkc_fab_req_t  req;
  mkc_fab_ack_t  ack;
  mkc_fab_wdat_t wdat;
  line_data_t    data;
  line_mask_t    mask;
  line_poison_t  poison;
  mkc_fab_rxreq_t rxreq;
  mkc_fab_rxrsp_t rxrsp;
  mkc_fab_rdat_t rdat;
endclass

// Sliced fabric between the bridge port and the homes' I/O ports. Each direction holds its own
// credits on both sides, so the bridge's single counter per channel feeds eight homes.
class mkc_sys_fabric;
  mkc_sys_config  cfg;

  // bridge to homes; acknowledges keep one queue so every home sees them in bridge order
  mkc_sys_message down_queue[SYS_CHANNELS_DOWN][MAX_SLICES][$];
  mkc_sys_message ack_queue[$];
  int             home_credits[MAX_SLICES][SYS_CHANNELS_DOWN];
  int             home_credits_seen[MAX_SLICES][SYS_CHANNELS_DOWN];
  int             bridge_owed[SYS_CHANNELS_DOWN];
  mkc_sys_down_t  down[MAX_SLICES];
  bit             bridge_credit_wire[SYS_CHANNELS_DOWN];

  // homes to bridge
  mkc_sys_message up_queue[SYS_CHANNELS_UP][MAX_SLICES][$];
  int             bridge_credits[SYS_CHANNELS_UP];
  int             home_owed[MAX_SLICES][SYS_CHANNELS_UP];
  int             up_turn[SYS_CHANNELS_UP];
  bit             up_valid[SYS_CHANNELS_UP];
  mkc_sys_message up_message[SYS_CHANNELS_UP];

  int             messages_down;
  int             messages_up;

  function new(mkc_sys_config config_value);
    cfg = config_value;
  endfunction

  function void reset();
    for (int channel = 0; channel < SYS_CHANNELS_DOWN; channel++) begin
      for (int slice = 0; slice < MAX_SLICES; slice++) begin
        down_queue[channel][slice].delete();
        home_credits[slice][channel] = 0;
        home_credits_seen[slice][channel] = 0;
      end
      bridge_owed[channel] = cfg.fabric_credits;
      bridge_credit_wire[channel] = 0;
    end
    ack_queue.delete();
    for (int channel = 0; channel < SYS_CHANNELS_UP; channel++) begin
      for (int slice = 0; slice < MAX_SLICES; slice++) begin
        up_queue[channel][slice].delete();
        home_owed[slice][channel] = cfg.home_up_credits;
      end
      bridge_credits[channel] = 0;
      up_valid[channel] = 0;
      up_turn[channel] = 0;
    end
    for (int slice = 0; slice < MAX_SLICES; slice++) down[slice] = '{default: '0};
  endfunction

  // SAMPLE
  function void bridge_credit_in(bit [2:0] credit);
    for (int channel = 0; channel < SYS_CHANNELS_UP; channel++)
    bridge_credits[channel] += credit[channel];
  endfunction

  function void bridge_request(int channel, mkc_fab_req_t req, longint now);
    mkc_sys_message message = new();
    message.slice = int'(req.slice);
    message.req   = req;
    message.due   = now + cfg.fabric_latency;
    if (message.slice >= cfg.num_slices) begin
      mkc_tb_error($sformatf("bridge request for slice %0d", message.slice));
      return;
    end
    down_queue[channel][message.slice].push_back(message);
    messages_down++;
  endfunction

  function void bridge_ack(mkc_fab_ack_t ack, longint now);
    mkc_sys_message message = new();
    message.slice = int'(ack.slice);
    message.ack   = ack;
    message.due   = now + cfg.fabric_latency;
    ack_queue.push_back(message);
    messages_down++;
  endfunction

  function void bridge_data(mkc_fab_wdat_t wdat, line_data_t data, line_mask_t mask,
                            line_poison_t poison, longint now);
    mkc_sys_message message = new();
    message.slice  = int'(wdat.slice);
    message.wdat   = wdat;
    message.data   = data;
    message.mask   = mask;
    message.poison = poison;
    message.due    = now + cfg.fabric_latency;
    down_queue[3][message.slice].push_back(message);
    messages_down++;
  endfunction

  // A home's messages and credits, seen at its port in this cycle.
  function void home_in(int slice, mkc_sys_up_t wires, longint now);
    for (int channel = 0; channel < SYS_CHANNELS_DOWN; channel++) begin
      home_credits[slice][channel] += wires.credit[channel];
      home_credits_seen[slice][channel] += wires.credit[channel];
    end
    if (wires.req_valid) begin
      mkc_sys_message message = new();
      message.slice = slice;
      message.rxreq = wires.req;
      message.due   = now + cfg.fabric_latency;
      if (int'(wires.req.slice) != slice)
        mkc_tb_error($sformatf("home %0d sent a request with slice %0d", slice, wires.req.slice));
      up_queue[0][slice].push_back(message);
    end
    if (wires.rsp_valid) begin
      mkc_sys_message message = new();
      message.slice = slice;
      message.rxrsp = wires.rsp;
      message.due   = now + cfg.fabric_latency;
      if (int'(wires.rsp.slice) != slice)
        mkc_tb_error($sformatf("home %0d sent a response with slice %0d", slice, wires.rsp.slice));
      up_queue[1][slice].push_back(message);
    end
    if (wires.dat_valid) begin
      mkc_sys_message message = new();
      message.slice  = slice;
      message.rdat   = wires.dat;
      message.data   = wires.dat_data;
      message.poison = wires.dat_poison;
      message.due    = now + cfg.fabric_latency;
      up_queue[2][slice].push_back(message);
    end
  endfunction

  // DRIVE
  // Picks what every port carries in the next cycle.
  function void advance(longint next);
    for (int slice = 0; slice < MAX_SLICES; slice++) begin
      down[slice] = '{default: '0};
      for (int channel = 0; channel < SYS_CHANNELS_UP; channel++) begin
        if (home_owed[slice][channel] > 0) begin
          down[slice].credit[channel] = 1'b1;
          home_owed[slice][channel]--;
        end
      end
    end

    // bridge to homes
    for (int slice = 0; slice < cfg.num_slices; slice++) begin
      for (int channel = 0; channel < SYS_CHANNELS_DOWN; channel++) begin
        mkc_sys_message message;
        bit resend;
        if (channel == 2 || down_queue[channel][slice].size() == 0) continue;
        message = down_queue[channel][slice][0];
        if (message.due > next) continue;
        resend = (channel < 2) && message.req.reserved;
        if (!resend && home_credits[slice][channel] == 0) continue;
        void'(down_queue[channel][slice].pop_front());
        if (!resend) begin
          home_credits[slice][channel]--;
          bridge_owed[channel]++;
        end
        case (channel)
          0: begin
            down[slice].req_rd_valid = 1'b1;
            down[slice].req_rd = message.req;
          end
          1: begin
            down[slice].req_wr_valid = 1'b1;
            down[slice].req_wr = message.req;
          end
          default: begin
            down[slice].dat_valid  = 1'b1;
            down[slice].dat        = message.wdat;
            down[slice].dat_data   = message.data;
            down[slice].dat_mask   = message.mask;
            down[slice].dat_poison = message.poison;
          end
        endcase
      end
    end
    if (ack_queue.size() > 0 && ack_queue[0].due <= next &&
        home_credits[ack_queue[0].slice][2] > 0) begin
      mkc_sys_message message = ack_queue.pop_front();
      home_credits[message.slice][2]--;
      bridge_owed[2]++;
      down[message.slice].ack_valid = 1'b1;
      down[message.slice].ack = message.ack;
    end
    for (int channel = 0; channel < SYS_CHANNELS_DOWN; channel++) begin
      bridge_credit_wire[channel] = bridge_owed[channel] > 0;
      if (bridge_owed[channel] > 0) bridge_owed[channel]--;
    end

    // homes to bridge, round robin over the slices
    for (int channel = 0; channel < SYS_CHANNELS_UP; channel++) begin
      up_valid[channel] = 0;
      if (bridge_credits[channel] == 0) continue;
      for (int step = 0; step < cfg.num_slices; step++) begin
        int slice = (up_turn[channel] + step) % cfg.num_slices;
        if (up_queue[channel][slice].size() == 0 || up_queue[channel][slice][0].due > next)
          continue;
        up_message[channel] = up_queue[channel][slice].pop_front();
        up_valid[channel] = 1;
        bridge_credits[channel]--;
        home_owed[slice][channel]++;
        up_turn[channel] = (slice + 1) % cfg.num_slices;
        messages_up++;
        break;
      end
    end
  endfunction

  function bit idle();
    for (int channel = 0; channel < SYS_CHANNELS_DOWN; channel++)
    for (int slice = 0; slice < MAX_SLICES; slice++)
    if (down_queue[channel][slice].size() > 0) return 0;
    for (int channel = 0; channel < SYS_CHANNELS_UP; channel++)
    for (int slice = 0; slice < MAX_SLICES; slice++)
    if (up_queue[channel][slice].size() > 0) return 0;
    return ack_queue.size() == 0;
  endfunction

  function void dump_state();
    for (int slice = 0; slice < cfg.num_slices; slice++) begin
      mkc_tb_note($sformatf(
                  "fabric slice %0d: down queues %0d %0d %0d credits %0d %0d %0d %0d, up queues %0d %0d %0d",
                  slice,
                  down_queue[0][slice].size(),
                  down_queue[1][slice].size(),
                  down_queue[3][slice].size(),
                  home_credits[slice][0],
                  home_credits[slice][1],
                  home_credits[slice][2],
                  home_credits[slice][3],
                  up_queue[0][slice].size(),
                  up_queue[1][slice].size(),
                  up_queue[2][slice].size()
                  ));
    end
    mkc_tb_note($sformatf(
                "fabric: acks queued %0d, bridge rx credits %0d %0d %0d",
                ack_queue.size(),
                bridge_credits[0],
                bridge_credits[1],
                bridge_credits[2]
                ));
  endfunction
endclass
