package amu_hn_tb_pkg;

  timeunit 1ns; timeprecision 100ps;

  import amu_hn_pkg::*;

  // RUN STATE
  string test_name = "unnamed";
  bit test_done = 1'b0;
  bit trace = 1'b0;
  bit [63:0] data_salt;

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

  // RANDOM HELPERS
  function automatic bit [63:0] mix64(bit [63:0] x);
    bit [63:0] z;
    z = x + 64'h9E37_79B9_7F4A_7C15;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  function automatic int unsigned urange(int unsigned lo, int unsigned hi);
    return (hi <= lo) ? lo : $urandom_range(hi, lo);
  endfunction

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  function automatic line_data_t random_line();
    line_data_t value;
    for (int word = 0; word < LINE_W / 32; word++) value[word*32+:32] = $urandom();
    return value;
  endfunction

  // Memory contents before any write, the same for the memory and the reference model
  function automatic line_data_t initial_line(line_addr_t line);
    line_data_t value;
    for (int word = 0; word < LINE_W / 64; word++)
      value[word*64+:64] = mix64(data_salt ^ {line, 6'(word)} ^ 64'h5A5A_0000_0000_0000);
    return value;
  endfunction

  function automatic line_data_t merge_bytes(line_data_t base, byte_mask_t mask, line_data_t bytes);
    line_data_t value = base;
    for (int b = 0; b < LINE_BYTES; b++) if (mask[b]) value[b*8+:8] = bytes[b*8+:8];
    return value;
  endfunction

  function automatic string req_name(logic [1:0] opcode);
    case (opcode)
      2'd0: return "ReadShared";
      2'd1: return "ReadUnique";
      2'd2: return "ReadOnce";
      default: return "ReqUnknown";
    endcase
  endfunction

  function automatic string wb_name(logic [1:0] kind);
    case (kind)
      2'd0: return "WriteBack";
      2'd1: return "Evict";
      2'd2: return "WriteUnique";
      default: return "WbUnknown";
    endcase
  endfunction

  function automatic int unsigned count_nodes(node_vec_t nodes);
    return $countones(nodes);
  endfunction

  function automatic node_vec_t node_bit(node_t node);
    node_vec_t vec = '0;
    vec[node] = 1'b1;
    return vec;
  endfunction

  function automatic group_vec_t groups_of(node_vec_t nodes);
    group_vec_t groups = '0;
    for (int g = 0; g < GROUPS; g++) groups[g] = |nodes[g*GROUP_NODES+:GROUP_NODES];
    return groups;
  endfunction

  function automatic node_vec_t nodes_of_groups(group_vec_t groups);
    node_vec_t nodes = '0;
    for (int g = 0; g < GROUPS; g++) if (groups[g]) nodes[g*GROUP_NODES+:GROUP_NODES] = '1;
    return nodes;
  endfunction

  function automatic string nodes_text(node_vec_t nodes);
    string text = "{";
    for (int n = 0; n < NODES; n++) if (nodes[n]) text = {text, $sformatf(" %0d", n)};
    return {text, " }"};
  endfunction

  typedef class hn_env;
  typedef class hn_ref;
  typedef class hn_line_ref;

  `include "amu_hn_tb_credit.svh"
  `include "amu_hn_tb_apb.svh"
  `include "amu_hn_tb_mem.svh"
  `include "amu_hn_tb_ref.svh"
  `include "amu_hn_tb_node.svh"
  `include "amu_hn_tb_env.svh"
  `include "amu_hn_tb_tests.svh"

endpackage
