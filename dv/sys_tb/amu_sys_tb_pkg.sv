package amu_sys_tb_pkg;

  timeunit 1ns; timeprecision 100ps;

  import amu_hn_pkg::*;

  // NODES
  localparam node_t AMU_NODE = 8'h20;
  localparam int unsigned CORES = 3;
  localparam node_t CORE_NODE[CORES] = '{8'h02, 8'h03, 8'h0A};

  // MESH AND MEMORY SIZES
  localparam int unsigned MESH_DELAY = 2;
  localparam int unsigned MESH_ENTRIES = 16;  // mesh buffers for each home node outbound channel
  localparam int unsigned AMU_HOP_CREDITS = 8;  // mesh buffers for each AMU home channel
  localparam int unsigned CORE_HOP_CREDITS = 4;
  localparam int unsigned MEM_ENTRIES = 16;
  localparam int unsigned MEM_LATENCY = 60;
  localparam int unsigned FAB_RSP_ENTRIES = 16;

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

  function automatic bit [63:0] random64();
    return {$urandom(), $urandom()};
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
    value[word*64+:64] = mix64(data_salt ^ 64'({line, 6'(word)}) ^ 64'h3C3C_0000_0000_0000);
    return value;
  endfunction

  function automatic line_data_t merge_bytes(line_data_t base, byte_mask_t mask, line_data_t bytes);
    line_data_t value = base;
    for (int b = 0; b < LINE_BYTES; b++) if (mask[b]) value[b*8+:8] = bytes[b*8+:8];
    return value;
  endfunction

  function automatic bit masked_equal(line_data_t left, line_data_t right, byte_mask_t mask);
    for (int b = 0; b < LINE_BYTES; b++) if (mask[b] && left[b*8+:8] != right[b*8+:8]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic string line_diff(line_data_t seen, line_data_t expected);
    for (int word = 0; word < LINE_W / 64; word++)
    if (seen[word*64+:64] != expected[word*64+:64])
      return $sformatf(
          "word %0d is %h, expected %h", word, seen[word*64+:64], expected[word*64+:64]
      );
    return "equal";
  endfunction

  function automatic bit [49:0] node_line(node_t node, line_addr_t line);
    return {node, line};
  endfunction

  `include "amu_sys_tb_apb.svh"
  `include "amu_sys_tb_ref.svh"
  `include "amu_sys_tb_mem.svh"
  `include "amu_sys_tb_core.svh"
  `include "amu_sys_tb_fabric.svh"
  `include "amu_sys_tb_mesh.svh"
  `include "amu_sys_tb_env.svh"
  `include "amu_sys_tb_tests.svh"

endpackage
