`timescale 1ns / 100fs

module wac_gate_reset_tb;

  localparam realtime HalfPeriod = 0.9375ns;
  localparam int ResetCycles = 4;
  localparam int CheckCycles = 16;
  localparam int ApbTimeout = 8;
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [31:0] IdValue = 32'h5741_0100;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  bit   failed = 1'b0;

  always #(HalfPeriod) clk = ~clk;

  always @(posedge clk) if (rst_n) cycle <= cycle + 1;

  // IDLE INPUTS
  logic [  7:0] link_tvalid = '0;
  logic [511:0] link_tdata = '0;
  logic [  7:0] link_tlast = '0;
  logic         out_tready = 1'b1;
  logic         psel = 1'b0;
  logic         penable = 1'b0;
  logic         pwrite = 1'b0;
  logic [ 11:0] paddr = '0;
  logic [ 31:0] pwdata = '0;
  logic [  3:0] pstrb = '0;
  logic [  2:0] pprot = '0;

  wire  [  7:0] link_tready;
  wire          out_tvalid;
  wire  [127:0] out_tdata;
  wire          out_tlast;
  wire  [ 31:0] prdata;
  wire          pready;
  wire          pslverr;

  // ==========================================================================
  // DUT
  // ==========================================================================
  // The netlist of the full design is the normal DUT. A netlist of
  // wac_config or wac_out_sched alone can be checked before the full one
  // exists, and then only the outputs that the unit has are checked.
`ifdef WAC_GATE_CONFIG
  localparam bit HasLinks = 1'b0, HasOutput = 1'b0, HasApb = 1'b1;

  wac_config u_dut (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .psel_i       (psel),
    .penable_i    (penable),
    .pwrite_i     (pwrite),
    .paddr_i      (paddr),
    .pwdata_i     (pwdata),
    .pstrb_i      (pstrb),
    .pprot_i      (pprot),
    .prdata_o     (prdata),
    .pready_o     (pready),
    .pslverr_o    (pslverr),
    .enable_o     (),
    .active_bank_o(),
    .armed_i      (1'b0),
    .bank_busy_i  ('0),
    .in_flight_i  ('0),
    .params_o     (),
    .geom_o       (),
    .rphi_o       (),
    .seedc_o      (),
    .rz_o         (),
    .aux_o        (),
    .nbr_o        (),
    .fitc_req_i   ('0),
    .fitc_data_o  (),
    .cnt_inc_i    ('0)
  );
`elsif WAC_GATE_OUT_SCHED
  localparam bit HasLinks = 1'b0, HasOutput = 1'b1, HasApb = 1'b0;

  wac_out_sched u_dut (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .track_valid_i(1'b0),
    .track_i      ('0),
    .track_ready_o(),
    .summary_i    ('0),
    .flag_i       ('0),
    .release_i    ('0),
    .out_tvalid_o (out_tvalid),
    .out_tready_i (out_tready),
    .out_tdata_o  (out_tdata),
    .out_tlast_o  (out_tlast),
    .cnt_inc_o    ()
  );
`else
  localparam bit HasLinks = 1'b1, HasOutput = 1'b1, HasApb = 1'b1;

  wac_top u_dut (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .link_tvalid_i(link_tvalid),
    .link_tready_o(link_tready),
    .link_tdata_i (link_tdata),
    .link_tlast_i (link_tlast),
    .out_tvalid_o (out_tvalid),
    .out_tready_i (out_tready),
    .out_tdata_o  (out_tdata),
    .out_tlast_o  (out_tlast),
    .psel_i       (psel),
    .penable_i    (penable),
    .pwrite_i     (pwrite),
    .paddr_i      (paddr),
    .pwdata_i     (pwdata),
    .pstrb_i      (pstrb),
    .pprot_i      (pprot),
    .prdata_o     (prdata),
    .pready_o     (pready),
    .pslverr_o    (pslverr)
  );
`endif

  // ==========================================================================
  // CONTROL OUTPUT CHECK
  // ==========================================================================
  task automatic fail(input string reason);
    if (!failed) $display("FAIL gate_reset_x: %s", reason);
    failed = 1'b1;
  endtask

  task automatic check_known(input string when);
    if (HasLinks && $isunknown(link_tready))
      fail($sformatf("link_tready_o is %b %s", link_tready, when));
    if (HasOutput && $isunknown(out_tvalid))
      fail($sformatf("out_tvalid_o is %b %s", out_tvalid, when));
    if (HasOutput && $isunknown(out_tlast))
      fail($sformatf("out_tlast_o is %b %s", out_tlast, when));
    if (HasApb && $isunknown(pready)) fail($sformatf("pready_o is %b %s", pready, when));
    if (HasApb && $isunknown(pslverr)) fail($sformatf("pslverr_o is %b %s", pslverr, when));
  endtask

  // Outputs are sampled 0.1 ns before each clock edge, when the cells have
  // settled, so that no check races the flops of the same time step.
  localparam realtime Settle = HalfPeriod - 0.1ns;

  bit checking = 1'b0;

  always @(clk) begin
    if (checking && !failed) begin
      #(Settle);
      check_known($sformatf("at the %s edge of cycle %0d after rst_ni rose",
                            clk ? "falling" : "rising", clk ? cycle : cycle + 1));
    end
  end

  // ==========================================================================
  // RESET, IDLE AND ID READ
  // ==========================================================================
  initial begin
    int waited;

    repeat (ResetCycles) @(negedge clk);
    rst_n = 1'b1;
    checking = 1'b1;
    repeat (CheckCycles) @(negedge clk);

    if (HasApb) begin
      psel  = 1'b1;
      paddr = RegId;
      @(negedge clk);
      penable = 1'b1;
      waited  = 0;
      #(Settle);
      while (pready !== 1'b1 && waited < ApbTimeout) begin
        waited++;
        #(2 * HalfPeriod);
      end
      if (pready !== 1'b1) fail($sformatf("no PREADY in %0d cycles of the ID read", ApbTimeout));
      else if (pslverr !== 1'b0) fail($sformatf("ID read with PSLVERR %b", pslverr));
      else if (prdata !== IdValue) fail($sformatf("ID reads %h, expected %h", prdata, IdValue));
      @(negedge clk);
      psel    = 1'b0;
      penable = 1'b0;
    end
    repeat (2) @(negedge clk);

    if (!failed) $display("PASS gate_reset_x");
    $finish;
  end

endmodule
