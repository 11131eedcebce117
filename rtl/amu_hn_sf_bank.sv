// One snoop filter bank: its set RAM, write queue and forwarding compare.
module amu_hn_sf_bank #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 656,
    parameter int unsigned QUEUE_DEPTH = 4
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // sweep
    input  logic                             sweep_i,       // write sweep_addr_i Invalid
    input  logic [        $clog2(DEPTH)-1:0] sweep_addr_i,
    // S1 read, data in S2
    input  logic                             rd_i,
    input  logic [        $clog2(DEPTH)-1:0] rd_addr_i,
    output logic [                WIDTH-1:0] rd_data_o,
    // S4 update
    input  logic                             upd_i,
    input  logic [        $clog2(DEPTH)-1:0] upd_addr_i,
    input  logic [                WIDTH-1:0] upd_data_i,
    output logic [$clog2(QUEUE_DEPTH+1)-1:0] count_o,
    // S3 forwarding
    input  logic [        $clog2(DEPTH)-1:0] fwd_addr_i,
    output logic                             fwd_hit_o,
    output logic [                WIDTH-1:0] fwd_data_o
);

  `include "amu_assert.svh"

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(QUEUE_DEPTH + 1);

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [WIDTH-1:0] word_t;

  // WRITE QUEUE
  // Entry 0 is the oldest, and the queue shifts down on a write to the RAM.
  addr_t [QUEUE_DEPTH-1:0] queue_addr_q;
  word_t [QUEUE_DEPTH-1:0] queue_data_q;
  logic  [    COUNT_W-1:0] count_q;
  logic                    pop;
  logic  [    COUNT_W-1:0] count_after_pop;

  assign pop = (count_q != '0) && !rd_i && !sweep_i;
  assign count_after_pop = count_q - COUNT_W'(pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_after_pop + COUNT_W'(upd_i);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
      if (upd_i && COUNT_W'(entry) == count_after_pop) begin
        queue_addr_q[entry] <= upd_addr_i;
        queue_data_q[entry] <= upd_data_i;
      end else if (pop && entry + 1 < QUEUE_DEPTH) begin
        queue_addr_q[entry] <= queue_addr_q[(entry+1)%QUEUE_DEPTH];
        queue_data_q[entry] <= queue_data_q[(entry+1)%QUEUE_DEPTH];
      end
    end
  end

  assign count_o = count_q;

  // LAST WRITTEN SET
  // The word written last stays in the forwarding compare. It equals the RAM
  // word of its set until that set is written again, so it never expires.
  logic  written_valid_q;
  addr_t written_addr_q;
  word_t written_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_valid_q <= 1'b0;
    end else if (pop) begin
      written_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop) begin
      written_addr_q <= queue_addr_q[0];
      written_data_q <= queue_data_q[0];
    end
  end

  // RAM
  logic  ram_en;
  logic  ram_wr;
  addr_t ram_addr;
  word_t ram_wr_data;

  always_comb begin
    ram_en = rd_i || sweep_i || pop;
    ram_wr = !rd_i;
    ram_addr = queue_addr_q[0];
    ram_wr_data = queue_data_q[0];
    if (rd_i) begin
      ram_addr = rd_addr_i;
    end else if (sweep_i) begin
      ram_addr = sweep_addr_i;
      ram_wr_data = '0;
    end
  end

  amu_ram_1rw #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .en_i     (ram_en),
      .wr_i     (ram_wr),
      .addr_i   (ram_addr),
      .wr_data_i(ram_wr_data),
      .rd_data_o(rd_data_o)
  );

  // FORWARDING
  // The newest queued update of the set wins, then the last written one.
  always_comb begin
    fwd_hit_o  = written_valid_q && (written_addr_q == fwd_addr_i);
    fwd_data_o = written_data_q;
    for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
      if (COUNT_W'(entry) < count_q && queue_addr_q[entry] == fwd_addr_i) begin
        fwd_hit_o  = 1'b1;
        fwd_data_o = queue_data_q[entry];
      end
    end
  end

  // ASSERTIONS
  `AMU_ASSERT(QueueNoOverflow, upd_i |-> (count_after_pop < COUNT_W'(QUEUE_DEPTH)))
  `AMU_ASSERT(QueueBound, count_q <= COUNT_W'(QUEUE_DEPTH))
  `AMU_ASSERT(SweepAlone, sweep_i |-> !rd_i && !upd_i && (count_q == '0))
  `AMU_ASSERT_KNOWN(ControlKnown, {rd_i, upd_i, sweep_i})
  `AMU_COVER(QueueFull, count_q == COUNT_W'(QUEUE_DEPTH))

endmodule
