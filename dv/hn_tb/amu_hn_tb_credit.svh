// INBOUND CHANNEL CREDITS
// Credits the home node has handed us for one of its inbound channels.
class hn_tx_credits;
  string       name;
  int unsigned full;
  int unsigned held;
  int unsigned returned;  // since link-up
  int unsigned link_cycle;
  bit          link_seen;

  function new(string name, int unsigned full);
    this.name = name;
    this.full = full;
  endfunction

  function void link_rise(int unsigned cycle);
    link_seen = 1'b1;
    link_cycle = cycle;
    returned = 0;
    held = 0;
  endfunction

  function void link_fall();
    link_seen = 1'b0;
    held = 0;
  endfunction

  function void sample(int unsigned cycle, logic credit);
    if (credit === 1'bx || credit === 1'bz)
      tb_fail($sformatf("%s credit unknown in cycle %0d", name, cycle));
    if (credit) begin
      if (!link_seen) tb_fail($sformatf("%s credit returned while link-up is low, cycle %0d", name, cycle));
      held++;
      returned++;
      if (held > full)
        tb_fail($sformatf("%s credits held %0d above the %0d the channel has, cycle %0d", name, held, full,
                          cycle));
    end
    if (link_seen && cycle == link_cycle + full + 1 && returned < full)
      tb_fail($sformatf("%s returned %0d of %0d credits by %0d cycles after link-up", name, returned,
                        full, full + 1));
  endfunction

  function bit take();
    if (held == 0) return 1'b0;
    held--;
    return 1'b1;
  endfunction
endclass

// OUTBOUND CHANNEL CREDITS
// Credits we hand the home node for one of its outbound channels, each given
// back a random hold time after the flit that spent it.
class hn_rx_credits;
  string       name;
  int unsigned pool;
  int unsigned hold_min = 0;
  int unsigned hold_max = 0;
  int unsigned owed;
  int unsigned dut_held;
  int unsigned free_at [$];
  bit          give_now;
  bit          stop;  // withhold every credit
  logic        credit;

  function new(string name, int unsigned pool);
    this.name = name;
    this.pool = pool;
    credit = 1'b0;
  endfunction

  function void link_rise();
    free_at.delete();
    owed = pool;
    dut_held = 0;
  endfunction

  function void link_fall();
    free_at.delete();
    owed = 0;
    dut_held = 0;
  endfunction

  function void drive(int unsigned cycle, bit link_seen);
    credit = 1'b0;
    while (free_at.size() > 0 && free_at[0] <= cycle) begin
      void'(free_at.pop_front());
      owed++;
    end
    if (link_seen && owed > 0 && !stop) begin
      owed--;
      credit = 1'b1;
      give_now = 1'b1;
    end
  endfunction

  function void receive(int unsigned cycle);
    int unsigned due;
    int idx;
    if (dut_held == 0) tb_fail($sformatf("%s flit sent without a credit in cycle %0d", name, cycle));
    dut_held--;
    due = cycle + 1 + urange(hold_min, hold_max);
    idx = free_at.size();
    while (idx > 0 && free_at[idx-1] > due) idx--;
    free_at.insert(idx, due);
  endfunction

  // A credit given in this cycle may be spent from the next one on
  function void post_sample();
    if (give_now) dut_held++;
    give_now = 1'b0;
  endfunction

  function bit all_back();
    return free_at.size() == 0 && dut_held + owed == pool;
  endfunction
endclass
