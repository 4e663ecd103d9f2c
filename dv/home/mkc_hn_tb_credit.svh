// Credits a model holds for one home rx channel. A credit seen on the wire in cycle n is
// spent from cycle n+1.
class mkc_hn_tb_credit_in;
  string name;
  int    held;
  int    limit;
  int    received;   // since reset, for the first-credit checks
  longint first_cycle = -1;

  function new(string name_value, int limit_value);
    name  = name_value;
    limit = limit_value;
  endfunction

  function void reset();
    held        = 0;
    received    = 0;
    first_cycle = -1;
  endfunction

  function void receive(bit credit, longint now);
    if (!credit) return;
    held++;
    received++;
    if (first_cycle < 0) first_cycle = now;
    if (held > limit) begin
      mkc_hn_tb_error($sformatf(
                      "home handed out %0d credits on %s, more than %0d", held, name, limit));
    end
  endfunction

  function bit available();
    return held > 0;
  endfunction

  function void spend();
    if (held <= 0) mkc_hn_tb_error($sformatf("model sent on %s without a credit", name));
    held--;
  endfunction
endclass

// Credits a model hands to the home for one home tx channel: the initial handout, then one
// back per message consumed after a delay.
class mkc_hn_tb_credit_out;
  string  name;
  int     handout_left;
  int     home_held;        // credits the home may still spend
  longint returns[$];       // cycles from which a credit is owed back, sorted
  bit     hold;             // no credit goes out while set

  function new(string name_value);
    name = name_value;
  endfunction

  function void reset(int initial_credits);
    handout_left = initial_credits;
    home_held    = 0;
    returns.delete();
  endfunction

  function void clear();
    reset(0);
  endfunction

  // A message from the home at the port in cycle now, returned after the given delay.
  function void consume(longint now, int delay);
    int position;
    if (home_held <= 0) begin
      mkc_hn_tb_error($sformatf("home sent on %s without a credit", name));
    end else begin
      home_held--;
    end
    position = returns.size();
    while (position > 0 && returns[position-1] > now + 1 + delay) position--;
    returns.insert(position, now + 1 + delay);
  endfunction

  // The wire as it stood in cycle now, after the messages of that cycle were consumed.
  function void count_wire(bit credit);
    if (credit) home_held++;
  endfunction

  function bit next_wire(longint next_cycle);
    if (hold) return 0;
    if (handout_left > 0) begin
      handout_left--;
      return 1;
    end
    if (returns.size() > 0 && returns[0] <= next_cycle) begin
      void'(returns.pop_front());
      return 1;
    end
    return 0;
  endfunction
endclass
