// Edge former of one link: strips to phi edges, row merge and edge widening.
module wac_edge_former
  import wac_pkg::*;
#(
    parameter src_e Source = SrcHome,
    parameter bit Disk = 1'b0,  // disk link, rows are disks and z is a pair of boundaries
    // A home link carries its own layer or disk only. Each bank of params_i
    // packs the phi tolerances from bit 0 up, then on a barrel link the z
    // tolerances, then on a neighbor link the sector width.
    localparam int unsigned GeomRows = (Source == SrcHome) ? 1 : (Disk ? NumDisks : NumLayers),
    localparam int unsigned EntryW = Disk ? $bits(disk_geom_t) : $bits(geom_t),
    localparam int unsigned ParamW = GeomRows * (TolW + (Disk ? 0 : ZTolW))
                                   + ((Source == SrcHome) ? 0 : PhiW)
) (
    input  logic                                                                   clk_i,
    // The assertions sample rst_ni as well, which Verilator reports as a
    // synchronous use of an asynchronous reset.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                                                   rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                                                   word_valid_i,
    // Tag and reserved bits are not needed once the ingest has framed the word.
    /* verilator lint_off UNUSEDSIGNAL */
    input  link_word_t                                                             word_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                                                   word_end_i,
    input  seq_t                                                                   word_end_seq_i,
    input  buf_t                                                                   word_end_buf_i,
    input  seq_t                                                                   word_seq_i,
    input  buf_t                                                                   word_buf_i,
    input  logic                                                                   word_bank_i,
    // geom_t entries, or disk_geom_t on a disk link
    input  logic       [NumBanksCfg-1:0][GeomRows-1:0][NumModules-1:0][EntryW-1:0] geom_i,
    input  logic       [NumBanksCfg-1:0][  ParamW-1:0]                             params_i,
    output ef_out_t                                                                hit_o
);

  `include "wac_assert.svh"

  localparam int unsigned SplitW = StripW / 2;
  localparam int unsigned PartProdW = SplitW + 16;
  localparam int unsigned StripSumW = 24;  // bits above 23 fall off modulo 2^16 after the shift
  localparam int unsigned WidthProdW = WidthW + 1 + 16;
  localparam int unsigned ZProdW = ZSegW + 8;
  localparam int unsigned GeomIdxW = (GeomRows > 1) ? $clog2(GeomRows) : 1;
  localparam int unsigned TolBits = GeomRows * TolW;
  localparam int unsigned NumRows = Disk ? NumDisks : NumLayers;

  typedef struct packed {
    seq_t              seq;
    buf_t              buffer;
    layer_t            layer;
    logic              end_minus;
    logic [5:0]        module_id;
    logic              row;
    logic [StripW-1:0] strip;
    logic [WidthW-1:0] width;
    logic [ZSegW-1:0]  zseg;
    logic              cut;
    logic [EntryW-1:0] geom;
    phi_t              lead_shift;   // offset - tol
    phi_t              trail_shift;  // offset + tol
    logic [ZTolW-1:0]  ztol;
  } lookup_t;

  typedef struct packed {
    seq_t                  seq;
    buf_t                  buffer;
    layer_t                layer;
    logic                  end_minus;
    logic [5:0]            module_id;
    logic                  row;
    logic [ZSegW-1:0]      zseg;
    logic                  cut;
    logic [PartProdW-1:0]  strip_low_prod;
    logic [PartProdW-1:0]  strip_high_prod;
    logic [WidthProdW-1:0] width_prod;
    logic [ZProdW-1:0]     zseg_prod;
    phi_t                  origin;
    phi_t                  lead_shift;
    phi_t                  trail_shift;
    z_t                    z_origin;         // less the z tolerance
    z_t                    z_span;           // segment length and twice the z tolerance
  } product_t;

  typedef struct packed {
    seq_t             seq;
    buf_t             buffer;
    layer_t           layer;
    logic             end_minus;
    logic [5:0]       module_id;
    logic             row;
    logic [ZSegW-1:0] zseg;
    logic             cut;
    phi_t             strip_phi;
    phi_t             origin;
    phi_t             origin_trail;
    phi_t             origin_lead_out;
    phi_t             origin_trail_out;
    z_t               z_lo;
    z_t               z_span;
  } sum_t;

  typedef struct packed {
    logic [5:0]       module_id;
    logic             row;
    logic [ZSegW-1:0] zseg;
    logic             cut;
    phi_t             lead;       // raw edges, used for pairing
    phi_t             trail;
    ef_hit_t          data;       // edges widened and moved into this sector
  } cluster_t;

  typedef struct packed {
    logic after_word;  // end of the share that the word in the same stage belongs to
    seq_t seq;
    buf_t buffer;
  } share_end_t;

  // ==========================================================================
  // GEOMETRY LOOKUP
  // ==========================================================================
  logic                      lookup_valid_q;
  lookup_t                   lookup_q;
  logic                      lookup_end_valid_q;
  share_end_t                lookup_end_q;
  logic       [GeomIdxW-1:0] geom_row;  // always 0 on a home link
  phi_t                      sector_width;
  phi_t                      offset;
  phi_t                      tol;
  logic       [   ZTolW-1:0] ztol;
  logic       [  EntryW-1:0] geom;
  logic                      end_after_word;

  if (Source == SrcHome) begin : gen_home_sector
    assign sector_width = '0;
  end else begin : gen_side_sector
    assign sector_width = params_i[word_bank_i][ParamW-1-:PhiW];
  end

  always_comb begin
    geom_row = (Source == SrcHome) ? '0 : GeomIdxW'(word_i.layer);
    tol = phi_t'(params_i[word_bank_i][TolW*geom_row+:TolW]);
    unique case (Source)
      SrcLeft:  offset = phi_t'(-sector_width);
      SrcRight: offset = sector_width;
      default:  offset = '0;
    endcase
    geom = geom_i[word_bank_i][geom_row][word_i.module_id[2:0]];
  end

  // The boundary numbers of a disk hit are not widened.
  if (Disk) begin : gen_disk_ztol
    assign ztol = '0;
  end else begin : gen_barrel_ztol
    assign ztol = params_i[word_bank_i][TolBits+ZTolW*geom_row+:ZTolW];
  end

  // A TLAST word and its own share end can arrive together, and the word must
  // be merged before the pending cluster is flushed. Any other word next to an
  // end belongs to the next share.
  assign end_after_word = word_end_i && word_valid_i && (word_end_seq_i == word_seq_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_valid_q     <= 1'b0;
      lookup_end_valid_q <= 1'b0;
    end else begin
      lookup_valid_q     <= word_valid_i;
      lookup_end_valid_q <= word_end_i;
    end
  end

  always_ff @(posedge clk_i) begin
    lookup_q.seq            <= word_seq_i;
    lookup_q.buffer         <= word_buf_i;
    lookup_q.layer          <= word_i.layer;
    lookup_q.end_minus      <= Disk && word_i.end_minus;
    lookup_q.module_id      <= word_i.module_id;
    lookup_q.row            <= word_i.row;
    lookup_q.strip          <= word_i.strip;
    lookup_q.width          <= word_i.width;
    lookup_q.zseg           <= word_i.zseg;
    lookup_q.cut            <= (Source != SrcHome) && word_i.cut;
    lookup_q.geom           <= geom;
    lookup_q.lead_shift     <= offset - tol;
    lookup_q.trail_shift    <= offset + tol;
    lookup_q.ztol           <= ztol;
    lookup_end_q.after_word <= end_after_word;
    lookup_end_q.seq        <= word_end_seq_i;
    lookup_end_q.buffer     <= word_end_buf_i;
  end

  // ==========================================================================
  // PRODUCTS
  // ==========================================================================
  logic       [      15:0] pitch;
  phi_t                    phi_origin;
  logic       [       7:0] row_offset;
  z_t                      z_base;  // z origin of the module, or boundary rb
  logic       [ZProdW-1:0] zseg_prod;
  logic       [       7:0] z_length;
  logic                    product_valid_q;
  product_t                product_q;
  logic                    product_end_valid_q;
  share_end_t              product_end_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_valid_q     <= 1'b0;
      product_end_valid_q <= 1'b0;
    end else begin
      product_valid_q     <= lookup_valid_q;
      product_end_valid_q <= lookup_end_valid_q;
    end
  end

  // A barrel hit spans z segment zseg of its module. A disk hit spans the
  // boundaries rb and rb + 1, with rb the module's first boundary plus its r
  // segment, held at the last segment of the grid.
  if (Disk) begin : gen_disk_geom
    localparam int unsigned BoundW = RSegW + 1;
    localparam int unsigned LastRSeg = NumRSeg - 1;

    disk_geom_t              entry;
    logic       [BoundW-1:0] boundary;

    assign entry      = lookup_q.geom;
    assign boundary   = BoundW'(entry.b_origin) + BoundW'(lookup_q.zseg);
    assign pitch      = entry.pitch;
    assign phi_origin = entry.phi_origin;
    assign row_offset = entry.row_offset;
    assign z_base     = (boundary > BoundW'(LastRSeg)) ? z_t'(LastRSeg) : z_t'(boundary);
    assign zseg_prod  = '0;
    assign z_length   = 8'd1;
  end else begin : gen_barrel_geom
    geom_t entry;

    assign entry      = lookup_q.geom;
    assign pitch      = entry.pitch;
    assign phi_origin = entry.phi_origin;
    assign row_offset = entry.row_offset;
    assign z_base     = entry.z_origin;
    assign zseg_prod  = ZProdW'(lookup_q.zseg) * ZProdW'(entry.seg_len);
    assign z_length   = entry.seg_len;
  end

  // The strip product is split in two 6-bit halves to fit the cycle.
  always_ff @(posedge clk_i) begin
    product_q.seq <= lookup_q.seq;
    product_q.buffer <= lookup_q.buffer;
    product_q.layer <= lookup_q.layer;
    product_q.end_minus <= lookup_q.end_minus;
    product_q.module_id <= lookup_q.module_id;
    product_q.row <= lookup_q.row;
    product_q.zseg <= lookup_q.zseg;
    product_q.cut <= lookup_q.cut;
    product_q.strip_low_prod <= PartProdW'(lookup_q.strip[SplitW-1:0]) * PartProdW'(pitch);
    product_q.strip_high_prod <= PartProdW'(lookup_q.strip[StripW-1:SplitW]) * PartProdW'(pitch);
    product_q.width_prod <= WidthProdW'({1'b0, lookup_q.width} + 1'b1) * WidthProdW'(pitch);
    product_q.zseg_prod <= zseg_prod;
    product_q.origin <= phi_origin + (lookup_q.row ? phi_t'(row_offset) : '0);
    product_q.lead_shift <= lookup_q.lead_shift;
    product_q.trail_shift <= lookup_q.trail_shift;
    product_q.z_origin <= z_base - z_t'(lookup_q.ztol);
    product_q.z_span <= z_t'(z_length) + z_t'({lookup_q.ztol, 1'b0});
    product_end_q <= lookup_end_q;
  end

  // ==========================================================================
  // PARTIAL SUMS
  // ==========================================================================
  logic       sum_valid_q;
  sum_t       sum_q;
  logic       sum_end_valid_q;
  share_end_t sum_end_q;
  phi_t       strip_phi;
  phi_t       width_phi;

  assign strip_phi = phi_t'((StripSumW'(product_q.strip_low_prod)
                           + StripSumW'({product_q.strip_high_prod, {SplitW{1'b0}}})) >> 8);
  assign width_phi = phi_t'(product_q.width_prod >> 8);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_valid_q     <= 1'b0;
      sum_end_valid_q <= 1'b0;
    end else begin
      sum_valid_q     <= product_valid_q;
      sum_end_valid_q <= product_end_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    sum_q.seq              <= product_q.seq;
    sum_q.buffer           <= product_q.buffer;
    sum_q.layer            <= product_q.layer;
    sum_q.end_minus        <= product_q.end_minus;
    sum_q.module_id        <= product_q.module_id;
    sum_q.row              <= product_q.row;
    sum_q.zseg             <= product_q.zseg;
    sum_q.cut              <= product_q.cut;
    sum_q.strip_phi        <= strip_phi;
    sum_q.origin           <= product_q.origin;
    sum_q.origin_trail     <= product_q.origin + width_phi;
    sum_q.origin_lead_out  <= product_q.origin + product_q.lead_shift;
    sum_q.origin_trail_out <= product_q.origin + width_phi + product_q.trail_shift;
    sum_q.z_lo             <= product_q.z_origin + z_t'(product_q.zseg_prod);
    sum_q.z_span           <= product_q.z_span;
    sum_end_q              <= product_end_q;
  end

  // ==========================================================================
  // EDGES
  // ==========================================================================
  logic       edge_valid_q;
  cluster_t   edge_q;
  logic       edge_end_valid_q;
  share_end_t edge_end_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      edge_valid_q     <= 1'b0;
      edge_end_valid_q <= 1'b0;
    end else begin
      edge_valid_q     <= sum_valid_q;
      edge_end_valid_q <= sum_end_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    edge_q.module_id      <= sum_q.module_id;
    edge_q.row            <= sum_q.row;
    edge_q.zseg           <= sum_q.zseg;
    edge_q.cut            <= sum_q.cut;
    edge_q.lead           <= sum_q.origin + sum_q.strip_phi;
    edge_q.trail          <= sum_q.origin_trail + sum_q.strip_phi;
    edge_q.data.seq       <= sum_q.seq;
    edge_q.data.buffer    <= sum_q.buffer;
    edge_q.data.disk      <= Disk;
    edge_q.data.end_minus <= sum_q.end_minus;
    edge_q.data.layer     <= sum_q.layer;
    edge_q.data.hit.lead  <= sum_q.origin_lead_out + sum_q.strip_phi;
    edge_q.data.hit.trail <= sum_q.origin_trail_out + sum_q.strip_phi;
    edge_q.data.hit.z_lo  <= sum_q.z_lo;
    edge_q.data.hit.z_hi  <= sum_q.z_lo + sum_q.z_span;
    edge_q.data.hit.src   <= Source;
    edge_q.data.hit.spare <= '0;
    edge_end_q            <= sum_end_q;
  end

  // ==========================================================================
  // ROW MERGE
  // ==========================================================================
  localparam int unsigned SpillDepth = 2;

  logic                      pend_valid_q;
  logic                      pend_valid_d;
  cluster_t                  pend_q;
  cluster_t                  pend_d;
  ef_out_t  [SpillDepth-1:0] spill_q;
  ef_out_t  [SpillDepth-1:0] spill_d;
  ef_out_t                   out_q;
  ef_out_t                   out_d;
  ef_out_t                   last_only;
  ef_out_t  [           1:0] beats;
  logic     [           1:0] beat_count;
  logic                      pairs;
  ef_hit_t                   merged;
  logic                      merged_cut;
  logic     [SpillDepth-1:0] spill_full;
  logic                      end_first;
  logic                      end_behind;
  logic                      end_takes_pend;  // pending cluster is the ending share's last hit

  function automatic ef_out_t hit_beat(logic cut, ef_hit_t data, logic last);
    return '{valid: 1'b1, last: last, cut: cut, data: data};
  endfunction

  assign end_first      = edge_end_valid_q && !edge_end_q.after_word;
  assign end_behind     = edge_end_valid_q && edge_end_q.after_word;
  assign end_takes_pend = pend_valid_q && (pend_q.data.seq == edge_end_q.seq);

  // Pairing rule, with max(lead) < min(trail) split into four compares. A
  // cluster of another event or of the other disk end never pairs, so a
  // change of either flushes.
  always_comb begin
    pairs = pend_valid_q
         && (pend_q.data.seq == edge_q.data.seq)
         && (pend_q.data.layer == edge_q.data.layer)
         && (pend_q.data.end_minus == edge_q.data.end_minus)
         && (pend_q.module_id == edge_q.module_id)
         && (pend_q.zseg == edge_q.zseg)
         && (pend_q.row != edge_q.row)
         && (pend_q.lead < pend_q.trail)
         && (pend_q.lead < edge_q.trail)
         && (edge_q.lead < pend_q.trail)
         && (edge_q.lead < edge_q.trail);

    merged = pend_q.data;
    if (edge_q.lead > pend_q.lead) begin
      merged.hit.lead = edge_q.data.hit.lead;
    end
    if (edge_q.trail < pend_q.trail) begin
      merged.hit.trail = edge_q.data.hit.trail;
    end
    merged_cut = pend_q.cut || edge_q.cut;
  end

  always_comb begin
    last_only             = '0;
    last_only.last        = 1'b1;
    last_only.data.seq    = edge_end_q.seq;
    last_only.data.buffer = edge_end_q.buffer;

    pend_valid_d          = pend_valid_q;
    pend_d                = pend_q;
    beats                 = '0;
    beat_count            = '0;

    // share end ahead of the word, a cluster of the other open share stays
    if (end_first) begin
      beats[0]     = end_takes_pend ? hit_beat(pend_q.cut, pend_q.data, 1'b1) : last_only;
      beat_count   = 2'd1;
      pend_valid_d = pend_valid_q && !end_takes_pend;
    end

    // new cluster
    if (edge_valid_q) begin
      if (pairs && pend_valid_d) begin
        beats[beat_count[0]] = hit_beat(merged_cut, merged, 1'b0);
        beat_count           = beat_count + 2'd1;
        pend_valid_d         = 1'b0;
      end else begin
        if (pend_valid_d) begin
          beats[beat_count[0]] = hit_beat(pend_q.cut, pend_q.data, 1'b0);
          beat_count           = beat_count + 2'd1;
        end
        pend_d       = edge_q;
        pend_valid_d = 1'b1;
      end
    end

    // share end behind its own last word
    if (end_behind) begin
      if (pend_valid_d) begin
        beats[beat_count[0]] = hit_beat(pend_d.cut, pend_d.data, 1'b1);
        beat_count           = beat_count + 2'd1;
      end else begin
        beats[0].last = 1'b1;
      end
      pend_valid_d = 1'b0;
    end
  end

  // Two beats in one cycle come from a TLAST word that does not merge, or from
  // a bare end next to a cluster of the other open share. Beats past the one
  // sent wait in the spill registers, oldest first.
  always_comb begin
    for (int i = 0; i < SpillDepth; i++) begin
      spill_full[i] = spill_q[i].valid || spill_q[i].last;
    end
  end

  always_comb begin
    out_d   = '0;
    spill_d = '0;
    if (spill_full[1]) begin
      out_d      = spill_q[0];
      spill_d[0] = spill_q[1];
      if (beat_count != 0) begin
        spill_d[1] = beats[0];
      end
    end else if (spill_full[0]) begin
      out_d = spill_q[0];
      if (beat_count != 0) begin
        spill_d[0] = beats[0];
      end
      if (beat_count == 2'd2) begin
        spill_d[1] = beats[1];
      end
    end else begin
      if (beat_count != 0) begin
        out_d = beats[0];
      end
      if (beat_count == 2'd2) begin
        spill_d[0] = beats[1];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_valid_q <= 1'b0;
      spill_q      <= '0;
      out_q        <= '0;
    end else begin
      pend_valid_q <= pend_valid_d;
      spill_q      <= spill_d;
      out_q        <= out_d;
    end
  end

  always_ff @(posedge clk_i) begin
    pend_q <= pend_d;
  end

  assign hit_o = out_q;

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
  `WAC_ASSERT_KNOWN(HitValidKnown, {hit_o.valid, hit_o.last})
  `WAC_ASSERT_NEVER(EmptyWordForwarded, word_valid_i && word_i.empty)
  `WAC_ASSERT_NEVER(LayerOutOfRange, word_valid_i && (word_i.layer > layer_t'(NumRows - 1)))
  `WAC_ASSERT_NEVER(DiskBitMissing, Disk && word_valid_i && !word_i.disk)
  `WAC_ASSERT_NEVER(RSegOutOfRange, Disk && word_valid_i && (word_i.zseg >= ZSegW'(NumRSeg)))
  `WAC_ASSERT_NEVER(ModuleOutOfRange, word_valid_i && (word_i.module_id[5:3] != '0))
  `WAC_ASSERT_NEVER(SpillOverflow, spill_full[1] && (beat_count == 2'd2))
  `WAC_ASSERT_NEVER(SpillOutOfOrder, spill_full[1] && !spill_full[0])
  `WAC_ASSERT_NEVER(FirstLastOfOtherShare, beats[0].last && (beats[0].data.seq != edge_end_q.seq))
  `WAC_ASSERT_NEVER(SecondLastOfOtherShare, beats[1].last && (beats[1].data.seq != edge_end_q.seq))
  `WAC_ASSERT(BareEndBesideOther, end_first && pend_valid_q && !end_takes_pend |-> !beats[0].valid)
  `WAC_ASSERT(OtherClusterKept,
              end_first && pend_valid_q && !end_takes_pend |-> pend_valid_d || (beat_count == 2'd2))
  `WAC_ASSERT_NEVER(HomeCut, (Source == SrcHome) && hit_o.cut)
  `WAC_COVER(MergeSeen, edge_valid_q && pairs)
  `WAC_COVER(SpillSeen, spill_full[0] && (beat_count != 0))

  if (Disk) begin : gen_disk_cover
    `WAC_COVER(EndChangeFlush,
               edge_valid_q && pend_valid_q && (pend_q.data.end_minus != edge_q.data.end_minus))
  end

endmodule
