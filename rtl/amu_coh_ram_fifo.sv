// First-in first-out queue in a two-port RAM with a head buffer in flops.
`include "amu_assert.svh"

module amu_coh_ram_fifo #(
    parameter int unsigned DEPTH = 256,
    parameter type T = logic,
    parameter bit FORCE_MACRO = 1'b0  // RAM macro even for an array small enough for flops
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic push_i,
    input  T     push_data_i,
    input  logic pop_i,
    output logic head_valid_o,
    output T     head_o,
    output logic empty_o
);

  localparam int unsigned ENTRY_W = $bits(T);
  localparam int unsigned RAM_LANE_W = 16;
  localparam int unsigned RAM_W = ((ENTRY_W + RAM_LANE_W - 1) / RAM_LANE_W) * RAM_LANE_W;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned HEAD_DEPTH = 2;
  localparam bit FLOP_ARRAY = !FORCE_MACRO && DEPTH * RAM_W <= 4096;

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [1:0] head_count_t;

  // RAM PART
  ptr_t wr_ptr_q;
  ptr_t rd_ptr_q;
  count_t ram_count_q;
  logic read_q;  // RAM data for the head buffer arrives this cycle
  logic ram_push;
  logic ram_read;
  logic [RAM_W-1:0] ram_wr_data;
  logic [RAM_W-1:0] ram_rd_data;
  logic [ENTRY_W-1:0] ram_rd_entry;

  // HEAD BUFFER
  T head_q[HEAD_DEPTH];
  T head_d[HEAD_DEPTH];
  head_count_t head_count_q;
  head_count_t head_count_d;
  head_count_t head_count_popped;
  logic head_push;
  logic direct;
  T head_push_data;

  function automatic ptr_t next_ptr(ptr_t ptr);
    return (ptr == ptr_t'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // ROUTING
  // A push goes straight to the head buffer only while nothing older sits in
  // the RAM or is being read from it, so order is kept.
  assign head_count_popped = head_count_q - head_count_t'(pop_i);
  assign direct = push_i && ram_count_q == '0 && !read_q
                  && head_count_popped < head_count_t'(HEAD_DEPTH);
  assign ram_push = push_i && !direct;

  // A read is started only when the head buffer will have room for its data.
  assign ram_read = ram_count_q != '0 && (head_count_popped + head_count_t'(read_q)) < 2'd2;

  // RAM
  assign ram_wr_data = RAM_W'(push_data_i);
  assign ram_rd_entry = ram_rd_data[ENTRY_W-1:0];

  if (RAM_W > ENTRY_W) begin : g_pad
    logic unused_pad;
    assign unused_pad = ^ram_rd_data[RAM_W-1:ENTRY_W];
  end

  amu_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(RAM_W),
      .LANE_W(RAM_LANE_W),
      .FLOP_ARRAY(FLOP_ARRAY)
  ) u_ram (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .rd_en_i     (ram_read),
      .rd_addr_i   (rd_ptr_q),
      .rd_data_o   (ram_rd_data),
      .wr_en_i     (ram_push),
      .wr_addr_i   (wr_ptr_q),
      .wr_lane_en_i('1),
      .wr_data_i   (ram_wr_data)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q    <= '0;
      rd_ptr_q    <= '0;
      ram_count_q <= '0;
      read_q      <= 1'b0;
    end else begin
      if (ram_push) begin
        wr_ptr_q <= next_ptr(wr_ptr_q);
      end
      if (ram_read) begin
        rd_ptr_q <= next_ptr(rd_ptr_q);
      end
      ram_count_q <= ram_count_q + count_t'(ram_push) - count_t'(ram_read);
      read_q      <= ram_read;
    end
  end

  // HEAD BUFFER UPDATE
  assign head_push = read_q || direct;
  assign head_push_data = read_q ? T'(ram_rd_entry) : push_data_i;
  assign head_count_d = head_count_popped + head_count_t'(head_push);

  always_comb begin
    head_d[0] = head_q[0];
    head_d[1] = head_q[1];
    if (pop_i) begin
      head_d[0] = head_q[1];
    end
    if (head_push) begin
      if (head_count_popped == '0) begin
        head_d[0] = head_push_data;
      end else begin
        head_d[1] = head_push_data;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop_i || head_push) begin
      head_q <= head_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_count_q <= '0;
    end else begin
      head_count_q <= head_count_d;
    end
  end

  assign head_valid_o = head_count_q != '0;
  assign head_o = head_q[0];
  assign empty_o = head_count_q == '0 && !read_q && ram_count_q == '0;

  // ASSERTIONS
  `AMU_ASSERT(a_ram_fifo_no_overflow, ram_push |-> ram_count_q < count_t'(DEPTH))
  `AMU_ASSERT(a_ram_fifo_pop_valid, pop_i |-> head_count_q != '0)
  `AMU_ASSERT(a_ram_fifo_head_room, head_count_q <= head_count_t'(HEAD_DEPTH))
  `AMU_ASSERT(a_ram_fifo_one_head_push, !(read_q && direct))
  `AMU_ASSERT_KNOWN(a_ram_fifo_push_known, push_i)
  `AMU_ASSERT_KNOWN(a_ram_fifo_pop_known, pop_i)

endmodule
