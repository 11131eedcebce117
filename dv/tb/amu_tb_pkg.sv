package amu_tb_pkg;

  timeunit 1ns; timeprecision 100ps;

  import amu_pkg::*;

  typedef class amu_tb_env;

  // RUN STATE
  string test_name = "unnamed";
  bit test_done = 1'b0;
  bit trace = 1'b0;

  function automatic void tb_trace(int unsigned cycle, string what);
    if (trace) $display("%0d: %s", cycle, what);
  endfunction

  function automatic void tb_fail(string reason);
    if (!test_done) begin
      test_done = 1'b1;
      $display("TEST FAILED %s: %s", test_name, reason);
    end
    $fatal(1);
  endfunction

  function automatic void tb_pass();
    if (!test_done) begin
      test_done = 1'b1;
      $display("TEST PASSED %s", test_name);
    end
    $finish;
  endfunction

  function automatic void tb_measure(string name, string value);
    $display("MEASURE %s %s", name, value);
  endfunction

  // SPLITMIX HASH
  // Memory contents and generator choices that must not depend on call order
  // come from this hash of the seed and an index.
  function automatic bit [63:0] mix64(bit [63:0] x);
    bit [63:0] z;
    z = x + 64'h9E37_79B9_7F4A_7C15;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  function automatic bit [63:0] rand64();
    return {$urandom(), $urandom()};
  endfunction

  function automatic int unsigned urange(int unsigned lo, int unsigned hi);
    return $urandom_range(hi, lo);
  endfunction

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  // OPERAND HELPERS
  function automatic int unsigned size_bytes(amu_size_e size);
    return 1 << size;
  endfunction

  function automatic bit [63:0] size_mask(amu_size_e size);
    return (size == SIZE_8B) ? '1 : ((64'd1 << (8 * size_bytes(size))) - 1);
  endfunction

  function automatic bit is_int_op(amu_opcode_e op);
    return op inside {OP_SWAP, OP_CAS, OP_ADD, OP_AND, OP_OR, OP_XOR, OP_SMIN, OP_SMAX, OP_UMIN,
                      OP_UMAX};
  endfunction

  function automatic string op_name(logic [3:0] op);
    case (op)
      4'h0: return "SWAP";
      4'h1: return "CAS";
      4'h2: return "ADD";
      4'h3: return "AND";
      4'h4: return "OR";
      4'h5: return "XOR";
      4'h6: return "SMIN";
      4'h7: return "SMAX";
      4'h8: return "UMIN";
      4'h9: return "UMAX";
      4'hA: return "FADD";
      4'hB: return "BARRIER_ARRIVE";
      4'hC: return "WAIT_ADDR";
      4'hD: return "WAIT_BARRIER";
      4'hE: return "OPCODE_E";
      default: return "CREDIT_RETURN";
    endcase
  endfunction

  function automatic string status_name(logic [3:0] st);
    case (st)
      4'h0: return "OK";
      4'h1: return "CMP_FAIL";
      4'h2: return "WOKEN";
      4'h3: return "NOT_PARKED";
      4'h8: return "ERR_OPCODE";
      4'h9: return "ERR_SIZE";
      4'hA: return "ERR_ALIGN";
      4'hB: return "ERR_UNSUPPORTED";
      4'hC: return "ERR_BARRIER";
      4'hD: return "ERR_FETCH";
      default: return $sformatf("STATUS_%0h", st);
    endcase
  endfunction

  function automatic line_addr_t line_of(addr_t addr);
    return addr[ADDR_W-1:LINE_OFFSET_W];
  endfunction

  function automatic addr_t addr_of(line_addr_t line, int unsigned byte_offset);
    return {line, LINE_OFFSET_W'(byte_offset)};
  endfunction

  // CONFIGURATION
  class amu_tb_cfg;
    // build
    int unsigned lines = LINES;
    int unsigned entries = ENTRIES;
    int unsigned fetch_slots = FETCH_SLOTS;
    int unsigned wb_ids = WB_IDS;
    int unsigned evict_low_water = EVICT_LOW_WATER;
    int unsigned barriers = BARRIERS;
    int unsigned monitor_keys = MONITOR_KEYS;
    int unsigned gnt_credits = FILL_BUFS;  // one per fill buffer of the build
    bit fp_en = 1'b0;
    bit sync_en = 1'b0;
    int unsigned seed = 1;

    // fabric
    int unsigned sources = 64;
    int unsigned sink_entries = 8;

    // home
    int unsigned home_req_entries = 32;
    int unsigned home_wb_entries = 40;
    int unsigned home_srsp_entries = 8;
    int unsigned home_entry_hold_min = 1;  // cycles a receive entry stays busy
    int unsigned home_entry_hold_max = 1;
    int unsigned grant_latency_min = 60;
    int unsigned grant_latency_max = 60;
    int unsigned wback_latency_min = 60;
    int unsigned wback_latency_max = 60;
    int unsigned retry_latency = 4;
    int unsigned retry_percent = 0;
    int unsigned grant_error_percent = 0;

    // snoops from the home
    int unsigned snoop_permille = 0;  // chance per cycle of a random snoop
    int unsigned snoop_free_percent = 0;  // of those, to a line we do not hold
    int unsigned snoop_wb_percent = 0;  // to a line being given back
    int unsigned snoop_idle_percent = 0;  // to a held line with no request waiting
    int unsigned snoop_on_ack_permille = 0;  // chance of a snoop 1 to 4 cycles after a GrantAck
    int unsigned snoop_on_wb_percent = 0;  // chance of a snoop in the cycle after a WriteBack or Evict
    int unsigned snoop_reuse = 0;  // least cycles from a snoop answer to a Snoop on the credit it frees

    // competing requester
    int unsigned comp_hold_min = 10;
    int unsigned comp_hold_max = 40;
    int unsigned comp_gap_min = 0;
    int unsigned comp_gap_max = 10;
    int unsigned comp_retry_percent = 50;

    // checks
    int unsigned watchdog_cycles = 20000;
    int unsigned snoop_bound = 256;
  endclass

  typedef class amu_sync_rec;
  typedef class amu_sync_model;
  typedef class amu_rsp_sink;
  typedef class amu_apb_driver;
  typedef class amu_apb_xfer;

  `include "amu_tb_model.svh"
  `include "amu_tb_fabric.svh"
  `include "amu_tb_home.svh"
  `include "amu_tb_apb.svh"
  `include "amu_tb_sync_model.svh"
  `include "amu_tb_env.svh"
  `include "amu_tb_tests.svh"

endpackage
