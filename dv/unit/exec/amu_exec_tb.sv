module amu_exec_tb
  import amu_pkg::*;
  import amu_exec_tb_pkg::*;
#(
    parameter int unsigned LINES = amu_pkg::LINES
);
  localparam int WATCHDOG_CYCLES = 200000;

  // CLOCK
  logic clk_i = 1'b0;

  always #5 clk_i = ~clk_i;

  // DUT
  amu_exec_tb_if tb_if (.clk_i(clk_i));

  logic                            ls_rd_en;
  slot_t                           ls_rd_slot;
  logic       [WORDS_PER_LINE-1:0] ls_rd_bank_en;
  line_data_t                      ls_rd_data;
  logic       [WORDS_PER_LINE-1:0] ls_wr_bank_en;

  amu_exec #(
      .FP_EN(1'b1),
      .LINES(LINES)
  ) u_exec (
      .clk_i          (clk_i),
      .rst_ni         (tb_if.rst_ni),
      .issue_i        (tb_if.issue),
      .payload_i      (tb_if.payload),
      .cpl_o          (tb_if.cpl),
      .line_evt_o     (tb_if.line_evt),
      .ls_rd_en_o     (ls_rd_en),
      .ls_rd_slot_o   (ls_rd_slot),
      .ls_rd_bank_en_o(ls_rd_bank_en),
      .ls_rd_data_i   (ls_rd_data),
      .ls_wr_en_o     (tb_if.ls_wr_en),
      .ls_wr_bank_en_o(ls_wr_bank_en),
      .ls_wr_slot_o   (tb_if.ls_wr_slot),
      .ls_wr_lane_en_o(tb_if.ls_wr_lane_en),
      .ls_wr_data_o   (tb_if.ls_wr_data),
      .fill_rd_idx_o  (tb_if.fill_rd_idx),
      .fill_rd_word_o (tb_if.fill_rd_word),
      .fill_rd_data_i (tb_if.fill_rd_data),
      .fill_line_idx_o(tb_if.fill_line_idx),
      .fill_line_i    (tb_if.fill_line),
      .fill_release_o (tb_if.fill_release),
      .victim_req_i   (tb_if.victim_req),
      .victim_gnt_o   (tb_if.victim_gnt),
      .victim_data_o  (tb_if.victim_data)
  );

  amu_line_store #(
      .LINES(LINES)
  ) u_line_store (
      .clk_i       (clk_i),
      .rst_ni      (tb_if.rst_ni),
      .rd_en_i     (ls_rd_en),
      .rd_slot_i   (ls_rd_slot),
      .rd_bank_en_i(ls_rd_bank_en),
      .rd_data_o   (ls_rd_data),
      .wr_en_i     (tb_if.ls_wr_en),
      .wr_bank_en_i(ls_wr_bank_en),
      .wr_slot_i   (tb_if.ls_wr_slot),
      .wr_lane_en_i(tb_if.ls_wr_lane_en),
      .wr_data_i   (tb_if.ls_wr_data)
  );

  // TEST
  amu_exec_env env;

  initial begin
    int seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    tb_if.rst_ni = 1'b0;
    env = new(tb_if, LINES);
    if (LINES < 16) env.fail("the testbench needs at least 16 lines");
    env.run(seed);
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk_i);
    env.fail($sformatf("watchdog expired after %0d cycles", WATCHDOG_CYCLES));
  end

  final begin
    if (env != null && !env.finished)
      $display("TEST FAILED exec_unit: simulation stopped in phase %s", env.phase_name);
  end

endmodule
