// Wait monitor with the key table, the park quota and the walker that answers woken waiters.
module amu_wait_monitor
  import amu_pkg::*;
#(
    // The package defaults are named on purpose
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned LINES        = amu_pkg::LINES,
    parameter int unsigned ENTRIES      = amu_pkg::ENTRIES,
    parameter int unsigned MONITOR_KEYS = amu_pkg::MONITOR_KEYS
    /* verilator lint_on VARHIDDEN */
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // PARK DECISION IN E2
    // Only the key of the op is read here, amu_sync forms the answer.
    /* verilator lint_off UNUSEDSIGNAL */
    input  amu_sync_op_t              op_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                      park_ok_o,    // a wait on this key can park now
    // EVENTS
    input  amu_mon_evt_t              mon_evt_i,    // park or write in E3
    input  amu_slot_evt_t             release_i,    // line given up to a snoop
    input  amu_bar_wake_t             bar_wake_i,
    input  logic                      drain_i,
    output logic          [LINES-1:0] keyed_o,
    // WAITER LISTS
    output amu_link_evt_t             link_o,
    output amu_wake_evt_t             wake_o,
    input  entry_t                    wake_next_i,  // next pointer of the entry in wake_o
    output logic                      busy_o        // woken waiters still to answer
);

  `include "amu_assert.svh"

  localparam int unsigned KEYS = (MONITOR_KEYS < LINES / 2) ? MONITOR_KEYS : LINES / 2;
  localparam int unsigned QUOTA = 3 * ENTRIES / 4;
  localparam int unsigned COUNT_W = $clog2(QUOTA + 1);
  localparam int unsigned SLOT_IW = $clog2(LINES);
  localparam int unsigned ENTRY_IW = $clog2(ENTRIES);

  typedef logic [KEYS-1:0] key_vec_t;
  typedef logic [COUNT_W-1:0] count_t;

  // A key names a word of a held line or a barrier. Fields of the other
  // kind are zero, so a key compares as one value.
  typedef struct packed {
    logic        barrier_key;
    barrier_id_t barrier;
    slot_t       slot;
    word_idx_t   word;
  } key_addr_t;

  if (LINES < 8 || LINES > amu_pkg::LINES || ENTRIES < 8 || ENTRIES > amu_pkg::ENTRIES)
  begin : g_size_check
    $error("amu_wait_monitor LINES and ENTRIES must be within the package sizes");
  end
  if (MONITOR_KEYS < 2 || MONITOR_KEYS > amu_pkg::MONITOR_KEYS) begin : g_keys_check
    $error("amu_wait_monitor MONITOR_KEYS must be from 2 to %0d", amu_pkg::MONITOR_KEYS);
  end

  function automatic key_addr_t make_key(input logic barrier_key, input barrier_id_t barrier,
                                         input slot_t slot, input word_idx_t word);
    key_addr_t key;
    key             = '0;
    key.barrier_key = barrier_key;
    if (barrier_key) begin
      key.barrier = barrier;
    end else begin
      key.slot = slot;
      key.word = word;
    end
    return key;
  endfunction

  // Bits at or above the lowest set bit, in log depth
  function automatic key_vec_t at_or_above(input key_vec_t vec);
    key_vec_t above;
    above = vec;
    for (int shift = 1; shift < KEYS; shift = shift * 2) begin
      above = above | (above << shift);
    end
    return above;
  endfunction

  function automatic key_vec_t first_one(input key_vec_t vec);
    return vec & ~(at_or_above(vec) << 1);
  endfunction

  // KEY TABLE
  // Pending keys are woken and wait for the walker to take their waiters.
  key_vec_t  used_q;
  key_vec_t  used_d;
  key_vec_t  pending_q;
  key_vec_t  pending_d;
  key_addr_t addr_q       [KEYS];
  entry_t    head_q       [KEYS];
  count_t    count_q      [KEYS];

  // Table after this cycle's park, before the walker takes a key
  key_vec_t  used_park;
  key_addr_t addr_park    [KEYS];
  entry_t    head_park    [KEYS];
  count_t    count_park   [KEYS];

  // Parked waits not yet taken by the walker
  count_t    parked_q;
  count_t    parked_d;

  // WALKER
  logic      walk_busy_q;
  logic      walk_busy_d;
  entry_t    walk_entry_q;
  entry_t    walk_entry_d;
  count_t    walk_left_q;
  count_t    walk_left_d;

  // PARK IN E3
  // A park joins the key of its word or barrier, or takes the lowest free
  // key. The new waiter becomes the head of the key's list.
  logic      park;
  logic      notify;
  key_addr_t evt_addr;
  key_vec_t  park_match;
  key_vec_t  park_join;
  key_vec_t  park_new;
  logic      park_hit;
  entry_t    join_head;

  assign park = mon_evt_i.valid && mon_evt_i.park;
  assign notify = mon_evt_i.valid && !mon_evt_i.park;
  assign evt_addr = make_key(
      mon_evt_i.barrier_key, mon_evt_i.barrier, mon_evt_i.slot, mon_evt_i.word
  );

  always_comb begin
    for (int k = 0; k < KEYS; k++) begin
      park_match[k] = used_q[k] && (addr_q[k] == evt_addr);
    end
  end

  assign park_hit  = |park_match;
  assign park_join = park ? park_match : '0;
  assign park_new  = (park && !park_hit) ? first_one(~used_q) : '0;

  always_comb begin
    join_head = '0;
    for (int k = 0; k < KEYS; k++) begin
      join_head |= {ENTRY_W{park_join[k]}} & head_q[k];
    end
  end

  assign link_o.valid = park && park_hit;
  assign link_o.entry = mon_evt_i.entry;
  assign link_o.next  = join_head;

  always_comb begin
    for (int k = 0; k < KEYS; k++) begin
      used_park[k]  = used_q[k] || park_new[k];
      addr_park[k]  = park_new[k] ? evt_addr : addr_q[k];
      head_park[k]  = (park_join[k] || park_new[k]) ? mon_evt_i.entry : head_q[k];
      count_park[k] = park_new[k] ? count_t'(1) : count_q[k] + count_t'(park_join[k]);
    end
  end

  // WAKES
  // Wakes are matched after the park, so a key made in the cycle of its
  // barrier's wake or of the drain start is woken too.
  key_vec_t wake_hit;

  always_comb begin
    for (int k = 0; k < KEYS; k++) begin
      logic word_write;
      logic line_gone;
      logic barrier_done;
      word_write = notify && !addr_park[k].barrier_key && (addr_park[k].slot == mon_evt_i.slot)
          && (addr_park[k].word == mon_evt_i.word);
      line_gone = release_i.valid && !addr_park[k].barrier_key
          && (addr_park[k].slot == release_i.slot);
      barrier_done = bar_wake_i.valid && addr_park[k].barrier_key
          && (addr_park[k].barrier == bar_wake_i.barrier);
      wake_hit[k] = used_park[k] && (drain_i || word_write || line_gone || barrier_done);
    end
  end

  // WALKER PICK
  // The walker takes a woken key's whole list, this cycle's park included,
  // and frees the key. The next list is taken in the cycle of the last push.
  // Woken keys are taken round robin.
  logic     walk_last;
  logic     walk_free;
  key_vec_t pick_above_q;  // keys after the last one taken
  key_vec_t pick_masked;
  key_vec_t pick_oh;
  logic     pick;
  entry_t   pick_head;
  count_t   pick_count;

  assign walk_last   = walk_busy_q && (walk_left_q == count_t'(1));
  assign walk_free   = !walk_busy_q || walk_last;
  assign pick_masked = pending_q & pick_above_q;
  assign pick_oh     = !walk_free ? '0 : first_one((pick_masked != '0) ? pick_masked : pending_q);
  assign pick        = |pick_oh;

  always_comb begin
    pick_head  = '0;
    pick_count = '0;
    for (int k = 0; k < KEYS; k++) begin
      pick_head |= {ENTRY_W{pick_oh[k]}} & head_park[k];
      pick_count |= {COUNT_W{pick_oh[k]}} & count_park[k];
    end
  end

  assign used_d    = used_park & ~pick_oh;
  assign pending_d = (pending_q | wake_hit) & used_d;

  always_comb begin
    walk_busy_d  = walk_busy_q;
    walk_entry_d = walk_entry_q;
    walk_left_d  = walk_left_q;
    if (pick) begin
      walk_busy_d  = 1'b1;
      walk_entry_d = pick_head;
      walk_left_d  = pick_count;
    end else if (walk_last) begin
      walk_busy_d = 1'b0;
    end else if (walk_busy_q) begin
      walk_entry_d = wake_next_i;
      walk_left_d  = walk_left_q - count_t'(1);
    end
  end

  assign wake_o.valid = walk_busy_q;
  assign wake_o.entry = walk_entry_q;
  assign busy_o       = walk_busy_q || (pending_q != '0);

  assign parked_d     = parked_q + count_t'(park) - count_t'(walk_busy_q);

  // PARK DECISION
  // The op in E2 parks in the next cycle, after the park now in E3. It can
  // park if its key will exist or a key will be free then. A key the walker
  // takes now is free next cycle, so it never turns a yes into a no.
  key_addr_t op_addr;
  key_vec_t  op_match;
  logic      op_has_key;
  logic      key_spare;
  logic      quota_ok;

  assign op_addr = make_key(op_i.opcode == OP_WAIT_BARRIER, op_i.barrier, op_i.slot, op_i.word);

  always_comb begin
    for (int k = 0; k < KEYS; k++) begin
      op_match[k] = used_q[k] && (addr_q[k] == op_addr);
    end
  end

  assign op_has_key = (|op_match) || (park && (evt_addr == op_addr));
  assign key_spare  = |(~used_q & ~park_new);
  assign quota_ok   = int'(parked_d) < QUOTA;
  assign park_ok_o  = !drain_i && quota_ok && (op_has_key || key_spare);

  // KEYED LINES
  // The line vector is kept by its changes rather than decoded from every
  // key, which would take a slot decoder per key. A new address key sets its
  // line, and a freed address key clears its line unless another key after
  // this cycle still names it.
  logic [LINES-1:0] keyed_d;
  logic [LINES-1:0] keyed_q;
  logic             new_addr_key;
  slot_t            new_slot;
  logic             freed_addr_key;
  slot_t            freed_slot;
  logic             freed_slot_kept;

  assign new_addr_key = (park_new != '0) && !evt_addr.barrier_key;
  assign new_slot = evt_addr.slot;

  always_comb begin
    freed_addr_key = 1'b0;
    freed_slot     = '0;
    for (int k = 0; k < KEYS; k++) begin
      freed_addr_key |= pick_oh[k] && !addr_park[k].barrier_key;
      freed_slot |= {SLOT_W{pick_oh[k]}} & addr_park[k].slot;
    end
    freed_slot_kept = 1'b0;
    for (int k = 0; k < KEYS; k++) begin
      freed_slot_kept |= used_d[k] && !addr_park[k].barrier_key && (addr_park[k].slot == freed_slot);
    end
  end

  always_comb begin
    keyed_d = keyed_q;
    if (freed_addr_key && !freed_slot_kept) begin
      keyed_d[SLOT_IW'(freed_slot)] = 1'b0;
    end
    if (new_addr_key) begin
      keyed_d[SLOT_IW'(new_slot)] = 1'b1;
    end
  end

  assign keyed_o = keyed_q;

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q       <= '0;
      pending_q    <= '0;
      parked_q     <= '0;
      walk_busy_q  <= 1'b0;
      pick_above_q <= '0;
      walk_entry_q <= '0;
      walk_left_q  <= '0;
      keyed_q      <= '0;
      for (int k = 0; k < KEYS; k++) begin
        addr_q[k]  <= '0;
        head_q[k]  <= '0;
        count_q[k] <= '0;
      end
    end else begin
      used_q      <= used_d;
      pending_q   <= pending_d;
      parked_q    <= parked_d;
      walk_busy_q <= walk_busy_d;
      if (pick) begin
        pick_above_q <= at_or_above(pick_oh) << 1;
      end
      walk_entry_q <= walk_entry_d;
      walk_left_q  <= walk_left_d;
      keyed_q      <= keyed_d;
      for (int k = 0; k < KEYS; k++) begin
        addr_q[k]  <= addr_park[k];
        head_q[k]  <= head_park[k];
        count_q[k] <= used_d[k] ? count_park[k] : '0;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  int unsigned               listed;
  logic        [ENTRIES-1:0] parked_entries;
  logic                      slots_in_range;
  logic        [  LINES-1:0] keyed_now;

  always_comb begin
    listed = walk_busy_q ? int'(walk_left_q) : 0;
    slots_in_range = 1'b1;
    keyed_now = '0;
    for (int k = 0; k < KEYS; k++) begin
      if (used_q[k]) begin
        listed += int'(count_q[k]);
        slots_in_range &= addr_q[k].barrier_key || (int'(addr_q[k].slot) < LINES);
        if (!addr_q[k].barrier_key) begin
          keyed_now[SLOT_IW'(addr_q[k].slot)] = 1'b1;
        end
      end
    end
  end

  // Entries parked and not yet pushed by the walker
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parked_entries <= '0;
    end else begin
      if (wake_o.valid) begin
        parked_entries[ENTRY_IW'(wake_o.entry)] <= 1'b0;
      end
      if (park) begin
        parked_entries[ENTRY_IW'(mon_evt_i.entry)] <= 1'b1;
      end
    end
  end

  `AMU_ASSERT(ParkedCount, int'(parked_q) == listed)
  `AMU_ASSERT(ParkedEntries, int'(parked_q) == $countones(parked_entries))
  `AMU_ASSERT(QuotaKept, int'(parked_q) <= QUOTA)
  `AMU_ASSERT(ParkHasKey, park |-> park_hit || (~used_q != '0))
  `AMU_ASSERT(ParkEntryNew, park |-> !parked_entries[ENTRY_IW'(mon_evt_i.entry)])
  `AMU_ASSERT(ParkInRange, park |-> int'(mon_evt_i.entry) < ENTRIES)
  `AMU_ASSERT(WakeParked, wake_o.valid |-> parked_entries[ENTRY_IW'(wake_o.entry)])
  `AMU_ASSERT(WakeNotParkedNow, !(wake_o.valid && park && wake_o.entry == mon_evt_i.entry))
  `AMU_ASSERT(KeysUnique, $onehot0(park_match) && $onehot0(op_match))
  `AMU_ASSERT(PendingOnlyUsed, (pending_q & ~used_q) == '0)
  `AMU_ASSERT(KeySlotsInRange, slots_in_range)
  `AMU_ASSERT(WalkerHasWork, walk_busy_q |-> walk_left_q != '0)
  `AMU_ASSERT(PickOnlyWhenFree, pick |-> walk_free)
  `AMU_ASSERT(PickHasWaiters, pick |-> pick_count != '0)
  `AMU_ASSERT(PickOne, $onehot0(pick_oh))
  `AMU_ASSERT(PickPending, (pick_oh & ~pending_q) == '0)
  `AMU_ASSERT(KeyedMatchesKeys, keyed_q == keyed_now)
  `AMU_ASSERT(NoParkInDrain, park_ok_o |-> !drain_i)
  `AMU_ASSERT_KNOWN(ParkOkKnown, park_ok_o)
  `AMU_ASSERT_KNOWN(WakeValidKnown, wake_o.valid)
  `AMU_ASSERT_KNOWN(LinkValidKnown, link_o.valid)
  `AMU_ASSERT(WakeEntryKnown, wake_o.valid |-> !$isunknown(wake_o.entry))
  `AMU_ASSERT(EvtKnown, mon_evt_i.valid |-> !$isunknown(mon_evt_i))

  // Every used key has waiters
  for (genvar k = 0; k < KEYS; k++) begin : g_key_checks
    `AMU_ASSERT(KeyHasWaiters, used_q[k] |-> count_q[k] != '0)
  end
`endif

  `AMU_COVER(KeysFull, used_q == '1)
  `AMU_COVER(QuotaFull, int'(parked_q) == QUOTA)
  `AMU_COVER(ParkJoinsPickedKey, park && (park_join & pick_oh) != '0)
  `AMU_COVER(TwoKeysWoken, $countones(pending_q) > 1)
  `AMU_COVER(BackToBackLists, walk_last && pick)
  `AMU_COVER(ParkMeetsBarrierWake, park && evt_addr.barrier_key && bar_wake_i.valid)

endmodule
