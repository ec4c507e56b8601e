// Track finder and fitter for one phi sector of a six-layer barrel tracker with endcap disks.
module wac_top
  import wac_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // cluster links: 0 to 5 home layers, 6 and 7 left and right neighbor,
    // 8 to 12 home disks, 13 and 14 left and right disk neighbor
    input  logic [NumLinks-1:0]            link_tvalid_i,
    output logic [NumLinks-1:0]            link_tready_o,
    input  logic [NumLinks-1:0][LinkW-1:0] link_tdata_i,
    input  logic [NumLinks-1:0]            link_tlast_i,

    // track output
    output logic            out_tvalid_o,
    input  logic            out_tready_i,
    output logic [OutW-1:0] out_tdata_o,
    output logic            out_tlast_o,

    // configuration
    input  logic                psel_i,
    input  logic                penable_i,
    input  logic                pwrite_i,
    input  logic [ApbAddrW-1:0] paddr_i,
    input  logic [        31:0] pwdata_i,
    input  logic [         3:0] pstrb_i,
    input  logic [         2:0] pprot_i,
    output logic [        31:0] prdata_o,
    output logic                pready_o,
    output logic                pslverr_o
);

  // ==========================================================================
  // RESET
  // ==========================================================================
  logic rst_n;

  wac_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // ==========================================================================
  // CONFIGURATION
  // ==========================================================================
  logic                                                       enable;
  logic                                                       active_bank;
  logic                                                       armed;
  logic      [NumBanksCfg-1:0]                                bank_busy;
  logic      [            3:0]                                in_flight;
  params_t   [NumBanksCfg-1:0]                                params;
  geom_t     [NumBanksCfg-1:0][NumLayers-1:0][NumModules-1:0] geom;
  const_t    [NumBanksCfg-1:0][NumLayers-1:0][   NumGrid-1:0] rphi_const;
  const_t    [NumBanksCfg-1:0][ NumPairs-1:0][   NumGrid-1:0] seed_const;
  const_t    [NumBanksCfg-1:0][NumLayers-1:0][   NumGrid-1:0] rz_const;
  fit_aux_t  [NumBanksCfg-1:0]                                fit_aux;
  phi_t      [NumBanksCfg-1:0][ NbrWords-1:0]                 nbr_origin;
  fitc_req_t                                                  fitc_req;
  logic      [    FitRamW-1:0]                                fitc_data;
  cnt_inc_t                                                   cnt_inc;
  cnt_inc_t                                                   ingest_cnt;
  cnt_inc_t                                                   store_cnt;
  cnt_inc_t                                                   seed_cnt;
  cnt_inc_t                                                   rphi_cnt;
  cnt_inc_t                                                   rz_cnt;
  cnt_inc_t                                                   dedupe_cnt;
  cnt_inc_t                                                   fit_cnt;
  cnt_inc_t                                                   select_cnt;
  cnt_inc_t                                                   out_cnt;

  // Counter increments are summed and registered here, so that no unit's
  // combinational path from an input port reaches the 32-bit counter adders.
  cnt_inc_t                                                   cnt_sum;

  always_comb begin
    for (int unsigned counter = 0; counter < NumCounters; counter++) begin
      cnt_sum[counter] = ingest_cnt[counter] + store_cnt[counter] + seed_cnt[counter]
                       + rphi_cnt[counter] + rz_cnt[counter] + dedupe_cnt[counter]
                       + fit_cnt[counter] + select_cnt[counter] + out_cnt[counter];
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      cnt_inc <= '0;
    end else begin
      cnt_inc <= cnt_sum;
    end
  end

  disk_geom_t [NumBanksCfg-1:0][NumDisks-1:0][NumModules-1:0] disk_geom;
  phi_t [NumBanksCfg-1:0][DiskNbrWords-1:0] disk_nbr_origin;
  logic [NumDiskLinks-1:0] link_en;
  // No unit reads the disk positions yet.
  /* verilator lint_off UNUSEDSIGNAL */
  disk_z_t [NumDisks-1:0] disk_z;
  /* verilator lint_on UNUSEDSIGNAL */

  wac_config u_config (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .psel_i       (psel_i),
      .penable_i    (penable_i),
      .pwrite_i     (pwrite_i),
      .paddr_i      (paddr_i),
      .pwdata_i     (pwdata_i),
      .pstrb_i      (pstrb_i),
      .pprot_i      (pprot_i),
      .prdata_o     (prdata_o),
      .pready_o     (pready_o),
      .pslverr_o    (pslverr_o),
      .enable_o     (enable),
      .active_bank_o(active_bank),
      .armed_i      (armed),
      .bank_busy_i  (bank_busy),
      .in_flight_i  (in_flight),
      .link_en_o    (link_en),
      .disk_z_o     (disk_z),
      .params_o     (params),
      .geom_o       (geom),
      .rphi_o       (rphi_const),
      .seedc_o      (seed_const),
      .rz_o         (rz_const),
      .aux_o        (fit_aux),
      .nbr_o        (nbr_origin),
      .disk_geom_o  (disk_geom),
      .disk_nbr_o   (disk_nbr_origin),
      .fitc_req_i   (fitc_req),
      .fitc_data_o  (fitc_data),
      .cnt_inc_i    (cnt_inc)
  );

  // ==========================================================================
  // INGEST AND EVENT TIMER
  // ==========================================================================
  logic        [    NumLinks-1:0] word_valid;
  link_word_t  [    NumLinks-1:0] word;
  logic        [    NumLinks-1:0] word_end;
  seq_t        [    NumLinks-1:0] word_end_seq;
  buf_t        [    NumLinks-1:0] word_end_buf;
  seq_t        [    NumLinks-1:0] word_seq;
  buf_t        [    NumLinks-1:0] word_buf;
  logic        [    NumLinks-1:0] word_bank;
  buf_strobe_t                    evt_open;
  logic        [NumDiskLinks-1:0] open_link_en;
  buf_strobe_t                    index_strobe;
  evt_strobe_t                    seed_start;
  evt_strobe_t                    fit_start;
  evt_strobe_t                    release_strobe;

  wac_ingest u_ingest (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .link_tvalid_i (link_tvalid_i),
      .link_tready_o (link_tready_o),
      .link_tdata_i  (link_tdata_i),
      .link_tlast_i  (link_tlast_i),
      .enable_i      (enable),
      .link_en_i     (link_en),
      .active_bank_i (active_bank),
      .params_i      (params),
      .armed_o       (armed),
      .bank_busy_o   (bank_busy),
      .in_flight_o   (in_flight),
      .word_valid_o  (word_valid),
      .word_o        (word),
      .word_end_o    (word_end),
      .word_end_seq_o(word_end_seq),
      .word_end_buf_o(word_end_buf),
      .word_seq_o    (word_seq),
      .word_buf_o    (word_buf),
      .word_bank_o   (word_bank),
      .evt_open_o    (evt_open),
      .open_link_en_o(open_link_en),
      .index_o       (index_strobe),
      .seed_start_o  (seed_start),
      .fit_start_o   (fit_start),
      .release_o     (release_strobe),
      .cnt_inc_o     (ingest_cnt)
  );

  // ==========================================================================
  // EDGE FORMERS
  // ==========================================================================
  ef_out_t [NumLinks-1:0] ef_out;

  for (genvar link = 0; link < NumLinks; link++) begin : gen_edge_former
    localparam bit Disk = link >= LinkDisk0;
    localparam src_e Source = (link == LinkLeft || link == LinkDiskLeft) ? SrcLeft :
                              (link == LinkRight || link == LinkDiskRight) ? SrcRight : SrcHome;
    localparam int unsigned NumRows = Disk ? NumDisks : NumLayers;
    localparam int unsigned HomeRow = Disk ? link - LinkDisk0 : link;
    localparam int unsigned GeomRows = (Source == SrcHome) ? 1 : NumRows;
    localparam int unsigned EntryW = Disk ? $bits(disk_geom_t) : $bits(geom_t);
    localparam int unsigned ParamW = GeomRows * (TolW + (Disk ? 0 : ZTolW))
                                   + ((Source == SrcHome) ? 0 : PhiW)
                                   + ((Source == SrcHome && !Disk) ? $bits(
        own_limits_t
    ) : 0);
    localparam int unsigned SideBase = (Source == SrcRight) ? NumRows * NumModules : 0;

    logic [NumBanksCfg-1:0][GeomRows-1:0][NumModules-1:0][EntryW-1:0] link_geom;
    logic [NumBanksCfg-1:0][  ParamW-1:0]                             link_params;

    // A home link takes the rows of its own layer or disk. A neighbor link
    // takes every row, with the phi origins that its sending sector loads
    // (table 7 or 9).
    for (genvar bank = 0; bank < NumBanksCfg; bank++) begin : gen_bank
      if (Source == SrcHome && Disk) begin : gen_disk_home
        assign link_geom[bank][0] = disk_geom[bank][HomeRow];
        assign link_params[bank]  = params[bank].disk_tol[HomeRow];
      end else if (Source == SrcHome) begin : gen_barrel_home
        assign link_geom[bank][0] = geom[bank][HomeRow];
        assign link_params[bank] = {
          own_limits(params[bank], HomeRow), params[bank].ztol[HomeRow], params[bank].tol[HomeRow]
        };
      end else begin : gen_side
        logic [NumRows-1:0][NumModules-1:0][EntryW-1:0] home_rows;
        phi_t [NumRows-1:0][NumModules-1:0]             side_origin;

        if (Disk) begin : gen_disk
          assign home_rows         = disk_geom[bank];
          assign side_origin       = disk_nbr_origin[bank][SideBase+:NumRows*NumModules];
          assign link_params[bank] = {params[bank].sector_width, params[bank].disk_tol};
        end else begin : gen_barrel
          assign home_rows = geom[bank];
          assign side_origin = nbr_origin[bank][SideBase+:NumRows*NumModules];
          assign link_params[bank] = {
            params[bank].sector_width, params[bank].ztol, params[bank].tol
          };
        end

        // The phi origin is bits 15:0 of both kinds of entry.
        for (genvar row = 0; row < NumRows; row++) begin : gen_row
          for (genvar module_id = 0; module_id < NumModules; module_id++) begin : gen_module
            assign link_geom[bank][row][module_id] = {
              home_rows[row][module_id][EntryW-1:PhiW], side_origin[row][module_id]
            };
          end
        end
      end
    end

    wac_edge_former #(
        .Source(Source),
        .Disk  (Disk)
    ) u_edge_former (
        .clk_i         (clk_i),
        .rst_ni        (rst_n),
        .word_valid_i  (word_valid[link]),
        .word_i        (word[link]),
        .word_end_i    (word_end[link]),
        .word_end_seq_i(word_end_seq[link]),
        .word_end_buf_i(word_end_buf[link]),
        .word_seq_i    (word_seq[link]),
        .word_buf_i    (word_buf[link]),
        .word_bank_i   (word_bank[link]),
        .geom_i        (link_geom),
        .params_i      (link_params),
        .hit_o         (ef_out[link])
    );
  end

  // ==========================================================================
  // HIT STORE
  // ==========================================================================
  run_t         [   NumBufs-1:0][NumLayers-1:0]              run;
  sure_t        [   NumBufs-1:0][NumLayers-1:0]              sure;
  road_req_t    [           1:0][NumLayers-1:0]              road_req;
  road_rsp_t    [           1:0][NumLayers-1:0]              road_rsp;
  range_req_t   [ NumRanges-1:0]                             range_req;
  range_rsp_t   [ NumRanges-1:0]                             range_rsp;
  quad_req_t    [NumSgQuads-1:0]                             quad_req;
  quad_t        [NumSgQuads-1:0]                             quad_rsp;
  flag_report_t                                              store_flag;

  // The end runs are the testbench's view of the disk stores, and no unit
  // makes the ownership read of store 5 yet.
  road_req_t                                                 own_road_req;
  /* verilator lint_off UNUSEDSIGNAL */
  run_t         [   NumBufs-1:0][ NumDisks-1:0][NumEnds-1:0] disk_run;
  road_rsp_t                                                 own_road_rsp;
  /* verilator lint_on UNUSEDSIGNAL */

  assign own_road_req = '0;

  home_lead_t [NumBufs-1:0][1:0] home_lead;

  wac_hit_store u_hit_store (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .hit_i         (ef_out),
      .evt_open_i    (evt_open),
      .open_link_en_i(open_link_en),
      .index_i       (index_strobe),
      .run_o         (run),
      .disk_run_o    (disk_run),
      .road_req_i    (road_req),
      .road_rsp_o    (road_rsp),
      .own_road_req_i(own_road_req),
      .own_road_rsp_o(own_road_rsp),
      .range_req_i   (range_req),
      .range_rsp_o   (range_rsp),
      .quad_req_i    (quad_req),
      .quad_rsp_o    (quad_rsp),
      .home_lead_o   (home_lead),
      .sure_o        (sure),
      .flag_o        (store_flag),
      .cnt_inc_o     (store_cnt)
  );

  // ==========================================================================
  // SEED GENERATOR
  // ==========================================================================
  logic [1:0] seed_valid;
  seed_t [1:0] seed;
  flag_report_t seed_flag;

  wac_seed_gen u_seed_gen (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .seed_start_i(seed_start),
      .params_i    (params),
      .seedc_i     (seed_const),
      .rz_i        (rz_const),
      .run_i       (run),
      .home_lead_i (home_lead),
      .range_req_o (range_req),
      .range_rsp_i (range_rsp),
      .quad_req_o  (quad_req),
      .quad_rsp_i  (quad_rsp),
      .seed_valid_o(seed_valid),
      .seed_o      (seed),
      .flag_o      (seed_flag),
      .cnt_inc_o   (seed_cnt)
  );

  // ==========================================================================
  // R-PHI MINMAX
  // ==========================================================================
  logic         cand_valid;
  logic         cand_ready;
  cand_t        cand;
  flag_report_t rphi_flag;

  wac_rphi u_rphi (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .seed_valid_i(seed_valid),
      .seed_i      (seed),
      .params_i    (params),
      .rphi_i      (rphi_const),
      .rz_i        (rz_const),
      .run_i       (run),
      .sure_i      (sure),
      .road_req_o  (road_req),
      .road_rsp_i  (road_rsp),
      .cand_valid_o(cand_valid),
      .cand_o      (cand),
      .cand_ready_i(cand_ready),
      .flag_o      (rphi_flag),
      .cnt_inc_o   (rphi_cnt)
  );

  // ==========================================================================
  // R-Z MINMAX
  // ==========================================================================
  logic         rz_valid;
  rz_cand_t     rz_cand;
  flag_report_t rz_flag;

  wac_rz u_rz (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .cand_valid_i(cand_valid),
      .cand_i      (cand),
      .cand_ready_o(cand_ready),
      .params_i    (params),
      .rz_i        (rz_const),
      .out_valid_o (rz_valid),
      .out_o       (rz_cand),
      .flag_o      (rz_flag),
      .cnt_inc_o   (rz_cnt)
  );

  // ==========================================================================
  // DUPLICATE REMOVAL
  // ==========================================================================
  logic         [NumBufs-1:0][MaxTracks-1:0] kept_valid;
  buf_strobe_t                               kept_clear;
  kept_req_t                                 kept_req;
  kept_t                                     kept_payload;
  flag_report_t                              dedupe_flag;

  wac_dedupe u_dedupe (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .in_valid_i (rz_valid),
      .in_i       (rz_cand),
      .params_i   (params),
      .kept_o     (kept_valid),
      .fit_start_i(fit_start),
      .clear_i    (kept_clear),
      .req_i      (kept_req),
      .payload_o  (kept_payload),
      .flag_o     (dedupe_flag),
      .cnt_inc_o  (dedupe_cnt)
  );

  // ==========================================================================
  // FITTER
  // ==========================================================================
  logic     fit_valid;
  fit_out_t fit_out;

  wac_fit u_fit (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .fit_start_i(fit_start),
      .kept_i     (kept_valid),
      .clear_o    (kept_clear),
      .req_o      (kept_req),
      .payload_i  (kept_payload),
      .fitc_req_o (fitc_req),
      .fitc_data_i(fitc_data),
      .rphi_i     (rphi_const),
      .rz_i       (rz_const),
      .aux_i      (fit_aux),
      .out_valid_o(fit_valid),
      .out_o      (fit_out),
      .cnt_inc_o  (fit_cnt)
  );

  // ==========================================================================
  // SELECTOR
  // ==========================================================================
  logic         track_valid;
  logic         track_ready;
  track_t       track;
  sel_summary_t summary;
  flag_report_t select_flag;

  wac_select u_select (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .in_valid_i   (fit_valid),
      .in_i         (fit_out),
      .params_i     (params),
      .track_valid_o(track_valid),
      .track_o      (track),
      .track_ready_i(track_ready),
      .summary_o    (summary),
      .flag_o       (select_flag),
      .cnt_inc_o    (select_cnt)
  );

  // ==========================================================================
  // OUTPUT
  // ==========================================================================
  flag_report_t [5:0] flag_reports;

  assign flag_reports = {select_flag, dedupe_flag, rz_flag, rphi_flag, seed_flag, store_flag};

  wac_out_sched u_out_sched (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .track_valid_i(track_valid),
      .track_i      (track),
      .track_ready_o(track_ready),
      .summary_i    (summary),
      .flag_i       (flag_reports),
      .release_i    (release_strobe),
      .out_tvalid_o (out_tvalid_o),
      .out_tready_i (out_tready_i),
      .out_tdata_o  (out_tdata_o),
      .out_tlast_o  (out_tlast_o),
      .cnt_inc_o    (out_cnt)
  );

endmodule
