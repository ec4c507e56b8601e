// Hit store: barrel and disk runs in three event buffers, with bin indexes and read copies.
module wac_hit_store
  import wac_pkg::*;
(
    input  logic                                                        clk_i,
    // The assertions sample rst_ni as well, which Verilator reports as a
    // synchronous use of an asynchronous reset.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                                        rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  ef_out_t      [    NumLinks-1:0]                             hit_i,
    input  buf_strobe_t                                                 evt_open_i,
    input  logic         [NumDiskLinks-1:0]                             open_link_en_i,
    input  buf_strobe_t                                                 index_i,
    output run_t         [     NumBufs-1:0][NumLayers-1:0]              run_o,
    output run_t         [     NumBufs-1:0][ NumDisks-1:0][NumEnds-1:0] disk_run_o,
    // Lookups use only the bin bits of a phi value.
    /* verilator lint_off UNUSEDSIGNAL */
    input  road_req_t    [             1:0][NumLayers-1:0]              road_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output road_rsp_t    [             1:0][NumLayers-1:0]              road_rsp_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  road_req_t                                                   own_road_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output road_rsp_t                                                   own_road_rsp_o,
    // A range lookup reads the bin bits of its phi limits alone.
    /* verilator lint_off UNUSEDSIGNAL */
    input  range_req_t   [   NumRanges-1:0]                             range_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output range_rsp_t   [   NumRanges-1:0]                             range_rsp_o,
    input  quad_req_t    [  NumSgQuads-1:0]                             quad_req_i,
    output quad_t        [  NumSgQuads-1:0]                             quad_rsp_o,
    output home_lead_t   [     NumBufs-1:0][          1:0]              home_lead_o,
    output sure_t        [     NumBufs-1:0][NumLayers-1:0]              sure_o,
    output flag_report_t                                                flag_o,
    output cnt_inc_t                                                    cnt_inc_o
);

  `include "wac_assert.svh"

  localparam int unsigned RamAddrW = $clog2(NumBufs * BankDepthDisk);
  localparam int unsigned EntryW = $clog2(RunMax + 1);
  localparam int unsigned NumRuns = 3;
  localparam int unsigned NumSlots = 2;
  localparam int unsigned NumStreams = 6;
  localparam int unsigned StreamHome = 0;
  localparam int unsigned OwnLayer = NumLayers - 1;  // the ownership read of the disk track path

  typedef logic [EntryW-1:0] entry_t;
  typedef entry_t [NumRuns-1:0][NumBufs-1:0][NumBins-1:0] store_idx_t;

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

  // The bin is picked in every buffer and run before the buffer and run are,
  // which takes fewer multiplexers than picking a whole index first. Store 0
  // has its barrel run only. Disk entries count from the disk region's base.
  function automatic hit_addr_t index_lookup(store_idx_t store_idx, logic has_disk, run_e run,
                                             buf_t buffer, hit_addr_t stop, logic [BinW:0] bin);
    entry_t    [NumRuns-1:0][NumBufs-1:0] entry;
    run_e                                 pick;
    hit_addr_t                            base;
    for (int unsigned index = 0; index < NumRuns; index++) begin
      for (int unsigned slot = 0; slot < NumBufs; slot++) begin
        entry[index][slot] = store_idx[index][slot][bin[BinW-1:0]];
      end
    end
    pick = has_disk ? run : RunBarrel;
    base = (pick == RunBarrel) ? '0 : hit_addr_t'(DiskBase);
    return bin[BinW] ? stop : base + hit_addr_t'(entry[pick][buffer]);
  endfunction

  // ends[.][0] is the negative end and ends[.][1] the positive one
  function automatic hit_addr_t run_stop(
      run_t [NumBufs-1:0] barrel, run_t [NumBufs-1:0][NumEnds-1:0] ends, run_e run, buf_t buffer);
    case (run)
      RunMinus: return ends[buffer][0].stop;
      RunPlus:  return ends[buffer][1].stop;
      default:  return barrel[buffer].stop;
    endcase
  endfunction

  // ==========================================================================
  // STORES
  // ==========================================================================
  // Store j takes barrel layer j and, for j = 1 to 5, disk 5 - j.
  logic       [NumLayers-1:0][  NumBanks-1:0]               wr_en;
  logic       [NumLayers-1:0][  NumBanks-1:0][RamAddrW-1:0] wr_addr;
  hit_t       [NumLayers-1:0][  NumBanks-1:0]               wr_data;
  hit_t       [NumLayers-1:0][  NumBanks-1:0]               wr_last;
  run_t       [NumLayers-1:0][   NumBufs-1:0]               layer_run;
  run_t       [NumLayers-1:0][   NumBufs-1:0][ NumEnds-1:0] layer_disk_run;
  store_idx_t [NumLayers-1:0]                               idx;
  logic       [NumLayers-1:0][   NumBufs-1:0]               ready;
  logic       [NumLayers-1:0][NumStreams-1:0]               drop;
  seq_t       [NumLayers-1:0][NumStreams-1:0]               drop_seq;
  buf_t       [NumLayers-1:0][NumStreams-1:0]               drop_buf;

  for (genvar layer = 0; layer < NumLayers; layer++) begin : gen_layer
    localparam bit HasDisk = layer != 0;
    localparam int unsigned DiskLink = LinkDisk0 + NumLayers - 1 - layer;

    ef_out_t disk_home;
    ef_out_t disk_left;
    ef_out_t disk_right;
    logic [2:0] disk_en;

    if (HasDisk) begin : gen_disk_links
      assign disk_home = hit_i[DiskLink];
      assign disk_left = hit_i[LinkDiskLeft];
      assign disk_right = hit_i[LinkDiskRight];
      assign disk_en = {
        open_link_en_i[LinkDiskRight-LinkDisk0],
        open_link_en_i[LinkDiskLeft-LinkDisk0],
        open_link_en_i[DiskLink-LinkDisk0]
      };
    end else begin : gen_no_disk_links
      assign disk_home  = '0;
      assign disk_left  = '0;
      assign disk_right = '0;
      assign disk_en    = '0;
    end

    wac_hit_layer #(
        .Layer   (layer_t'(layer)),
        .RamAddrW(RamAddrW)
    ) u_layer (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .home_i      (hit_i[layer]),
        .left_i      (hit_i[LinkLeft]),
        .right_i     (hit_i[LinkRight]),
        .disk_home_i (disk_home),
        .disk_left_i (disk_left),
        .disk_right_i(disk_right),
        .disk_en_i   (disk_en),
        .open_i      (evt_open_i),
        .index_i     (index_i),
        .wr_en_o     (wr_en[layer]),
        .wr_addr_o   (wr_addr[layer]),
        .wr_data_o   (wr_data[layer]),
        .wr_last_o   (wr_last[layer]),
        .run_o       (layer_run[layer]),
        .disk_run_o  (layer_disk_run[layer]),
        .idx_o       (idx[layer]),
        .ready_o     (ready[layer]),
        .drop_o      (drop[layer]),
        .drop_seq_o  (drop_seq[layer]),
        .drop_buf_o  (drop_buf[layer])
    );

    for (genvar buffer = 0; buffer < NumBufs; buffer++) begin : gen_run
      assign run_o[buffer][layer] = layer_run[layer][buffer];
      // The port numbers the ends by end_minus, the reverse of the layer's
      // own order.
      if (HasDisk) begin : gen_disk_run
        assign disk_run_o[buffer][NumLayers-1-layer][0] = layer_disk_run[layer][buffer][1];
        assign disk_run_o[buffer][NumLayers-1-layer][1] = layer_disk_run[layer][buffer][0];
      end
    end
  end

  // ==========================================================================
  // HOME LEADS
  // ==========================================================================
  // Stores 0 and 1 keep the leads of their home hits at run addresses 15 and
  // home_end - 8 in flops beside the macros.
  for (genvar layer = 0; layer < 2; layer++) begin : gen_lead
    home_lead_t [NumBufs-1:0] lead;

    wac_hit_lead #(
        .RamAddrW(RamAddrW),
        .BufDepth((layer == 0) ? BankDepth : BankDepthDisk)
    ) u_lead (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .wr_data_i(wr_data[layer]),
        .run_i    (layer_run[layer]),
        .wr_en_i  (wr_en[layer]),
        .wr_addr_i(wr_addr[layer]),
        .lead_o   (lead)
    );

    for (genvar buffer = 0; buffer < NumBufs; buffer++) begin : gen_buffer
      assign home_lead_o[buffer][layer] = lead[buffer];
    end
  end

  // ==========================================================================
  // CERTAIN HOLDS
  // ==========================================================================
  for (genvar layer = 0; layer < NumLayers; layer++) begin : gen_sure
    sure_t [NumBufs-1:0] sure;

    wac_hit_sure u_sure (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .home_i(hit_i[layer]),
        .drop_i(drop[layer][StreamHome]),
        .run_i (layer_run[layer]),
        .open_i(evt_open_i),
        .sure_o(sure)
    );

    for (genvar buffer = 0; buffer < NumBufs; buffer++) begin : gen_buffer
      assign sure_o[buffer][layer] = sure[buffer];
    end
  end

  // ==========================================================================
  // ROAD READS
  // ==========================================================================
  // Request registered, then index lookup and bank read, then the rotation.
  // Slot 2 of layer 5 is the ownership read of the disk track path, which
  // has a port of its own.
  localparam int unsigned NumRoadCopies = NumSlots + 1;

  road_req_t [NumRoadCopies-1:0][NumLayers-1:0] road_req;
  road_rsp_t [NumRoadCopies-1:0][NumLayers-1:0] road_rsp;
  logic      [NumRoadCopies-1:0][NumLayers-1:0] road_valid_q;
  buf_t      [NumRoadCopies-1:0][NumLayers-1:0] road_buf_q;
  run_e      [NumRoadCopies-1:0][NumLayers-1:0] road_run_q;
  bin_t      [NumRoadCopies-1:0][NumLayers-1:0] road_bin_q;

  always_comb begin
    road_req = '0;
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      road_req[slot] = road_req_i[slot];
    end
    road_req[NumSlots][OwnLayer] = own_road_req_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      road_valid_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < NumRoadCopies; slot++) begin
        for (int unsigned layer = 0; layer < NumLayers; layer++) begin
          road_valid_q[slot][layer] <= road_req[slot][layer].valid;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned slot = 0; slot < NumRoadCopies; slot++) begin
      for (int unsigned layer = 0; layer < NumLayers; layer++) begin
        road_buf_q[slot][layer] <= road_req[slot][layer].buffer;
        road_run_q[slot][layer] <= road_req[slot][layer].run;
        road_bin_q[slot][layer] <= road_req[slot][layer].phi[PhiW-1:BinShift];
      end
    end
  end

  for (genvar slot = 0; slot < NumRoadCopies; slot++) begin : gen_road_slot
    for (genvar layer = 0; layer < NumLayers; layer++) begin : gen_road_layer
      localparam bit HasDisk = layer != 0;

      if (slot < NumSlots || layer == OwnLayer) begin : gen_copy
        hit_addr_t base;
        hit_addr_t stop;

        assign stop = run_stop(
            layer_run[layer],
            layer_disk_run[layer],
            road_run_q[slot][layer],
            road_buf_q[slot][layer]
        );
        assign base = index_lookup(
            idx[layer],
            HasDisk,
            road_run_q[slot][layer],
            road_buf_q[slot][layer],
            stop,
            {
              1'b0, road_bin_q[slot][layer]
            }
        );

        wac_hit_copy #(
            .RamAddrW(RamAddrW),
            .NumReads(RoadReads),
            .BufDepth(HasDisk ? BankDepthDisk : BankDepth),
            .DiskRuns(HasDisk)
        ) u_road_copy (
            .clk_i      (clk_i),
            .rst_ni     (rst_ni),
            .wr_en_i    (wr_en[layer]),
            .wr_addr_i  (wr_addr[layer]),
            .wr_data_i  (wr_data[layer]),
            .wr_last_i  (wr_last[layer]),
            .rd_valid_i (road_valid_q[slot][layer]),
            .rd_buf_i   (road_buf_q[slot][layer]),
            .rd_mirror_i(road_run_q[slot][layer] == RunPlus),
            .rd_addr_i  (base),
            .rd_stop_i  (stop),
            .valid_o    (road_rsp[slot][layer].valid),
            .base_o     (road_rsp[slot][layer].base),
            .hits_o     (road_rsp[slot][layer].hits)
        );
      end else begin : gen_no_copy
        assign road_rsp[slot][layer] = '0;
      end
    end
  end

  for (genvar slot = 0; slot < NumSlots; slot++) begin : gen_road_out
    assign road_rsp_o[slot] = road_rsp[slot];
  end
  assign own_road_rsp_o = road_rsp[NumSlots][OwnLayer];

  // ==========================================================================
  // SEED-GENERATOR READS
  // ==========================================================================
  for (genvar copy = 0; copy < NumSgQuads; copy++) begin : gen_sg_copy
    localparam int unsigned CopyLayer = copy_layer(copy);
    localparam bit HasDisk = CopyLayer != 0;

    quad_req_t req;

    assign req = quad_req_i[copy];

    wac_hit_copy #(
        .RamAddrW(RamAddrW),
        .NumReads(QuadReads),
        .BufDepth(HasDisk ? BankDepthDisk : BankDepth),
        .DiskRuns(HasDisk)
    ) u_sg_copy (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .wr_en_i(wr_en[CopyLayer]),
        .wr_addr_i(wr_addr[CopyLayer]),
        .wr_data_i(wr_data[CopyLayer]),
        .wr_last_i(wr_last[CopyLayer]),
        .rd_valid_i(req.valid),
        .rd_buf_i(req.buffer),
        .rd_mirror_i(req.run == RunPlus),
        .rd_addr_i(req.addr),
        .rd_stop_i(run_stop(layer_run[CopyLayer], layer_disk_run[CopyLayer], req.run, req.buffer)),
        .valid_o(quad_rsp_o[copy].valid),
        .base_o(quad_rsp_o[copy].base),
        .hits_o(quad_rsp_o[copy].hits)
    );

    `WAC_ASSERT_NEVER(QuadBeforeIndex, req.valid && !ready[CopyLayer][req.buffer])
    `WAC_ASSERT_NEVER(QuadRunInStore,
                      req.valid && ((req.run > RunPlus) || (!HasDisk && (req.run != RunBarrel))))
  end

  for (genvar port = 0; port < NumRanges; port++) begin : gen_range
    localparam int unsigned RangeLayer = range_layer(port);
    localparam bit HasDisk = RangeLayer != 0;

    range_req_t req;
    hit_addr_t  stop;
    range_rsp_t rsp_q;

    assign req  = range_req_i[port];
    assign stop = run_stop(layer_run[RangeLayer], layer_disk_run[RangeLayer], req.run, req.buffer);

    always_ff @(posedge clk_i) begin
      rsp_q.start <= index_lookup(
          idx[RangeLayer], HasDisk, req.run, req.buffer, stop, {1'b0, req.lo[PhiW-1:BinShift]}
      );
      rsp_q.stop <= index_lookup(
          idx[RangeLayer],
          HasDisk,
          req.run,
          req.buffer,
          stop,
          {1'b0, req.hi[PhiW-1:BinShift]} + 1'b1
      );
    end

    assign range_rsp_o[port] = rsp_q;

    `WAC_ASSERT_NEVER(RangeBeforeIndex, req.valid && !ready[RangeLayer][req.buffer])
    `WAC_ASSERT_NEVER(RangeRunInStore,
                      req.valid && ((req.run > RunPlus) || (!HasDisk && (req.run != RunBarrel))))
  end

  for (genvar slot = 0; slot < NumRoadCopies; slot++) begin : gen_road_check
    for (genvar layer = 0; layer < NumLayers; layer++) begin : gen_layer
      `WAC_ASSERT_NEVER(RoadBeforeIndex,
                        road_req[slot][layer].valid && !ready[layer][road_req[slot][layer].buffer])
      `WAC_ASSERT_NEVER(RoadRunInStore,
                        road_req[slot][layer].valid && ((road_req[slot][layer].run > RunPlus)
                        || ((layer == 0) && (road_req[slot][layer].run != RunBarrel))))
    end
  end

  // ==========================================================================
  // ORDER ERRORS
  // ==========================================================================
  // Drops of one cycle can belong to two events, so each buffer keeps its own
  // pending report and one is sent per cycle, round robin.
  logic         [  NumBufs-1:0]                 flag_pend_q;
  logic         [  NumBufs-1:0]                 flag_pend_d;
  seq_t         [  NumBufs-1:0]                 flag_seq_q;
  seq_t         [  NumBufs-1:0]                 flag_seq_d;
  buf_t                                         flag_ptr_q;
  buf_t                                         flag_ptr_d;
  flag_report_t                                 flag_q;
  flag_report_t                                 flag_d;
  logic         [  CntIncW-1:0]                 drop_count;
  logic         [  CntIncW-1:0]                 drop_count_q;
  logic         [NumLayers-1:0][NumStreams-1:0] drop_q;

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

    for (int unsigned layer = 0; layer < NumLayers; layer++) begin
      for (int unsigned stream = 0; stream < NumStreams; stream++) begin
        if (drop[layer][stream]) begin
          flag_pend_d[drop_buf[layer][stream]] = 1'b1;
          flag_seq_d[drop_buf[layer][stream]]  = drop_seq[layer][stream];
        end
      end
    end
  end

  // The drops are counted a cycle after the order check, because the check
  // and a 36-input sum do not fit in one cycle.
  assign drop_count = CntIncW'($countones(drop_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flag_pend_q  <= '0;
      flag_seq_q   <= '0;
      flag_ptr_q   <= '0;
      flag_q       <= '0;
      drop_q       <= '0;
      drop_count_q <= '0;
    end else begin
      flag_pend_q  <= flag_pend_d;
      flag_seq_q   <= flag_seq_d;
      flag_ptr_q   <= flag_ptr_d;
      flag_q       <= flag_d;
      drop_q       <= drop;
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
