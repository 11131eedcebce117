// Snoop fan-out requests of the lookups and back-invalidations, one taken a cycle.
module amu_hn_flow_fanout
  import amu_hn_pkg::*;
#(
    parameter int unsigned TRACKERS = 8,
    parameter int unsigned INDEX_W  = (TRACKERS > 1) ? $clog2(TRACKERS) : 1
) (
    input logic clk_i,
    input logic rst_ni,
    input hn_rec_t rec_i[MAX_TRACKERS],
    // Only the snoop and victim fields of the result are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input hn_sf_result_t result_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output hn_fanout_t fanout_o,
    input logic fanout_ready_i,
    output logic [TRACKERS-1:0] waiting_o  // asked earlier, not yet taken
);

  `include "amu_assert.svh"

  typedef logic [INDEX_W-1:0] index_t;

  typedef struct packed {
    hn_holders_t    targets;
    logic           exclude_valid;
    node_t exclude;
    hn_snp_kind_e   kind;
    hn_sf_state_e   found_state;
  } snoop_params_t;

  logic                         result_snoop;
  logic                         victim_start;
  snoop_params_t                result_params;
  snoop_params_t                victim_params;
  // Packed, so that synthesis keeps it in flops. As an array it is inferred
  // as a memory over the flow's 4,096-bit limit outside the RAM wrappers.
  snoop_params_t [TRACKERS-1:0] snoop_q;
  logic                         direct_valid;
  index_t                       direct_index;
  logic          [TRACKERS-1:0] defer;
  index_t                       out_index;
  logic                         out_direct;
  trk_t                         out_trk;

  assign result_snoop = result_i.valid && result_i.snoop;
  assign victim_start = result_i.valid && result_i.victim;

  always_comb begin
    result_params.targets       = result_i.targets;
    result_params.exclude_valid = result_i.exclude_valid;
    result_params.exclude       = result_i.exclude;
    result_params.kind          = result_i.snoop_kind;
    result_params.found_state   = result_i.found_state;

    victim_params.targets       = result_i.victim_holders;
    victim_params.exclude_valid = 1'b0;
    victim_params.exclude       = '0;
    victim_params.kind          = SNP_UNIQUE;
    victim_params.found_state   = result_i.victim_state;
  end

  // SNOOP PARAMETERS
  // Written at every start, so a fan-out that has to wait finds them.
  always_ff @(posedge clk_i) begin
    for (int t = 0; t < TRACKERS; t++) begin
      if (result_i.valid && result_i.trk == trk_t'(t)) begin
        snoop_q[t] <= result_params;
      end else if (victim_start && result_i.bi_trk == trk_t'(t)) begin
        snoop_q[t] <= victim_params;
      end
    end
  end

  // SENDER
  // The requester's snoops go first when a victim starts in the same cycle.
  assign direct_valid = result_snoop || victim_start;
  assign direct_index = index_t'(result_snoop ? result_i.trk : result_i.bi_trk);

  always_comb begin
    for (int t = 0; t < TRACKERS; t++) begin
      defer[t] = result_snoop && victim_start && result_i.bi_trk == trk_t'(t);
    end
  end

  amu_hn_flow_send #(
      .WIDTH  (TRACKERS),
      .INDEX_W(INDEX_W)
  ) u_send (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .direct_valid_i(direct_valid),
      .direct_index_i(direct_index),
      .defer_i       (defer),
      .ready_i       (fanout_ready_i),
      .valid_o       (fanout_o.valid),
      .index_o       (out_index),
      .direct_o      (out_direct),
      .waiting_o     (waiting_o)
  );

  // FAN-OUT FLIT
  // The BI record is written in the victim's own cycle and cannot be read
  // until the next, so a direct victim fan-out takes its line from the result.
  assign out_trk = trk_t'(out_index);

  always_comb begin
    snoop_params_t params;
    params             = snoop_q[out_index];
    fanout_o.trk       = out_trk;
    fanout_o.op        = rec_i[out_trk].op;
    fanout_o.line_addr = rec_i[out_trk].line_addr;
    if (out_direct && result_snoop) begin
      params = result_params;
    end else if (out_direct) begin
      params             = victim_params;
      fanout_o.op        = OP_BACK_INVAL;
      fanout_o.line_addr = result_i.victim_line;
    end
    fanout_o.kind          = params.kind;
    fanout_o.targets       = params.targets;
    fanout_o.exclude_valid = params.exclude_valid;
    fanout_o.exclude       = params.exclude;
    fanout_o.found_state   = params.found_state;
  end

  // ASSERTIONS
  `AMU_ASSERT_KNOWN(ResultValidKnown, result_i.valid)
  `AMU_ASSERT_KNOWN(ReadyKnown, fanout_ready_i)
  `AMU_ASSERT(VictimNotRequester, result_snoop && victim_start |-> result_i.trk != result_i.bi_trk)
  `AMU_ASSERT(FanoutHeld, fanout_o.valid && !fanout_ready_i |=> fanout_o.valid && $stable(fanout_o))
  `AMU_ASSERT(FanoutFieldsKnown, fanout_o.valid |-> !$isunknown(fanout_o))

  `AMU_COVER(VictimBesideSnoop, result_snoop && victim_start)
  `AMU_COVER(VictimDirect, fanout_o.valid && out_direct && !result_snoop)
  `AMU_COVER(FanoutRefused, fanout_o.valid && !fanout_ready_i)

endmodule
