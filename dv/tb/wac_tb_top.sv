`timescale 1ns / 100fs

module wac_tb_top;
  import wac_tb_tests_pkg::*;

  localparam realtime HalfPeriod = 0.9375ns;

  logic clk = 1'b0;

  always #(HalfPeriod) clk = ~clk;

  wac_tb_if tb_if (.clk(clk));

  // ==========================================================================
  // DUT
  // ==========================================================================
  wac_top u_dut (
    .clk_i        (clk),
    .rst_ni       (tb_if.rst_ni),
    .link_tvalid_i(tb_if.link_tvalid),
    .link_tready_o(tb_if.link_tready),
    .link_tdata_i (tb_if.link_tdata),
    .link_tlast_i (tb_if.link_tlast),
    .out_tvalid_o (tb_if.out_tvalid),
    .out_tready_i (tb_if.out_tready),
    .out_tdata_o  (tb_if.out_tdata),
    .out_tlast_o  (tb_if.out_tlast),
    .psel_i       (tb_if.psel),
    .penable_i    (tb_if.penable),
    .pwrite_i     (tb_if.pwrite),
    .paddr_i      (tb_if.paddr),
    .pwdata_i     (tb_if.pwdata),
    .pstrb_i      (tb_if.pstrb),
    .pprot_i      (tb_if.pprot),
    .prdata_o     (tb_if.prdata),
    .pready_o     (tb_if.pready),
    .pslverr_o    (tb_if.pslverr)
  );

  // ==========================================================================
  // TEST
  // ==========================================================================
  initial begin
    wac_test test;
    string   name;
    int unsigned seed;

    if (!$value$plusargs("TEST=%s", name)) name = "smoke_single_track";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));

    test = wac_make_test(name, tb_if, seed);
    if (test == null) begin
      $display("FAIL %s: unknown test", name);
    end else begin
      test.run();
    end
    $finish;
  end

endmodule
