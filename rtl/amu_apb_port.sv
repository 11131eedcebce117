// Always-on APB4 transfer control with the registered read data and slave error.
module amu_apb_port
  import amu_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  released_i,     // the synchronized reset has released
    // Address and write data are only checked here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [APB_ADDR_W-1:0] apb_paddr_i,
    input  logic [APB_DATA_W-1:0] apb_pwdata_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  apb_psel_i,
    input  logic                  apb_penable_i,
    input  logic                  apb_pwrite_i,
    output logic [APB_DATA_W-1:0] apb_prdata_o,
    output logic                  apb_pready_o,
    output logic                  apb_pslverr_o,
    input  logic [APB_DATA_W-1:0] rdata_i,        // register selected by PADDR
    input  logic                  mapped_i,
    input  logic                  hold_i,         // a setup write waits to be applied
    output logic                  ready_o,        // reset released, transfers complete
    output logic                  pending_o       // a transfer waits for its access cycle
);

  `include "amu_assert.svh"

  logic                  pending_q;
  logic [APB_DATA_W-1:0] rdata_q;
  logic                  slverr_q;
  logic                  access;

  // PREADY is the synchronized reset itself, so a transfer completes in the
  // first cycle after the release. Only a held setup write adds wait states.
  assign access = apb_psel_i && apb_penable_i && released_i && !hold_i;

  // READ DATA AND ERROR
  // Read data and PSLVERR are registered while the transfer waits for its
  // access cycle, and are zero outside a transfer.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      rdata_q   <= '0;
      slverr_q  <= 1'b0;
    end else begin
      pending_q <= apb_psel_i && !access;
      if (apb_psel_i && !access) begin
        rdata_q  <= apb_pwrite_i ? '0 : rdata_i;
        slverr_q <= !mapped_i;
      end else begin
        rdata_q  <= '0;
        slverr_q <= 1'b0;
      end
    end
  end

  // A transfer whose setup came before the release has nothing registered,
  // so its access cycle takes the register bank's answer directly.
  assign apb_prdata_o  = pending_q ? rdata_q : ((access && !apb_pwrite_i) ? rdata_i : '0);
  assign apb_pslverr_o = pending_q ? slverr_q : (access && !mapped_i);
  assign apb_pready_o  = released_i && !hold_i;
  assign ready_o       = released_i;
  assign pending_o     = pending_q;

  // ASSERTIONS
  // APB4 master rules
  `AMU_ASSERT_KNOWN(PselKnown, apb_psel_i)
  `AMU_ASSERT(ControlKnown, apb_psel_i |-> !$isunknown({apb_penable_i, apb_pwrite_i, apb_paddr_i}))
  `AMU_ASSERT(WdataKnown, apb_psel_i && apb_pwrite_i |-> !$isunknown(apb_pwdata_i))
  `AMU_ASSERT(EnableNeedsSelect, apb_penable_i |-> apb_psel_i)
  `AMU_ASSERT(SetupThenAccess, apb_psel_i && !apb_penable_i |=> apb_psel_i && apb_penable_i)
  `AMU_ASSERT(AccessAfterSetup, apb_psel_i && apb_penable_i |-> $past(apb_psel_i))
  `AMU_ASSERT(EnableDropsAfterAccess, access |=> !apb_penable_i)
  // Address, direction and write data hold from setup to the end of the access.
  logic open_transfer;
  assign open_transfer = apb_psel_i && !access;
  `AMU_ASSERT(AddrStable, open_transfer |=> $stable(apb_paddr_i))
  `AMU_ASSERT(WriteStable, open_transfer |=> $stable(apb_pwrite_i))
  `AMU_ASSERT(WdataStable, open_transfer && apb_pwrite_i |=> $stable(apb_pwdata_i))

  // Port invariants
  `AMU_ASSERT(ReleasedStaysHigh, released_i |=> released_i)
  `AMU_ASSERT(HoldOnlyInAccess, hold_i |-> apb_psel_i && apb_penable_i && apb_pwrite_i)
  `AMU_ASSERT(AccessWasPending, access && $past(released_i) |-> pending_q)
  `AMU_ASSERT(HeldTransferPending, hold_i && $past(hold_i) |-> pending_q)
  `AMU_ASSERT_KNOWN(PreadyKnown, apb_pready_o)
  `AMU_ASSERT_KNOWN(PslverrKnown, apb_pslverr_o)

endmodule
