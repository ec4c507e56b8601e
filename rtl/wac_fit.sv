// Linearised least-squares fit of the kept tracks of an event.
`include "wac_assert.svh"

module wac_fit
  import wac_pkg::*;
  import wac_fit_pkg::*;
(
    input  logic                                                      clk_i,
    input  logic                                                      rst_ni,
    input  evt_strobe_t                                               fit_start_i,
    input  logic        [    NumBufs-1:0][MaxTracks-1:0]              kept_i,
    output buf_strobe_t                                               clear_o,
    output kept_req_t                                                 req_o,
    input  kept_t                                                     payload_i,
    output fitc_req_t                                                 fitc_req_o,
    input  logic        [    FitRamW-1:0]                             fitc_data_i,
    input  const_t      [NumBanksCfg-1:0][NumLayers-1:0][NumGrid-1:0] rphi_i,
    input  const_t      [NumBanksCfg-1:0][NumLayers-1:0][NumGrid-1:0] rz_i,
    input  fit_aux_t    [NumBanksCfg-1:0]                             aux_i,
    output logic                                                      out_valid_o,
    output fit_out_t                                                  out_o,
    output cnt_inc_t                                                  cnt_inc_o
);

  // facts of a track that travel beside the datapath
  typedef struct packed {
    seq_t  seq;
    logic  bank;
    slot_t order;
    logic  last;
    logic  empty;  // end marker of an event without tracks
  } info_t;

  typedef struct packed {
    info_t                info;
    logic                 fitted;    // four layers or more
    logic [NumLayers-1:0] mask;
    grid_t                lane;
    grid_t                cot_lane;
  } core_t;

  typedef struct packed {
    info_t info;
    logic  fitted;
    kept_t payload;
  } payload_stage_t;

  typedef struct packed {
    core_t                             core;
    phi0_t                             phi0_est;
    logic signed [Z0W:0]               z0_sum;
    logic signed [NumLayers-1:0][ZW:0] z_sum;
  } mult_stage_t;

  typedef struct packed {
    core_t               core;
    phi0_t               phi0_est;
    logic signed [Z0W:0] z0_sum;
  } sum_stage_t;

  typedef struct packed {
    core_t               core;
    logic signed [Z0W:0] z0_sum;
  } param_stage_t;

  typedef struct packed {
    core_t core;
    fit_t  phi0;
    fit_t  rho;
  } error_stage_t;

  typedef struct packed {
    fit_t z0;
    fit_t cot;
  } rz_param_t;

  typedef struct packed {
    core_t core;
    fit_t  rho;
    fit_t  phi0;
    fit_t  cot;
    fit_t  z0;
  } result_stage_t;

  // ==========================================================================
  // ISSUE
  // ==========================================================================
  // One track leaves every second cycle, in slot order, starting in the
  // cycle of the fit start.
  logic        [MaxTracks-1:0] pending_q;
  logic        [MaxTracks-1:0] candidates;
  logic        [MaxTracks-1:0] remaining;
  logic                        busy_q;
  logic                        gap_q;  // an issue in the previous cycle
  logic                        issue;
  logic                        has_track;
  slot_t                       first_slot;
  seq_t                        seq_q;
  logic                        bank_q;
  buf_t                        buffer_q;
  slot_t                       order_q;
  info_t                       issue_info;
  info_t                       info_q;
  kept_req_t                   req_q;
  buf_strobe_t                 clear_q;

  always_comb begin
    candidates = pending_q;
    if (fit_start_i.valid) begin
      candidates = '0;
      for (int unsigned buffer = 0; buffer < NumBufs; buffer++) begin
        if (fit_start_i.desc.buffer == buf_t'(buffer)) begin
          candidates = kept_i[buffer];
        end
      end
    end

    first_slot = '0;
    for (int slot = MaxTracks - 1; slot >= 0; slot--) begin
      if (candidates[slot]) begin
        first_slot = slot_t'(slot);
      end
    end
    has_track = |candidates;
    remaining = candidates & (candidates - 1'b1);
  end

  assign issue = fit_start_i.valid || (busy_q && !gap_q);

  always_comb begin
    issue_info.seq   = fit_start_i.valid ? fit_start_i.desc.seq : seq_q;
    issue_info.bank  = fit_start_i.valid ? fit_start_i.desc.bank : bank_q;
    issue_info.order = fit_start_i.valid ? '0 : order_q;
    issue_info.last  = remaining == '0;
    issue_info.empty = !has_track;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      busy_q    <= 1'b0;
      gap_q     <= 1'b0;
      seq_q     <= '0;
      bank_q    <= 1'b0;
      buffer_q  <= '0;
      order_q   <= '0;
      req_q     <= '0;
      clear_q   <= '0;
    end else begin
      gap_q         <= issue;
      req_q.valid   <= issue && has_track;
      clear_q.valid <= fit_start_i.valid;
      if (fit_start_i.valid) begin
        seq_q          <= fit_start_i.desc.seq;
        bank_q         <= fit_start_i.desc.bank;
        buffer_q       <= fit_start_i.desc.buffer;
        clear_q.buffer <= fit_start_i.desc.buffer;
      end
      if (issue) begin
        pending_q    <= remaining;
        busy_q       <= remaining != '0;
        order_q      <= issue_info.order + 1'b1;
        req_q.buffer <= fit_start_i.valid ? fit_start_i.desc.buffer : buffer_q;
        req_q.slot   <= first_slot;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      info_q <= issue_info;
    end
  end

  assign req_o   = req_q;
  assign clear_o = clear_q;

  // ==========================================================================
  // TRACK TOKENS
  // ==========================================================================
  // token_q[n] marks the cycle n after the payload request of a track. A
  // stage at offset n works on the r-phi view when token_q[n] is set and on
  // the r-z view when token_q[n + 1] is set.
  logic [OffOut:0] token_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token_q <= '0;
    end else begin
      token_q <= {token_q[OffOut-1:0], issue};
    end
  end

  // ==========================================================================
  // PAYLOAD AND FIT-CONSTANT ADDRESS
  // ==========================================================================
  payload_stage_t payload_q;
  logic           payload_fitted;
  fitc_req_t      fitc_q;
  fitc_addr_t     entry_addr;

  assign payload_fitted = !info_q.empty && ($countones(payload_i.mask) >= MinFitLayers);
  assign entry_addr = fitc_addr_t'(EntryWords * NumFitMasks)
                    * fitc_addr_t'(payload_i.cot_lane[GridW-1-:RegionW])
                    + fitc_addr_t'(EntryWords) * fitc_addr_t'(MaskRank[payload_i.mask]);

  always_ff @(posedge clk_i) begin
    if (token_q[OffPayload]) begin
      payload_q.info    <= info_q;
      payload_q.fitted  <= payload_fitted;
      payload_q.payload <= payload_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fitc_q <= '0;
    end else begin
      fitc_q.valid <= 1'b0;
      if (token_q[OffPayload]) begin
        fitc_q.valid <= payload_fitted;
        fitc_q.bank  <= info_q.bank;
        fitc_q.addr  <= entry_addr;
      end else if (token_q[FitcOffset]) begin
        fitc_q.valid <= fitc_q.valid;
        fitc_q.addr  <= fitc_q.addr + 1'b1;
      end
    end
  end

  assign fitc_req_o = fitc_q;

  // ==========================================================================
  // LANE CONSTANTS
  // ==========================================================================
  // S of the r-phi lane in the first cycle, R of the r-z lane in the second.
  layer_vals_t lookup_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned layer = 0; layer < NumLayers; layer++) begin
      if (token_q[OffLookup+1]) begin
        lookup_q[layer] <= rz_i[payload_q.info.bank][layer][payload_q.payload.cot_lane];
      end else begin
        lookup_q[layer] <= rphi_i[payload_q.info.bank][layer][payload_q.payload.lane];
      end
    end
  end

  // ==========================================================================
  // RESIDUALS
  // ==========================================================================
  typedef logic signed [ResidRawW-1:0] resid_raw_t;

  mult_stage_t                 mult_q;
  logic                        resid_rz;
  resid_raw_t  [NumLayers-1:0] resid_raw;
  logic        [NumLayers-1:0] resid_mask;
  layer_vals_t                 resid_q;

  assign resid_rz = token_q[OffResid+1];

  always_comb begin
    for (int unsigned layer = 0; layer < NumLayers; layer++) begin
      if (resid_rz) begin
        resid_raw[layer] = resid_raw_t'(signed'(mult_q.z_sum[layer]))
                         - (resid_raw_t'(lookup_q[layer]) <<< 1)
                         - resid_raw_t'(mult_q.z0_sum);
        resid_mask[layer] = mult_q.core.mask[layer];
      end else begin
        resid_raw[layer] = resid_raw_t'({1'b0, payload_q.payload.centre[layer]})
                         - resid_raw_t'(lookup_q[layer])
                         - resid_raw_t'(payload_q.payload.phi0_est);
        resid_mask[layer] = payload_q.payload.mask[layer];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned layer = 0; layer < NumLayers; layer++) begin
      resid_q[layer] <= resid_mask[layer] ? sat16s(wide_t'(resid_raw[layer])) : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (token_q[OffResid]) begin
      mult_q.core.info     <= payload_q.info;
      mult_q.core.fitted   <= payload_q.fitted;
      mult_q.core.mask     <= payload_q.payload.mask;
      mult_q.core.lane     <= payload_q.payload.lane;
      mult_q.core.cot_lane <= payload_q.payload.cot_lane;
      mult_q.phi0_est      <= payload_q.payload.phi0_est;
      mult_q.z0_sum        <= payload_q.payload.z0_sum;
      mult_q.z_sum         <= payload_q.payload.z_sum;
    end
  end

  // ==========================================================================
  // FIT
  // ==========================================================================
  sum_stage_t                               sum_q;
  param_stage_t                             param_q;
  logic         [NumParams-1:0][ShiftW-1:0] shift;
  base_t        [NumParams-1:0]             base;
  logic                                     param_fitted;
  fit_t         [NumParams-1:0]             param;
  offset_t                                  chi2_offset;
  coef_t                                    lever_x;

  always_ff @(posedge clk_i) begin
    if (token_q[OffSum-1]) begin
      sum_q.core     <= mult_q.core;
      sum_q.phi0_est <= mult_q.phi0_est;
      sum_q.z0_sum   <= mult_q.z0_sum;
    end
    if (token_q[OffParam-1]) begin
      param_q.core   <= sum_q.core;
      param_q.z0_sum <= sum_q.z0_sum;
    end
  end

  // The rounding shifts go to the MAC a cycle ahead of the sum stage, so the
  // r-phi pair is read while the track is still in mult_q. The shift stage
  // reads the r-z base one cycle after the r-phi base, when the track's facts
  // have moved on from sum_q to param_q.
  always_comb begin
    if (token_q[OffSum]) begin
      shift[0] = aux_i[sum_q.core.info.bank].shift_z0;
      shift[1] = aux_i[sum_q.core.info.bank].shift_cot;
    end else begin
      shift[0] = aux_i[mult_q.core.info.bank].shift_phi0;
      shift[1] = aux_i[mult_q.core.info.bank].shift_rho;
    end

    if (token_q[OffShift+1]) begin
      base[0] = base_t'(param_q.z0_sum) <<< 5;
      base[1] = base_t'(aux_i[param_q.core.info.bank].cot[param_q.core.cot_lane]);
    end else begin
      base[0] = base_t'(sum_q.phi0_est);
      base[1] = base_t'(aux_i[sum_q.core.info.bank].rho[sum_q.core.lane]);
    end
  end

  assign param_fitted = param_q.core.fitted && (token_q[OffParam] || token_q[OffParam+1]);

  wac_fit_mac u_mac (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .resid_i  (resid_q),
      .coef_i   (fitc_data_i),
      .shift_i  (shift),
      .base_i   (base),
      .fitted_i (param_fitted),
      .rz_i     (token_q[OffParam+1]),
      .param_o  (param),
      .offset_o (chi2_offset),
      .lever_x_o(lever_x)
  );

  // ==========================================================================
  // CHI-SQUARE
  // ==========================================================================
  error_stage_t                error_q;
  rz_param_t                   rz_param_q;
  result_stage_t               scale_q;
  result_stage_t               square_q;
  layer_vals_t                 lever;
  layer_vals_t                 weight;
  chi2_t                       chi2;
  logic          [RegionW-1:0] region;

  always_ff @(posedge clk_i) begin
    if (token_q[OffError-1]) begin
      error_q.core <= param_q.core;
      error_q.phi0 <= param[0];
      error_q.rho  <= param[1];
    end
    if (token_q[OffError]) begin
      rz_param_q.z0  <= param[0];
      rz_param_q.cot <= param[1];
    end
    if (token_q[OffScale-1]) begin
      scale_q.core <= error_q.core;
      scale_q.rho  <= error_q.rho;
      scale_q.phi0 <= error_q.phi0;
      scale_q.cot  <= rz_param_q.cot;
      scale_q.z0   <= rz_param_q.z0;
    end
    if (token_q[OffSquarePart-1]) begin
      square_q <= scale_q;
    end
  end

  assign region = error_q.core.cot_lane[GridW-1-:RegionW];

  always_comb begin
    for (int unsigned layer = 0; layer < NumLayers; layer++) begin
      if (token_q[OffLever]) begin
        lever[layer] = aux_i[param_q.core.info.bank].lever_rz[layer];
      end else begin
        lever[layer] = aux_i[param_q.core.info.bank].lever_rphi[layer];
      end
      if (token_q[OffWeight]) begin
        weight[layer] = aux_i[error_q.core.info.bank].weight_rz[region][layer];
      end else begin
        weight[layer] = aux_i[error_q.core.info.bank].weight_rphi[region][layer];
      end
    end
  end

  wac_fit_chi2 u_chi2 (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .resid_i      (resid_q),
      .lever_x_i    (lever_x),
      .offset_i     (chi2_offset),
      .lever_i      (lever),
      .weight_i     (weight),
      .mask_i       (scale_q.core.mask),
      .error_valid_i(error_q.core.fitted && (token_q[OffError] || token_q[OffError+1])),
      .scale_valid_i(scale_q.core.fitted && (token_q[OffScale] || token_q[OffScale+1])),
      .rphi_i       (token_q[OffChi2]),
      .chi2_o       (chi2)
  );

  // ==========================================================================
  // OUTPUT
  // ==========================================================================
  // The beat is formed in the cycle before the chi-square is known, and
  // both stay for the output cycle, because the next track is two cycles
  // behind.
  fit_out_t beat_q;
  logic     beat_fitted_q;
  chi2_t    chi2_q;
  logic     out_valid_q;

  always_ff @(posedge clk_i) begin
    if (token_q[OffOut-2]) begin
      beat_fitted_q <= square_q.core.fitted;
      beat_q        <= '0;
      beat_q.seq    <= square_q.core.info.seq;
      beat_q.bank   <= square_q.core.info.bank;
      beat_q.last   <= square_q.core.info.last;
      beat_q.empty  <= square_q.core.info.empty;
      if (!square_q.core.info.empty) begin
        beat_q.order          <= square_q.core.info.order;
        beat_q.beat.kind      <= BeatTrack;
        beat_q.beat.rho       <= square_q.rho;
        beat_q.beat.phi0      <= square_q.phi0;
        beat_q.beat.cot       <= square_q.cot;
        beat_q.beat.z0        <= square_q.z0;
        beat_q.beat.mask      <= square_q.core.mask;
        beat_q.beat.rphi_lane <= square_q.core.lane;
        beat_q.beat.rz_lane   <= square_q.core.cot_lane;
      end
    end
    if (token_q[OffOut-1]) begin
      chi2_q <= beat_q.empty ? '0 : beat_fitted_q ? chi2 : '1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= token_q[OffOut-1];
    end
  end

  always_comb begin
    out_o           = beat_q;
    out_o.beat.chi2 = chi2_q;
  end

  assign out_valid_o = out_valid_q;
  assign cnt_inc_o   = '0;

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
  `WAC_ASSERT_NEVER(FitStartWhileIssuing, fit_start_i.valid && (busy_q || gap_q))
  `WAC_ASSERT(FitFirstBeat, fit_start_i.valid |-> ##FitLatency out_valid_o)
  `WAC_ASSERT_NEVER(FitTokenSpacing, |(token_q[OffOut:1] & token_q[OffOut-1:0]))
  `WAC_ASSERT_NEVER(FitStartBufferRange,
                    fit_start_i.valid && (fit_start_i.desc.buffer >= buf_t'(NumBufs)))
  `WAC_ASSERT(FitReqBuffer, req_o.valid |-> (req_o.buffer == buffer_q))
  `WAC_ASSERT(FitcReqPair, fitc_req_o.valid && token_q[FitcOffset] |=> fitc_req_o.valid)
  `WAC_ASSERT_KNOWN(FitOutValidKnown, out_valid_o)
  `WAC_ASSERT_KNOWN(FitReqValidKnown, req_o.valid)
  `WAC_ASSERT_KNOWN(FitcReqValidKnown, fitc_req_o.valid)
  `WAC_ASSERT_KNOWN(FitClearValidKnown, clear_o.valid)
  `WAC_ASSERT_KNOWN(FitOutKnown, out_valid_o ? out_o : '0)

`ifndef SYNTHESIS
  // Every slot of the list taken at the fit start is read once, and only those.
  logic [MaxTracks-1:0] taken_q;
  logic [MaxTracks-1:0] read_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= '0;
      read_q  <= '0;
    end else begin
      if (fit_start_i.valid) begin
        taken_q <= candidates;
        read_q  <= '0;
      end else if (req_o.valid) begin
        read_q[req_o.slot] <= 1'b1;
      end
    end
  end

  `WAC_ASSERT(FitReadValidSlot, req_o.valid |-> taken_q[req_o.slot] && !read_q[req_o.slot])
  `WAC_ASSERT(FitAllSlotsRead,
              req_o.valid && info_q.last |-> ((read_q | (MaxTracks'(1) << req_o.slot)) == taken_q))
`endif

  // ==========================================================================
  // COVERS
  // ==========================================================================
  logic resid_sat;

  always_comb begin
    resid_sat = 1'b0;
    for (int unsigned layer = 0; layer < NumLayers; layer++) begin
      resid_sat = resid_sat || (resid_mask[layer] && sat16s_hit(wide_t'(resid_raw[layer])));
    end
  end

  `WAC_COVER(FitResidSat, (token_q[OffResid] || token_q[OffResid+1]) && resid_sat)
  `WAC_COVER(FitChi2Sat, token_q[OffOut-1] && beat_fitted_q && (chi2 == '1))
  `WAC_COVER(FitEmptyEvent, out_valid_o && out_o.empty)
  `WAC_COVER(FitUnfitted, out_valid_o && !out_o.empty && !beat_fitted_q)
  `WAC_COVER(FitFullEvent, out_valid_o && out_o.last && (out_o.order == slot_t'(MaxTracks - 1)))
  `WAC_COVER(FitBackToBack, fit_start_i.valid && token_q[1])

endmodule
