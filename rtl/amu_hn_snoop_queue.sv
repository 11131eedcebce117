// Fan-out queue of the snoop unit: a two-port RAM behind a two-entry head buffer.
module amu_hn_snoop_queue #(
    parameter int unsigned DEPTH = 88,
    parameter type T = logic
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic push_i,
    input  T     push_data_i,
    output logic full_o,
    output logic empty_o,
    input  logic pop_i,
    output logic head_valid_o,
    output T     head_o
);

  `include "amu_assert.svh"

  localparam int unsigned ENTRY_W = $bits(T);
  localparam int unsigned LANE_W = 16;
  localparam int unsigned RAM_W = ((ENTRY_W + LANE_W - 1) / LANE_W) * LANE_W;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned FLOP_ARRAY_MAX_BITS = 4096;
  localparam bit FLOP_ARRAY = DEPTH * RAM_W <= FLOP_ARRAY_MAX_BITS;

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [1:0] head_count_t;

  function automatic ptr_t next_ptr(ptr_t ptr);
    return (ptr == ptr_t'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // RAM
  ptr_t                    wr_ptr_q;
  ptr_t                    rd_ptr_q;
  count_t                  ram_count_q;
  logic                    read_q;  // RAM read data is for the head buffer this cycle
  logic                    ram_write;
  logic                    ram_read;
  logic        [RAM_W-1:0] ram_rd_data;

  // HEAD BUFFER
  T                        head_q                                                     [2];
  head_count_t             head_count_q;
  head_count_t             head_left;
  logic                    head_load;
  logic                    bypass;
  T                        head_load_data;

  // A push bypasses the RAM only while nothing older is in or leaving it.
  assign head_left = head_count_q - head_count_t'(pop_i);
  assign bypass = push_i && ram_count_q == '0 && !read_q && head_left != 2'd2;
  assign ram_write = push_i && !bypass;
  assign ram_read = ram_count_q != '0 && (head_left + head_count_t'(read_q)) < 2'd2;

  amu_ram_1r1w #(
      .DEPTH     (DEPTH),
      .WIDTH     (RAM_W),
      .LANE_W    (RAM_W),
      .FLOP_ARRAY(FLOP_ARRAY)
  ) u_ram (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .rd_en_i     (ram_read),
      .rd_addr_i   (rd_ptr_q),
      .rd_data_o   (ram_rd_data),
      .wr_en_i     (ram_write),
      .wr_addr_i   (wr_ptr_q),
      .wr_lane_en_i(1'b1),
      .wr_data_i   (RAM_W'(push_data_i))
  );

  if (RAM_W > ENTRY_W) begin : g_pad
    logic unused_pad;
    assign unused_pad = ^ram_rd_data[RAM_W-1:ENTRY_W];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q    <= '0;
      rd_ptr_q    <= '0;
      ram_count_q <= '0;
      read_q      <= 1'b0;
    end else begin
      if (ram_write) begin
        wr_ptr_q <= next_ptr(wr_ptr_q);
      end
      if (ram_read) begin
        rd_ptr_q <= next_ptr(rd_ptr_q);
      end
      ram_count_q <= ram_count_q + count_t'(ram_write) - count_t'(ram_read);
      read_q      <= ram_read;
    end
  end

  // HEAD UPDATE
  assign head_load = read_q || bypass;
  assign head_load_data = read_q ? T'(ram_rd_data[ENTRY_W-1:0]) : push_data_i;

  always_ff @(posedge clk_i) begin
    if (pop_i) begin
      head_q[0] <= head_q[1];
    end
    if (head_load) begin
      head_q[head_left[0]] <= head_load_data;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_count_q <= '0;
    end else begin
      head_count_q <= head_left + head_count_t'(head_load);
    end
  end

  assign head_valid_o = head_count_q != '0;
  assign head_o = head_q[0];
  assign full_o = ram_count_q == count_t'(DEPTH);
  assign empty_o = head_count_q == '0 && ram_count_q == '0 && !read_q;

  // ASSERTIONS
  `AMU_ASSERT(NoOverflow, push_i |-> !full_o)
  `AMU_ASSERT(PopNeedsHead, pop_i |-> head_valid_o)
  `AMU_ASSERT(HeadBounded, head_count_q <= 2'd2)
  `AMU_ASSERT(OneHeadLoad, !(read_q && bypass))
  `AMU_ASSERT_KNOWN(PushKnown, push_i)
  `AMU_ASSERT_KNOWN(PopKnown, pop_i)

endmodule
