// Request sender with a direct path, a pending bit per tracker and a held output.
module amu_hn_flow_send #(
    parameter int unsigned WIDTH   = 8,
    parameter int unsigned INDEX_W = (WIDTH > 1) ? $clog2(WIDTH) : 1
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               direct_valid_i,  // may go out in this cycle
    input  logic [INDEX_W-1:0] direct_index_i,
    input  logic [  WIDTH-1:0] defer_i,         // wait for a later cycle
    input  logic               ready_i,
    output logic               valid_o,
    output logic [INDEX_W-1:0] index_o,
    output logic               direct_o,        // the output is the direct request
    output logic [  WIDTH-1:0] waiting_o        // asked in an earlier cycle, not yet taken
);

  `include "amu_assert.svh"

  localparam logic [INDEX_W:0] LIMIT = (INDEX_W + 1)'(WIDTH);

  logic [  WIDTH-1:0] pending_q;
  logic [  WIDTH-1:0] pending_d;
  logic               hold_valid_q;
  logic               hold_valid_d;
  logic [INDEX_W-1:0] hold_index_q;
  logic [INDEX_W-1:0] hold_index_d;
  logic [  WIDTH-1:0] direct_onehot;
  logic [  WIDTH-1:0] hold_onehot;

  logic               taken;
  logic               slot_free;
  logic               pick_valid;
  logic [  WIDTH-1:0] pick_onehot;
  logic [INDEX_W-1:0] pick_index;
  logic               load_pick;
  logic               load_direct;

  always_comb begin
    for (int k = 0; k < WIDTH; k++) begin
      direct_onehot[k] = direct_valid_i && direct_index_i == INDEX_W'(k);
      hold_onehot[k]   = hold_valid_q && hold_index_q == INDEX_W'(k);
    end
  end

  // OUTPUT
  // A request on the output stays there until it is taken.
  assign valid_o  = hold_valid_q || direct_valid_i;
  assign index_o  = hold_valid_q ? hold_index_q : direct_index_i;
  assign direct_o = !hold_valid_q && direct_valid_i;
  assign taken    = valid_o && ready_i;

  // HOLD REFILL
  // The held slot refills from the pending bits before a direct request, so
  // pending requests take every other turn under a stream of direct ones.
  amu_hn_flow_pick #(
      .WIDTH  (WIDTH),
      .INDEX_W(INDEX_W)
  ) u_pick (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(pending_q),
      .taken_i  (load_pick),
      .valid_o  (pick_valid),
      .onehot_o (pick_onehot),
      .index_o  (pick_index)
  );

  assign slot_free = !valid_o || taken;
  assign load_pick = slot_free && pick_valid;
  assign load_direct = (!hold_valid_q && direct_valid_i && !ready_i) ||
      (hold_valid_q && taken && !pick_valid && direct_valid_i);

  always_comb begin
    hold_valid_d = hold_valid_q && !taken;
    hold_index_d = hold_index_q;
    if (load_pick) begin
      hold_valid_d = 1'b1;
      hold_index_d = pick_index;
    end else if (load_direct) begin
      hold_valid_d = 1'b1;
      hold_index_d = direct_index_i;
    end
  end

  // A direct request that is neither on the output nor held waits as pending.
  always_comb begin
    pending_d = (pending_q & ~(load_pick ? pick_onehot : '0)) | defer_i;
    if (hold_valid_q && !load_direct) begin
      pending_d = pending_d | direct_onehot;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q    <= '0;
      hold_valid_q <= 1'b0;
      hold_index_q <= '0;
    end else begin
      pending_q    <= pending_d;
      hold_valid_q <= hold_valid_d;
      hold_index_q <= hold_index_d;
    end
  end

  assign waiting_o = pending_q | hold_onehot;

  // ASSERTIONS
  `AMU_ASSERT_KNOWN(DirectKnown, direct_valid_i)
  `AMU_ASSERT_KNOWN(ReadyKnown, ready_i)
  `AMU_ASSERT(DirectInRange, direct_valid_i |-> {1'b0, direct_index_i} < LIMIT)
  `AMU_ASSERT(HoldInRange, hold_valid_q |-> {1'b0, hold_index_q} < LIMIT)
  `AMU_ASSERT(DeferNotWaiting, (defer_i & (pending_q | hold_onehot)) == '0)
  `AMU_ASSERT(DirectNotWaiting,
              direct_valid_i |-> (direct_onehot & (pending_q | hold_onehot)) == '0)
  `AMU_ASSERT(DirectNotDeferred, (direct_onehot & defer_i) == '0)
  `AMU_ASSERT(HeldNotPending, (hold_onehot & pending_q) == '0)
  `AMU_ASSERT(OutputHeld, valid_o && !ready_i |=> valid_o && $stable(index_o))

  `AMU_COVER(DirectTaken, direct_o && ready_i)
  `AMU_COVER(DirectHeld, direct_o && !ready_i)
  `AMU_COVER(PendingRefill, load_pick && taken)

endmodule
