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

  // The gate-level build has no internal nets by these names, so it leaves
  // out the monitor, the cover probes and the counter preload below.
`ifndef WAC_GATE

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
  // COVER PROBES
  // ==========================================================================
  // Packages cannot reach into the DUT, so the cover tests read these
  // conditions through the interface. They are zero in reset, like the
  // cover points themselves.
  logic [15:0] cover_probe;

  always_comb begin
    cover_probe = '0;
    cover_probe[WatchForcedInNewEvent] = u_dut.u_ingest.u_framer.forced_first != '0;
    cover_probe[WatchUnacceptedJoin] = u_dut.u_ingest.u_framer.enable_i &&
        (u_dut.u_ingest.u_framer.absorbed != '0);
    cover_probe[WatchSecondOpened] = u_dut.u_ingest.u_framer.second_found;
    cover_probe[WatchReopened] = u_dut.u_ingest.u_framer.reopen;
    cover_probe[WatchSpillSeen] = u_dut.gen_edge_former[SpillLink].u_edge_former.spill_full &&
        u_dut.gen_edge_former[SpillLink].u_edge_former.beat_count != 0;
    cover_probe[WatchLeftQueueFull] = u_dut.u_hit_store.gen_layer[QueueLayer].u_layer.left_full != '0;
    cover_probe[WatchHeaderAfterLast] = u_dut.u_out_sched.header_load && u_dut.u_out_sched.out_done;
    cover_probe[WatchThreeNewSeqs] = $countones(u_dut.u_out_sched.req_leader) >= 3;
    cover_probe[WatchEventHeld] = u_dut.u_select.table_end_q && !u_dut.u_select.read_free;
    cover_probe[WatchHandoverAtSummary] = u_dut.u_select.handover && u_dut.summary.valid;
    cover_probe[WatchCounterSaturates] = u_dut.u_config.count_q[wac_pkg::CntLost] == '1;
    cover_probe[WatchForcedWhileDisabled] = !u_dut.u_ingest.u_framer.enable_i &&
        ((u_dut.u_ingest.u_framer.flag_valid_o & u_dut.u_ingest.u_framer.no_tlast) != '0);
    cover_probe[WatchPushedTagOpens] = (u_dut.u_ingest.u_framer.pushed &
        (u_dut.u_ingest.u_framer.in_first | u_dut.u_ingest.u_framer.in_second |
         u_dut.u_ingest.u_framer.in_reopen)) != '0;
    cover_probe[ProbeSummary] = u_dut.summary.valid;
    cover_probe[ProbeSeedFlag] = u_dut.seed_flag.valid;
    cover_probe[ProbeStoreFlag] = u_dut.store_flag.valid;
    if (u_dut.rst_n !== 1'b1) cover_probe = '0;
  end

  assign tb_if.cover_probe = cover_probe;

  // ==========================================================================
  // STORE VIEW
  // ==========================================================================
  assign tb_if.ef_out   = u_dut.ef_out;
  assign tb_if.disk_run = u_dut.disk_run;
  assign tb_if.sure     = u_dut.sure;

  // The lost-event counter is preloaded near saturation, so that a test
  // reaches it in a few events.
  always @(posedge clk) begin
    if (tb_if.lost_preload === 1'b1)
      u_dut.u_config.count_q[wac_pkg::CntLost] <= tb_if.lost_preload_value;
  end

`else
  assign tb_if.cover_probe = '0;
  assign tb_if.ef_out      = '0;
  assign tb_if.disk_run    = '0;
  assign tb_if.sure        = '0;
`endif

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
