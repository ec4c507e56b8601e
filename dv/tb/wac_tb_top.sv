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
  // R-Z TO FIT MARGIN
  // ==========================================================================
  // Cycles from the last r-z output of an event to its fit start, negative
  // when an r-z output comes after it. The record of a sequence number is
  // cleared when its event starts seeding, and nothing is taken before the
  // first reset because the DUT state is random until then.
  longint monitor_cycle;
  bit     seen_reset;
  longint rz_last[256];
  longint fit_cycle[256];
  bit     fit_seen[256];

  initial begin
    tb_if.rz_fit_margin = 1 << 30;
    tb_if.rz_fit_events = 0;
  end

  always @(negedge clk) begin
    int seq;
    monitor_cycle++;
    if (u_dut.rst_n !== 1'b1) begin
      seen_reset = 1'b1;
      foreach (rz_last[i]) begin
        rz_last[i]  = -1;
        fit_seen[i] = 1'b0;
      end
    end else if (seen_reset) begin
      if (u_dut.seed_start.valid) begin
        seq = int'(u_dut.seed_start.desc.seq);
        rz_last[seq]  = -1;
        fit_seen[seq] = 1'b0;
      end
      if (u_dut.rz_valid) begin
        seq = int'(u_dut.rz_cand.seq);
        if (fit_seen[seq] && fit_cycle[seq] - monitor_cycle < tb_if.rz_fit_margin)
          tb_if.rz_fit_margin = int'(fit_cycle[seq] - monitor_cycle);
        rz_last[seq] = monitor_cycle;
      end
      if (u_dut.fit_start.valid) begin
        seq = int'(u_dut.fit_start.desc.seq);
        fit_seen[seq]  = 1'b1;
        fit_cycle[seq] = monitor_cycle;
        if (rz_last[seq] >= 0) begin
          tb_if.rz_fit_events++;
          if (monitor_cycle - rz_last[seq] < tb_if.rz_fit_margin)
            tb_if.rz_fit_margin = int'(monitor_cycle - rz_last[seq]);
        end
      end
    end
  end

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
