`timescale 1ns / 100fs

// Known-value check of one control output
`define WAC_GATE_KNOWN(signal) \
  if ($isunknown(signal)) fail($sformatf("%s is %b %s", `"signal`", signal, when));

module wac_gate_reset_tb
  import wac_pkg::*;
;

  localparam realtime HalfPeriod = 0.9375ns;
  localparam int ResetCycles = 4;
  localparam int CheckCycles = 16;
  localparam int ApbTimeout = 8;
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [31:0] IdValue = 32'h5741_0108;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  bit   failed = 1'b0;

  always #(HalfPeriod) clk = ~clk;

  always @(posedge clk) if (rst_n) cycle <= cycle + 1;

  // APB MASTER
  logic        psel = 1'b0;
  logic        penable = 1'b0;
  logic [11:0] paddr = '0;
  wire  [31:0] prdata_o;
  wire         pready_o;
  wire         pslverr_o;

  // ==========================================================================
  // DUT
  // ==========================================================================
  // The netlist of the full design is the normal DUT. A unit's netlist is
  // checked alone, with its inputs idle, on the control outputs it has.
`ifdef WAC_GATE_CONFIG
  localparam bit HasApb = 1'b1;

  wire                    enable_o;
  wire                    active_bank_o;
  wire [NumDiskLinks-1:0] link_en_o;

  wac_config u_dut (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .psel_i       (psel),
    .penable_i    (penable),
    .pwrite_i     (1'b0),
    .paddr_i      (paddr),
    .pwdata_i     ('0),
    .pstrb_i      ('0),
    .pprot_i      ('0),
    .prdata_o     (prdata_o),
    .pready_o     (pready_o),
    .pslverr_o    (pslverr_o),
    .enable_o     (enable_o),
    .active_bank_o(active_bank_o),
    .link_en_o    (link_en_o),
    .armed_i      (1'b0),
    .bank_busy_i  ('0),
    .in_flight_i  ('0),
    .params_o     (),
    .disk_z_o     (),
    .geom_o       (),
    .disk_geom_o  (),
    .rphi_o       (),
    .seedc_o      (),
    .rz_o         (),
    .aux_o        (),
    .nbr_o        (),
    .disk_nbr_o   (),
    .fitc_req_i   ('0),
    .fitc_data_o  (),
    .cnt_inc_i    ('0)
  );

  task automatic check_outputs(input string when);
    `WAC_GATE_KNOWN(pready_o)
    `WAC_GATE_KNOWN(pslverr_o)
    `WAC_GATE_KNOWN(enable_o)
    `WAC_GATE_KNOWN(active_bank_o)
    `WAC_GATE_KNOWN(link_en_o)
  endtask

`elsif WAC_GATE_INGEST
  localparam bit HasApb = 1'b0;

  wire         [NumLinks-1:0] link_tready_o;
  wire                        armed_o;
  wire      [NumBanksCfg-1:0] bank_busy_o;
  wire         [         3:0] in_flight_o;
  wire         [NumLinks-1:0] word_valid_o;
  wire         [NumLinks-1:0] word_end_o;
  buf_strobe_t                evt_open_o;
  buf_strobe_t                index_o;
  wire     [NumDiskLinks-1:0] open_link_en_o;
  evt_strobe_t                seed_start_o;
  evt_strobe_t                fit_start_o;
  evt_strobe_t                release_o;
  cnt_inc_t                   cnt_inc_o;

  wac_ingest u_dut (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .link_tvalid_i ('0),
    .link_tready_o (link_tready_o),
    .link_tdata_i  ('0),
    .link_tlast_i  ('0),
    .enable_i      (1'b0),
    .active_bank_i (1'b0),
    .link_en_i     ('0),
    .params_i      ('0),
    .armed_o       (armed_o),
    .bank_busy_o   (bank_busy_o),
    .in_flight_o   (in_flight_o),
    .word_valid_o  (word_valid_o),
    .word_o        (),
    .word_end_o    (word_end_o),
    .word_end_seq_o(),
    .word_end_buf_o(),
    .word_seq_o    (),
    .word_buf_o    (),
    .word_bank_o   (),
    .evt_open_o    (evt_open_o),
    .open_link_en_o(open_link_en_o),
    .index_o       (index_o),
    .seed_start_o  (seed_start_o),
    .fit_start_o   (fit_start_o),
    .release_o     (release_o),
    .cnt_inc_o     (cnt_inc_o)
  );

  task automatic check_outputs(input string when);
    `WAC_GATE_KNOWN(link_tready_o)
    `WAC_GATE_KNOWN(armed_o)
    `WAC_GATE_KNOWN(bank_busy_o)
    `WAC_GATE_KNOWN(in_flight_o)
    `WAC_GATE_KNOWN(word_valid_o)
    `WAC_GATE_KNOWN(word_end_o)
    `WAC_GATE_KNOWN(evt_open_o.valid)
    `WAC_GATE_KNOWN(open_link_en_o)
    `WAC_GATE_KNOWN(index_o.valid)
    `WAC_GATE_KNOWN(seed_start_o.valid)
    `WAC_GATE_KNOWN(fit_start_o.valid)
    `WAC_GATE_KNOWN(release_o.valid)
    `WAC_GATE_KNOWN(cnt_inc_o)
  endtask

`elsif WAC_GATE_EDGE_FORMER
  localparam bit HasApb = 1'b0;

  ef_out_t home_hit_o;
  ef_out_t left_hit_o;
  ef_out_t right_hit_o;
  ef_out_t disk_home_hit_o;
  ef_out_t disk_left_hit_o;
  ef_out_t disk_right_hit_o;

`define WAC_GATE_SIDE(side, source, disk) \
  wac_edge_former #( \
    .Source(source), \
    .Disk  (disk) \
  ) u_``side ( \
    .clk_i         (clk), \
    .rst_ni        (rst_n), \
    .word_valid_i  (1'b0), \
    .word_i        ('0), \
    .word_end_i    (1'b0), \
    .word_end_seq_i('0), \
    .word_end_buf_i('0), \
    .word_seq_i    ('0), \
    .word_buf_i    ('0), \
    .word_bank_i   (1'b0), \
    .geom_i        ('0), \
    .params_i      ('0), \
    .hit_o         (side``_hit_o) \
  );

  `WAC_GATE_SIDE(home, SrcHome, 1'b0)
  `WAC_GATE_SIDE(left, SrcLeft, 1'b0)
  `WAC_GATE_SIDE(right, SrcRight, 1'b0)
  `WAC_GATE_SIDE(disk_home, SrcHome, 1'b1)
  `WAC_GATE_SIDE(disk_left, SrcLeft, 1'b1)
  `WAC_GATE_SIDE(disk_right, SrcRight, 1'b1)

  task automatic check_outputs(input string when);
    `WAC_GATE_KNOWN(home_hit_o.valid)
    `WAC_GATE_KNOWN(home_hit_o.last)
    `WAC_GATE_KNOWN(left_hit_o.valid)
    `WAC_GATE_KNOWN(left_hit_o.last)
    `WAC_GATE_KNOWN(right_hit_o.valid)
    `WAC_GATE_KNOWN(right_hit_o.last)
    `WAC_GATE_KNOWN(disk_home_hit_o.valid)
    `WAC_GATE_KNOWN(disk_home_hit_o.last)
    `WAC_GATE_KNOWN(disk_left_hit_o.valid)
    `WAC_GATE_KNOWN(disk_left_hit_o.last)
    `WAC_GATE_KNOWN(disk_right_hit_o.valid)
    `WAC_GATE_KNOWN(disk_right_hit_o.last)
  endtask

`elsif WAC_GATE_SEED_GEN
  localparam bit HasApb = 1'b0;

  range_req_t   [ NumRanges-1:0] range_req_o;
  quad_req_t    [NumSgQuads-1:0] quad_req_o;
  wire          [           1:0] seed_valid_o;
  flag_report_t                  flag_o;
  cnt_inc_t                      cnt_inc_o;
  logic         [ NumRanges-1:0] range_valid;
  logic         [NumSgQuads-1:0] quad_valid;

  wac_seed_gen u_dut (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .seed_start_i('0),
    .params_i    ('0),
    .seedc_i     ('0),
    .rz_i        ('0),
    .run_i       ('0),
    .home_lead_i ('0),
    .range_req_o (range_req_o),
    .range_rsp_i ('0),
    .quad_req_o  (quad_req_o),
    .quad_rsp_i  ('0),
    .seed_valid_o(seed_valid_o),
    .seed_o      (),
    .flag_o      (flag_o),
    .cnt_inc_o   (cnt_inc_o)
  );

  always_comb begin
    for (int i = 0; i < NumRanges; i++) range_valid[i] = range_req_o[i].valid;
    for (int i = 0; i < NumSgQuads; i++) quad_valid[i] = quad_req_o[i].valid;
  end

  task automatic check_outputs(input string when);
    `WAC_GATE_KNOWN(range_valid)
    `WAC_GATE_KNOWN(quad_valid)
    `WAC_GATE_KNOWN(seed_valid_o)
    `WAC_GATE_KNOWN(flag_o.valid)
    `WAC_GATE_KNOWN(cnt_inc_o)
  endtask

`elsif WAC_GATE_RZ
  localparam bit HasApb = 1'b0;

  wire          cand_ready_o;
  wire          out_valid_o;
  flag_report_t flag_o;
  cnt_inc_t     cnt_inc_o;

  wac_rz u_dut (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .cand_valid_i(1'b0),
    .cand_i      ('0),
    .cand_ready_o(cand_ready_o),
    .params_i    ('0),
    .rz_i        ('0),
    .out_valid_o (out_valid_o),
    .out_o       (),
    .flag_o      (flag_o),
    .cnt_inc_o   (cnt_inc_o)
  );

  task automatic check_outputs(input string when);
    `WAC_GATE_KNOWN(cand_ready_o)
    `WAC_GATE_KNOWN(out_valid_o)
    `WAC_GATE_KNOWN(flag_o.valid)
    `WAC_GATE_KNOWN(cnt_inc_o)
  endtask

`elsif WAC_GATE_DEDUPE
  localparam bit HasApb = 1'b0;

  wire          [NumBufs-1:0][MaxTracks-1:0] kept_o;
  flag_report_t                              flag_o;
  cnt_inc_t                                  cnt_inc_o;

  wac_dedupe u_dut (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .in_valid_i (1'b0),
    .in_i       ('0),
    .params_i   ('0),
    .kept_o     (kept_o),
    .fit_start_i('0),
    .clear_i    ('0),
    .req_i      ('0),
    .payload_o  (),
    .flag_o     (flag_o),
    .cnt_inc_o  (cnt_inc_o)
  );

  task automatic check_outputs(input string when);
    `WAC_GATE_KNOWN(kept_o)
    `WAC_GATE_KNOWN(flag_o.valid)
    `WAC_GATE_KNOWN(cnt_inc_o)
  endtask

`elsif WAC_GATE_FIT
  localparam bit HasApb = 1'b0;

  buf_strobe_t clear_o;
  kept_req_t   req_o;
  fitc_req_t   fitc_req_o;
  wire         out_valid_o;
  cnt_inc_t    cnt_inc_o;

  wac_fit u_dut (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .fit_start_i('0),
    .kept_i     ('0),
    .clear_o    (clear_o),
    .req_o      (req_o),
    .payload_i  ('0),
    .fitc_req_o (fitc_req_o),
    .fitc_data_i('0),
    .rphi_i     ('0),
    .rz_i       ('0),
    .aux_i      ('0),
    .out_valid_o(out_valid_o),
    .out_o      (),
    .cnt_inc_o  (cnt_inc_o)
  );

  task automatic check_outputs(input string when);
    `WAC_GATE_KNOWN(clear_o.valid)
    `WAC_GATE_KNOWN(req_o.valid)
    `WAC_GATE_KNOWN(fitc_req_o.valid)
    `WAC_GATE_KNOWN(out_valid_o)
    `WAC_GATE_KNOWN(cnt_inc_o)
  endtask

`elsif WAC_GATE_SELECT
  localparam bit HasApb = 1'b0;

  wire          track_valid_o;
  sel_summary_t summary_o;
  flag_report_t flag_o;
  cnt_inc_t     cnt_inc_o;

  wac_select u_dut (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .in_valid_i   (1'b0),
    .in_i         ('0),
    .params_i     ('0),
    .track_valid_o(track_valid_o),
    .track_o      (),
    .track_ready_i(1'b1),
    .summary_o    (summary_o),
    .flag_o       (flag_o),
    .cnt_inc_o    (cnt_inc_o)
  );

  task automatic check_outputs(input string when);
    `WAC_GATE_KNOWN(track_valid_o)
    `WAC_GATE_KNOWN(summary_o)
    `WAC_GATE_KNOWN(flag_o.valid)
    `WAC_GATE_KNOWN(cnt_inc_o)
  endtask

`elsif WAC_GATE_OUT_SCHED
  localparam bit HasApb = 1'b0;

  wire      track_ready_o;
  wire      out_tvalid_o;
  wire      out_tlast_o;
  cnt_inc_t cnt_inc_o;

  wac_out_sched u_dut (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .track_valid_i(1'b0),
    .track_i      ('0),
    .track_ready_o(track_ready_o),
    .summary_i    ('0),
    .flag_i       ('0),
    .release_i    ('0),
    .out_tvalid_o (out_tvalid_o),
    .out_tready_i (1'b1),
    .out_tdata_o  (),
    .out_tlast_o  (out_tlast_o),
    .cnt_inc_o    (cnt_inc_o)
  );

  task automatic check_outputs(input string when);
    `WAC_GATE_KNOWN(track_ready_o)
    `WAC_GATE_KNOWN(out_tvalid_o)
    `WAC_GATE_KNOWN(out_tlast_o)
    `WAC_GATE_KNOWN(cnt_inc_o)
  endtask

`elsif WAC_GATE_HIT_STORE
  localparam bit HasApb = 1'b0;

  wire  [NumLayers-1:0][NumBanks-1:0]              wr_en_o;
  run_t [NumLayers-1:0][ NumBufs-1:0]              run_o;
  run_t [NumLayers-1:0][ NumBufs-1:0][NumEnds-1:0] disk_run_o;
  wire  [NumLayers-1:0][ NumBufs-1:0]              ready_o;
  wire  [NumLayers-1:0][         5:0]              drop_o;
  wire  [RoadReads-1:0]                            road_barrel_valid_o;
  wire  [RoadReads-1:0]                            road_disk_valid_o;
  wire  [QuadReads-1:0]                            quad_barrel_valid_o;
  wire  [QuadReads-1:0]                            quad_disk_valid_o;

  // Icarus cannot index the multi-dimensional packed arrays of wac_hit_store
  // with loop variables, so its sub-modules are checked without it.
  for (genvar layer = 0; layer < NumLayers; layer++) begin : gen_layer
    wac_hit_layer #(
      .Layer(layer_t'(layer))
    ) u_layer (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .home_i      ('0),
      .left_i      ('0),
      .right_i     ('0),
      .disk_home_i ('0),
      .disk_left_i ('0),
      .disk_right_i('0),
      .disk_en_i   ('0),
      .open_i      ('0),
      .index_i     ('0),
      .wr_en_o     (wr_en_o[layer]),
      .wr_addr_o   (),
      .wr_data_o   (),
      .wr_last_o   (),
      .run_o       (run_o[layer]),
      .disk_run_o  (disk_run_o[layer]),
      .idx_o       (),
      .ready_o     (ready_o[layer]),
      .drop_o      (drop_o[layer]),
      .drop_seq_o  (),
      .drop_buf_o  ()
    );
  end

  // One copy of each parameter set of the store
`define WAC_GATE_COPY(name, reads, depth, disk) \
  wac_hit_copy #( \
    .NumReads(reads), \
    .BufDepth(depth), \
    .DiskRuns(disk) \
  ) u_``name``_copy ( \
    .clk_i      (clk), \
    .rst_ni     (rst_n), \
    .wr_en_i    ('0), \
    .wr_addr_i  ('0), \
    .wr_data_i  ('0), \
    .wr_last_i  ('0), \
    .rd_valid_i (1'b0), \
    .rd_buf_i   ('0), \
    .rd_mirror_i(1'b0), \
    .rd_addr_i  ('0), \
    .rd_stop_i  ('0), \
    .valid_o    (name``_valid_o), \
    .base_o     (), \
    .hits_o     () \
  );

  `WAC_GATE_COPY(road_barrel, RoadReads, BankDepth, 1'b0)
  `WAC_GATE_COPY(road_disk, RoadReads, BankDepthDisk, 1'b1)
  `WAC_GATE_COPY(quad_barrel, QuadReads, BankDepth, 1'b0)
  `WAC_GATE_COPY(quad_disk, QuadReads, BankDepthDisk, 1'b1)

  task automatic check_outputs(input string when);
    `WAC_GATE_KNOWN(wr_en_o)
    `WAC_GATE_KNOWN(run_o)
    `WAC_GATE_KNOWN(disk_run_o)
    `WAC_GATE_KNOWN(ready_o)
    `WAC_GATE_KNOWN(drop_o)
    `WAC_GATE_KNOWN(road_barrel_valid_o)
    `WAC_GATE_KNOWN(road_disk_valid_o)
    `WAC_GATE_KNOWN(quad_barrel_valid_o)
    `WAC_GATE_KNOWN(quad_disk_valid_o)
  endtask

`elsif WAC_GATE_RPHI_ENTRY
  localparam bit HasApb = 1'b0;

  // seed_valid_i is X while rst_ni is low, as for the stages.
  wire valid_o;
  wire hyp_valid_o;
  wire seed_valid_i = rst_n ? 1'b0 : 1'bx;

  wac_rphi_entry u_entry (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .seed_valid_i(seed_valid_i),
    .seed_i      ('0),
    .params_i    ('0),
    .rphi_i      ('0),
    .rz_i        ('0),
    .run_i       ('0),
    .sure_i      ('0),
    .limit_i     ('0),
    .road_req_o  (),
    .road_rsp_i  ('0),
    .valid_o     (valid_o),
    .info_o      (),
    .hyp_valid_o (hyp_valid_o),
    .hyp_o       (),
    .road_o      ()
  );

  task automatic check_outputs(input string when);
    `WAC_GATE_KNOWN(valid_o)
    `WAC_GATE_KNOWN(hyp_valid_o)
  endtask

`elsif WAC_GATE_RPHI
  localparam bit HasApb = 1'b0;

  // Icarus cannot read the r-phi RTL, for the |-> ##PipeLatency assertions of
  // wac_rphi and the loop-variable indices into constants in wac_rphi_pkg.sv.
  // The six stage netlists are therefore instantiated alone, under the names
  // that run_gate.sh gives them.
  wire [NumLayers-1:0][1:0] hyp_valid_o;

  // Idle inputs flush the valid bits of a stage within three cycles, before
  // rst_ni rises. hyp_valid_i is X while rst_ni is low, so that the check
  // still fails when the valid flops do not reset.
  wire [1:0] hyp_valid_i = rst_n ? '0 : 'x;

`define WAC_GATE_STAGE(layer) \
  wac_rphi_stage_Layer_``layer``_NumHyp_2 u_stage_``layer ( \
    .clk_i      (clk), \
    .rst_ni     (rst_n), \
    .rows_i     ('0), \
    .info_i     ('0), \
    .road_i     ('0), \
    .hyp_valid_i(hyp_valid_i), \
    .hyp_i      ('0), \
    .drops_i    ('0), \
    .hyp_valid_o(hyp_valid_o[layer]), \
    .hyp_o      (), \
    .drops_o    () \
  );

  `WAC_GATE_STAGE(0)
  `WAC_GATE_STAGE(1)
  `WAC_GATE_STAGE(2)
  `WAC_GATE_STAGE(3)
  `WAC_GATE_STAGE(4)
  `WAC_GATE_STAGE(5)

  task automatic check_outputs(input string when);
    `WAC_GATE_KNOWN(hyp_valid_o)
  endtask

`else
  localparam bit HasApb = 1'b1;

  wire [7:0] link_tready_o;
  wire       out_tvalid_o;
  wire       out_tlast_o;

  wac_top u_dut (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .link_tvalid_i('0),
    .link_tready_o(link_tready_o),
    .link_tdata_i ('0),
    .link_tlast_i ('0),
    .out_tvalid_o (out_tvalid_o),
    .out_tready_i (1'b1),
    .out_tdata_o  (),
    .out_tlast_o  (out_tlast_o),
    .psel_i       (psel),
    .penable_i    (penable),
    .pwrite_i     (1'b0),
    .paddr_i      (paddr),
    .pwdata_i     ('0),
    .pstrb_i      ('0),
    .pprot_i      ('0),
    .prdata_o     (prdata_o),
    .pready_o     (pready_o),
    .pslverr_o    (pslverr_o)
  );

  task automatic check_outputs(input string when);
    `WAC_GATE_KNOWN(link_tready_o)
    `WAC_GATE_KNOWN(out_tvalid_o)
    `WAC_GATE_KNOWN(out_tlast_o)
    `WAC_GATE_KNOWN(pready_o)
    `WAC_GATE_KNOWN(pslverr_o)
  endtask
`endif

  // ==========================================================================
  // CONTROL OUTPUT CHECK
  // ==========================================================================
  task automatic fail(input string reason);
    if (!failed) $display("FAIL gate_reset_x: %s", reason);
    failed = 1'b1;
  endtask

  // Outputs are sampled 0.1 ns before each clock edge, when the cells have
  // settled, so that no check races the flops of the same time step.
  localparam realtime Settle = HalfPeriod - 0.1ns;

  bit checking = 1'b0;

  always @(clk) begin
    if (checking && !failed) begin
      #(Settle);
      check_outputs($sformatf("at the %s edge of cycle %0d after rst_ni rose",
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
      while (pready_o !== 1'b1 && waited < ApbTimeout) begin
        waited++;
        #(2 * HalfPeriod);
      end
      if (pready_o !== 1'b1) fail($sformatf("no PREADY in %0d cycles of the ID read", ApbTimeout));
      else if (pslverr_o !== 1'b0) fail($sformatf("ID read with PSLVERR %b", pslverr_o));
      else if (prdata_o !== IdValue) fail($sformatf("ID reads %h, expected %h", prdata_o, IdValue));
      @(negedge clk);
      psel    = 1'b0;
      penable = 1'b0;
    end
    repeat (2) @(negedge clk);

    if (!failed) $display("PASS gate_reset_x");
    $finish;
  end

endmodule
