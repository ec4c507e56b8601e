// Hit store: phi-sorted layer runs in three event buffers, with the bin index and read copies.
module wac_hit_store
  import wac_pkg::*;
(
    input  logic                                         clk_i,
    // The assertions sample rst_ni as well, which Verilator reports as a
    // synchronous use of an asynchronous reset.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                         rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  ef_out_t      [  NumLinks-1:0]                hit_i,
    input  buf_strobe_t                                  evt_open_i,
    input  buf_strobe_t                                  index_i,
    output run_t         [   NumBufs-1:0][NumLayers-1:0] run_o,
    // Lookups use only the bin bits of a phi value.
    /* verilator lint_off UNUSEDSIGNAL */
    input  road_req_t    [           1:0][NumLayers-1:0] road_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output road_rsp_t    [           1:0][NumLayers-1:0] road_rsp_o,
    // A range lookup reads the bin bits of its phi limits alone.
    /* verilator lint_off UNUSEDSIGNAL */
    input  range_req_t   [ NumRanges-1:0]                range_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output range_rsp_t   [ NumRanges-1:0]                range_rsp_o,
    input  quad_req_t    [NumSgQuads-1:0]                quad_req_i,
    output quad_t        [NumSgQuads-1:0]                quad_rsp_o,
    output flag_report_t                                 flag_o,
    output cnt_inc_t                                     cnt_inc_o
);

  `include "wac_assert.svh"

  localparam int unsigned RamAddrW = $clog2(NumBufs * BankDepth);
  localparam int unsigned NumSlots = 2;
  localparam int unsigned NumStreams = 3;

  function automatic int unsigned copy_layer(int unsigned copy);
    case (copy)
      SgCopyP0Inner, SgCopyP2Inner: return 0;
      SgCopyP1Inner:                return 1;
      SgCopyAnchorB:                return 4;
      default:                      return 5;
    endcase
  endfunction

  // Range port n serves the inner layer of pair n.
  function automatic int unsigned range_layer(int unsigned port);
    return (port == int'(PairP1)) ? 1 : 0;
  endfunction

  // The bin is picked in every buffer before the buffer is, which takes a
  // quarter fewer multiplexers than picking the buffer's whole index first.
  function automatic hit_addr_t index_lookup(hit_addr_t [NumBufs-1:0][NumBins-1:0] layer_idx,
                                             buf_t buffer, hit_addr_t stop, logic [BinW:0] bin);
    hit_addr_t [NumBufs-1:0] entry;
    for (int unsigned index = 0; index < NumBufs; index++) begin
      entry[index] = layer_idx[index][bin[BinW-1:0]];
    end
    return bin[BinW] ? stop : entry[buffer];
  endfunction

  // ==========================================================================
  // LAYER STORES
  // ==========================================================================
  logic      [NumLayers-1:0][  NumBanks-1:0]               wr_en;
  logic      [NumLayers-1:0][  NumBanks-1:0][RamAddrW-1:0] wr_addr;
  hit_t      [NumLayers-1:0][  NumBanks-1:0]               wr_data;
  run_t      [NumLayers-1:0][   NumBufs-1:0]               layer_run;
  hit_addr_t [NumLayers-1:0][   NumBufs-1:0][ NumBins-1:0] idx;
  logic      [NumLayers-1:0][   NumBufs-1:0]               ready;
  logic      [NumLayers-1:0][NumStreams-1:0]               drop;
  seq_t      [NumLayers-1:0][NumStreams-1:0]               drop_seq;
  buf_t      [NumLayers-1:0][NumStreams-1:0]               drop_buf;

  for (genvar layer = 0; layer < NumLayers; layer++) begin : gen_layer
    wac_hit_layer #(
        .Layer   (layer_t'(layer)),
        .RamAddrW(RamAddrW)
    ) u_layer (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .home_i    (hit_i[layer]),
        .left_i    (hit_i[LinkLeft]),
        .right_i   (hit_i[LinkRight]),
        .open_i    (evt_open_i),
        .index_i   (index_i),
        .wr_en_o   (wr_en[layer]),
        .wr_addr_o (wr_addr[layer]),
        .wr_data_o (wr_data[layer]),
        .run_o     (layer_run[layer]),
        .idx_o     (idx[layer]),
        .ready_o   (ready[layer]),
        .drop_o    (drop[layer]),
        .drop_seq_o(drop_seq[layer]),
        .drop_buf_o(drop_buf[layer])
    );

    for (genvar buffer = 0; buffer < NumBufs; buffer++) begin : gen_run
      assign run_o[buffer][layer] = layer_run[layer][buffer];
    end
  end

  // ==========================================================================
  // ROAD READS
  // ==========================================================================
  // Request registered, then index lookup and bank read, then the rotation.
  logic [NumSlots-1:0][NumLayers-1:0] road_valid_q;
  buf_t [NumSlots-1:0][NumLayers-1:0] road_buf_q;
  bin_t [NumSlots-1:0][NumLayers-1:0] road_bin_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      road_valid_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < NumSlots; slot++) begin
        for (int unsigned layer = 0; layer < NumLayers; layer++) begin
          road_valid_q[slot][layer] <= road_req_i[slot][layer].valid;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      for (int unsigned layer = 0; layer < NumLayers; layer++) begin
        road_buf_q[slot][layer] <= road_req_i[slot][layer].buffer;
        road_bin_q[slot][layer] <= road_req_i[slot][layer].phi[PhiW-1:BinShift];
      end
    end
  end

  for (genvar slot = 0; slot < NumSlots; slot++) begin : gen_road_slot
    for (genvar layer = 0; layer < NumLayers; layer++) begin : gen_road_layer
      hit_addr_t base;
      hit_addr_t stop;

      assign stop = layer_run[layer][road_buf_q[slot][layer]].stop;
      assign base = index_lookup(
          idx[layer], road_buf_q[slot][layer], stop, {1'b0, road_bin_q[slot][layer]}
      );

      wac_hit_copy #(
          .RamAddrW(RamAddrW),
          .NumReads(RoadReads)
      ) u_road_copy (
          .clk_i     (clk_i),
          .rst_ni    (rst_ni),
          .wr_en_i   (wr_en[layer]),
          .wr_addr_i (wr_addr[layer]),
          .wr_data_i (wr_data[layer]),
          .rd_valid_i(road_valid_q[slot][layer]),
          .rd_buf_i  (road_buf_q[slot][layer]),
          .rd_addr_i (base),
          .rd_stop_i (stop),
          .valid_o   (road_rsp_o[slot][layer].valid),
          .base_o    (road_rsp_o[slot][layer].base),
          .hits_o    (road_rsp_o[slot][layer].hits)
      );
    end
  end

  // ==========================================================================
  // SEED-GENERATOR READS
  // ==========================================================================
  for (genvar copy = 0; copy < NumSgQuads; copy++) begin : gen_sg_copy
    localparam int unsigned CopyLayer = copy_layer(copy);

    wac_hit_copy #(
        .RamAddrW(RamAddrW),
        .NumReads(QuadReads)
    ) u_sg_copy (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .wr_en_i   (wr_en[CopyLayer]),
        .wr_addr_i (wr_addr[CopyLayer]),
        .wr_data_i (wr_data[CopyLayer]),
        .rd_valid_i(quad_req_i[copy].valid),
        .rd_buf_i  (quad_req_i[copy].buffer),
        .rd_addr_i (quad_req_i[copy].addr),
        .rd_stop_i (layer_run[CopyLayer][quad_req_i[copy].buffer].stop),
        .valid_o   (quad_rsp_o[copy].valid),
        .base_o    (quad_rsp_o[copy].base),
        .hits_o    (quad_rsp_o[copy].hits)
    );

    `WAC_ASSERT_NEVER(QuadBeforeIndex,
                      quad_req_i[copy].valid && !ready[CopyLayer][quad_req_i[copy].buffer])
  end

  for (genvar port = 0; port < NumRanges; port++) begin : gen_range
    localparam int unsigned RangeLayer = range_layer(port);

    range_req_t req;
    hit_addr_t  stop;
    range_rsp_t rsp_q;

    assign req  = range_req_i[port];
    assign stop = layer_run[RangeLayer][req.buffer].stop;

    always_ff @(posedge clk_i) begin
      rsp_q.start <= index_lookup(
          idx[RangeLayer], req.buffer, stop, {1'b0, req.lo[PhiW-1:BinShift]}
      );
      rsp_q.stop <= index_lookup(
          idx[RangeLayer], req.buffer, stop, {1'b0, req.hi[PhiW-1:BinShift]} + 1'b1
      );
    end

    assign range_rsp_o[port] = rsp_q;

    `WAC_ASSERT_NEVER(RangeBeforeIndex, req.valid && !ready[RangeLayer][req.buffer])
  end

  for (genvar slot = 0; slot < NumSlots; slot++) begin : gen_road_check
    for (genvar layer = 0; layer < NumLayers; layer++) begin : gen_layer
      `WAC_ASSERT_NEVER(
          RoadBeforeIndex,
          road_req_i[slot][layer].valid && !ready[layer][road_req_i[slot][layer].buffer])
    end
  end

  // ==========================================================================
  // ORDER ERRORS
  // ==========================================================================
  // Drops of one cycle can belong to two events, so each buffer keeps its own
  // pending report and one is sent per cycle, round robin.
  logic         [NumBufs-1:0] flag_pend_q;
  logic         [NumBufs-1:0] flag_pend_d;
  seq_t         [NumBufs-1:0] flag_seq_q;
  seq_t         [NumBufs-1:0] flag_seq_d;
  buf_t                       flag_ptr_q;
  buf_t                       flag_ptr_d;
  flag_report_t               flag_q;
  flag_report_t               flag_d;
  logic         [CntIncW-1:0] drop_count;
  logic         [CntIncW-1:0] drop_count_q;

  always_comb begin
    logic found;

    flag_pend_d = flag_pend_q;
    flag_seq_d  = flag_seq_q;
    flag_ptr_d  = flag_ptr_q;
    flag_d      = '0;
    found       = 1'b0;

    // The sum is one bit wider than a buffer number, so that pointer 2 plus
    // offset 2 does not wrap to 0 before the modulo correction.
    for (int unsigned offset = 0; offset < NumBufs; offset++) begin
      logic [$bits(buf_t):0] buffer;
      buf_t                  pick;
      buffer = {1'b0, flag_ptr_q} + ($bits(buf_t) + 1)'(offset);
      if (buffer >= ($bits(buf_t) + 1)'(NumBufs)) begin
        buffer = buffer - ($bits(buf_t) + 1)'(NumBufs);
      end
      pick = buf_t'(buffer);
      if (!found && flag_pend_q[pick]) begin
        found                  = 1'b1;
        flag_d.valid           = 1'b1;
        flag_d.seq             = flag_seq_q[pick];
        flag_d.flags.order_err = 1'b1;
        flag_pend_d[pick]      = 1'b0;
        flag_ptr_d             = (pick == buf_t'(NumBufs - 1)) ? '0 : pick + 1'b1;
      end
    end

    drop_count = '0;
    for (int unsigned layer = 0; layer < NumLayers; layer++) begin
      for (int unsigned stream = 0; stream < NumStreams; stream++) begin
        if (drop[layer][stream]) begin
          flag_pend_d[drop_buf[layer][stream]] = 1'b1;
          flag_seq_d[drop_buf[layer][stream]]  = drop_seq[layer][stream];
          drop_count                           = drop_count + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flag_pend_q  <= '0;
      flag_seq_q   <= '0;
      flag_ptr_q   <= '0;
      flag_q       <= '0;
      drop_count_q <= '0;
    end else begin
      flag_pend_q  <= flag_pend_d;
      flag_seq_q   <= flag_seq_d;
      flag_ptr_q   <= flag_ptr_d;
      flag_q       <= flag_d;
      drop_count_q <= drop_count;
    end
  end

  always_comb begin
    cnt_inc_o              = '0;
    cnt_inc_o[CntOrderErr] = drop_count_q;
  end

  assign flag_o = flag_q;

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
  `WAC_ASSERT_NEVER(OpenAndIndexSameBuffer,
                    evt_open_i.valid && index_i.valid && (evt_open_i.buffer == index_i.buffer))
  `WAC_ASSERT_KNOWN(FlagKnown, flag_o.valid)
  `WAC_COVER(OrderErrorSeen, flag_o.valid)

`ifndef SYNTHESIS
  initial begin
    assert (RoadLatency == 3 && RangeLatency == 1 && QuadLatency == 2)
    else $fatal(1, "%m: read latencies in wac_pkg do not match the hit store pipeline");
  end
`endif

endmodule
