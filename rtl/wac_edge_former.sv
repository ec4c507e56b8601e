// Edge former of one link: strips to phi edges, row merge and edge widening.
module wac_edge_former
  import wac_pkg::*;
#(
    parameter src_e Source = SrcHome,
    parameter bit Disk = 1'b0,  // disk link, rows are disks and z is a pair of boundaries
    // A home link carries its own layer or disk only. Each bank of params_i
    // packs the phi tolerances from bit 0 up, then on a barrel link the z
    // tolerances, then on a neighbor link the sector width and on a home
    // barrel link the ownership limits of its layer.
    localparam bit Own = (Source == SrcHome) && !Disk,
    localparam int unsigned GeomRows = (Source == SrcHome) ? 1 : (Disk ? NumDisks : NumLayers),
    localparam int unsigned EntryW = Disk ? $bits(disk_geom_t) : $bits(geom_t),
    localparam int unsigned ParamW = GeomRows * (TolW + (Disk ? 0 : ZTolW))
                                   + ((Source == SrcHome) ? 0 : PhiW)
                                   + (Own ? $bits(
        own_limits_t
    ) : 0)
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
    logic              bank;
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
    logic                  bank;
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
    logic             bank;
  } sum_t;

  // what a home barrel word brings to the certain-hold test of its hit
  typedef struct packed {
    logic pre;    // stands apart from the word before it, which stands apart from its own
    logic early;  // among the share's first eight words
    logic left;   // stored lead inside the left neighbor's margin
    logic right;  // stored lead inside the right neighbor's margin
    logic pair;   // as the first word of a pair, by the stored trail
  } word_own_t;

  typedef struct packed {
    logic [5:0]       module_id;
    logic             row;
    logic [ZSegW-1:0] zseg;
    logic             cut;
    logic             bank;
    word_own_t        own;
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
    lookup_q.bank           <= word_bank_i;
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
    product_q.bank <= lookup_q.bank;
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
    sum_q.bank             <= product_q.bank;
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
    edge_q.bank           <= sum_q.bank;
    edge_q.own            <= '0;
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

  logic                       pend_valid_q;
  logic                       pend_valid_d;
  cluster_t                   pend_q;
  cluster_t                   pend_d;
  ef_out_t   [SpillDepth-1:0] spill_q;
  ef_out_t   [SpillDepth-1:0] spill_d;
  ef_out_t                    out_q;
  ef_out_t                    out_d;
  ef_out_t                    last_only;
  ef_out_t   [           1:0] beats;
  logic      [           1:0] beat_count;
  logic                       pairs;
  logic                       merges;
  ef_hit_t                    merged;
  logic                       merged_cut;
  logic      [SpillDepth-1:0] spill_full;
  logic                       end_first;
  logic                       end_behind;
  logic                       end_takes_pend;  // pending cluster is the ending share's last hit
  logic                       pend_same;  // pending cluster is the last word of the word's share
  word_own_t                  word_own;  // of the word in the edge stage
  logic                       word_above;  // the word lies strictly above the one before it
  logic                       word_post;  // and could not pair with it
  logic                       pend_left;  // pending cluster stays past an end ahead of the word
  logic      [           1:0] spoil;  // hits of the word's share that it spoils
  buf_t                       spoil_buf;
  logic                       end_clean;
  logic      [           3:0] end_tail;

  function automatic ef_out_t hit_beat(logic cut, ef_hit_t data, logic last);
    return '{valid: 1'b1, last: last, cut: cut, own: '0, data: data};
  endfunction

  // A single hit leaves before its next word when that word belongs to
  // another share, or behind an end. The later word then spoils it if needed.
  // verilator lint_off UNUSEDSIGNAL
  function automatic ef_own_t single_own(word_own_t own, logic post);
    ef_own_t bits;
    bits       = '0;
    bits.left  = own.pre && own.early && own.left && post;
    bits.right = own.pre && own.right && post;
    return bits;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  assign end_first      = edge_end_valid_q && !edge_end_q.after_word;
  assign end_behind     = edge_end_valid_q && edge_end_q.after_word;
  assign end_takes_pend = pend_valid_q && (pend_q.data.seq == edge_end_q.seq);
  assign pend_left      = pend_valid_q && !(end_first && end_takes_pend);
  assign pend_same      = edge_valid_q && pend_left && (pend_q.data.seq == edge_q.data.seq);
  assign merges         = edge_valid_q && pend_left && pairs;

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
    logic    word_beat;  // the word sent a beat
    logic    word_slot;
    ef_own_t pair_own;

    last_only = '0;
    last_only.last = 1'b1;
    last_only.data.seq = edge_end_q.seq;
    last_only.data.buffer = edge_end_q.buffer;

    pend_valid_d = pend_valid_q;
    pend_d = pend_q;
    beats = '0;
    beat_count = '0;
    word_beat = 1'b0;
    word_slot = 1'b0;

    // The merged hit takes the margin tests of the word whose edge it keeps.
    pair_own = '0;
    pair_own.left         = pend_q.own.pre && word_above && word_own.early
                         && ((edge_q.lead > pend_q.lead) ? word_own.left : pend_q.own.left);
    pair_own.right        = pend_q.own.pre && word_above
                         && ((edge_q.trail < pend_q.trail) ? word_own.pair : pend_q.own.pair);

    // share end ahead of the word, a cluster of the other open share stays
    if (end_first) begin
      beats[0]     = end_takes_pend ? hit_beat(pend_q.cut, pend_q.data, 1'b1) : last_only;
      beats[0].own = end_takes_pend ? single_own(pend_q.own, 1'b1) : '0;
      beat_count   = 2'd1;
      pend_valid_d = pend_valid_q && !end_takes_pend;
    end

    // new cluster
    if (edge_valid_q) begin
      word_slot = beat_count[0];
      if (merges) begin
        beats[beat_count[0]]     = hit_beat(merged_cut, merged, 1'b0);
        beats[beat_count[0]].own = pair_own;
        beat_count               = beat_count + 2'd1;
        pend_valid_d             = 1'b0;
        word_beat                = 1'b1;
      end else begin
        if (pend_valid_d) begin
          beats[beat_count[0]]     = hit_beat(pend_q.cut, pend_q.data, 1'b0);
          beats[beat_count[0]].own = single_own(pend_q.own, !pend_same || word_post);
          beat_count               = beat_count + 2'd1;
          word_beat                = 1'b1;
        end
        pend_d       = edge_q;
        pend_d.own   = word_own;
        pend_valid_d = 1'b1;
      end
    end

    // share end behind its own last word
    if (end_behind) begin
      if (pend_valid_d) begin
        beats[beat_count[0]]     = hit_beat(pend_d.cut, pend_d.data, 1'b1);
        beats[beat_count[0]].own = single_own(pend_d.own, 1'b1);
        beat_count               = beat_count + 2'd1;
      end else begin
        beats[0].last = 1'b1;
      end
      pend_valid_d = 1'b0;
    end

    for (int i = 0; i < 2; i++) begin
      if (beats[i].last) begin
        beats[i].own.clean = end_clean;
        beats[i].own.tail  = end_tail;
      end
    end

    // A spoil goes ahead of the word's own hit, or with any other beat of
    // the cycle, or alone. Hits of the word's share that left before it
    // have left in an earlier beat in every case.
    if (spoil != '0) begin
      if (word_beat) begin
        beats[word_slot].own.spoil     = spoil;
        beats[word_slot].own.spoil_buf = spoil_buf;
      end else begin
        beats[0].own.spoil     = spoil;
        beats[0].own.spoil_buf = spoil_buf;
        if (beat_count == 0) begin
          beat_count = 2'd1;
        end
      end
    end
  end

  // ==========================================================================
  // SHARE HISTORY
  // ==========================================================================
  // A home barrel link follows the words of each open share by buffer, for
  // the ties and possible partners around each hit (algorithm note,
  // "Candidates that a neighbor copies"). A term that needs a word still to
  // come is sent later as a spoil of the hit, so that no hit waits.
  if (Own) begin : gen_own
    localparam int unsigned CountW = 4;  // words of the share, held at 9
    localparam int unsigned TailW = 8;

    own_limits_t [NumBanksCfg-1:0] limits;

    phi_t [NumBufs-1:0] last_lead_q;
    phi_t [NumBufs-1:0] last_trail_q;
    logic [NumBufs-1:0][2:0] last_module_q;
    logic [NumBufs-1:0][ZSegW-1:0] last_zseg_q;
    logic [NumBufs-1:0] last_row_q;
    logic [NumBufs-1:0] above_q;  // last word lies strictly above the one before
    logic [NumBufs-1:0] single_q;  // last word is not the second of a pair
    logic [NumBufs-1:0][CountW-1:0] count_q;
    logic [NumBufs-1:0][CountW-1:0] count_d;
    logic [NumBufs-1:0][TailW-1:0] tail_q;  // words that start a hit, newest in bit 0
    logic [NumBufs-1:0][TailW-1:0] tail_d;
    logic [NumBufs-1:0] clean_q;
    logic [NumBufs-1:0] clean_d;
    buf_t share;
    logic any;
    logic above;
    logic ties_none;  // lead not below the last word's
    logic could_pair;

    for (genvar bank = 0; bank < NumBanksCfg; bank++) begin : gen_limits
      assign limits[bank] = params_i[bank][ParamW-1-:$bits(own_limits_t)];
    end

    assign share = edge_q.data.buffer;
    assign spoil_buf = share;
    assign any = count_q[share] != '0;
    assign above = !any || (edge_q.lead > last_lead_q[share]);
    assign ties_none = !any || (edge_q.lead >= last_lead_q[share]);
    assign could_pair = any
                     && (last_module_q[share] == edge_q.module_id[2:0])
                     && (last_zseg_q[share] == edge_q.zseg)
                     && (last_row_q[share] != edge_q.row)
                     && (last_lead_q[share] < last_trail_q[share])
                     && (last_lead_q[share] < edge_q.trail)
                     && (edge_q.lead < last_trail_q[share])
                     && (edge_q.lead < edge_q.trail);

    assign word_above = above;
    assign word_post = above && !could_pair;

    always_comb begin
      own_limit_t lead;
      own_limit_t trail;
      lead           = own_limit_t'({2'b00, edge_q.data.hit.lead});
      trail          = own_limit_t'({2'b00, edge_q.data.hit.trail});
      word_own.pre   = (!any || above_q[share]) && word_post;
      word_own.early = count_q[share] < CountW'(MaxNbr);
      word_own.left  = lead < limits[edge_q.bank].left;
      word_own.right = lead >= limits[edge_q.bank].right;
      word_own.pair  = trail >= limits[edge_q.bank].pair;
    end

    // Which hits of the share a word spoils depends on how the word before
    // it ended up: still pending, sent alone already, or merged.
    always_comb begin
      logic two;
      two   = count_q[share] >= CountW'(2);
      spoil = '0;
      if (edge_valid_q && any) begin
        if (pend_same) begin
          spoil[0] = two && !above;
        end else if (single_q[share]) begin
          spoil[0] = !word_post;
          spoil[1] = two && !above;
        end else begin
          spoil[0] = !word_post;
        end
      end
    end

    always_comb begin
      count_d = count_q;
      tail_d  = tail_q;
      clean_d = clean_q;
      if (edge_valid_q) begin
        if (count_q[share] != CountW'(MaxNbr + 1)) begin
          count_d[share] = count_q[share] + 1'b1;
        end
        tail_d[share]  = {tail_q[share][TailW-2:0], !merges};
        clean_d[share] = clean_q[share] && ties_none;
      end
      // An end without its TLAST word was forced, came on a dropped word or
      // waited in the ingest, so the share can miss words the neighbor lists.
      end_clean = clean_d[edge_end_q.buffer] && edge_end_q.after_word;
      end_tail  = 4'($countones(tail_d[edge_end_q.buffer]));
      if (edge_end_valid_q) begin
        count_d[edge_end_q.buffer] = '0;
        tail_d[edge_end_q.buffer]  = '0;
        clean_d[edge_end_q.buffer] = 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q <= '0;
        tail_q  <= '0;
        clean_q <= '1;
      end else begin
        count_q <= count_d;
        tail_q  <= tail_d;
        clean_q <= clean_d;
      end
    end

    always_ff @(posedge clk_i) begin
      if (edge_valid_q) begin
        last_lead_q[share]   <= edge_q.lead;
        last_trail_q[share]  <= edge_q.trail;
        last_module_q[share] <= edge_q.module_id[2:0];
        last_zseg_q[share]   <= edge_q.zseg;
        last_row_q[share]    <= edge_q.row;
        above_q[share]       <= above;
        single_q[share]      <= !merges;
      end
    end

    `WAC_ASSERT_NEVER(EndBesideOwnWord,
                      end_first && edge_valid_q && (edge_end_q.buffer == edge_q.data.buffer))
  end else begin : gen_no_own
    assign word_own   = '0;
    assign word_above = 1'b0;
    assign word_post  = 1'b0;
    assign spoil      = '0;
    assign spoil_buf  = '0;
    assign end_clean  = 1'b0;
    assign end_tail   = '0;
  end

  // Two beats in one cycle come from a TLAST word that does not merge, or from
  // a bare end next to a cluster of the other open share. Beats past the one
  // sent wait in the spill registers, oldest first.
  always_comb begin
    for (int i = 0; i < SpillDepth; i++) begin
      spill_full[i] = spill_q[i].valid || spill_q[i].last || (spill_q[i].own.spoil != '0);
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
