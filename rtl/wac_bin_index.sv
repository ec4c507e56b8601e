// Phi-bin counts of one run, turned in place into the address index.
module wac_bin_index
  import wac_pkg::*;
#(
    parameter int unsigned NumInc = 3,
    // An entry holds a run address less the run's base, at most RunMax.
    parameter int unsigned EntryW = $clog2(RunMax + 1)
) (
    input  logic                                               clk_i,
    // The assertions sample rst_ni as well, which Verilator reports as a
    // synchronous use of an asynchronous reset.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                               rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  buf_strobe_t                                        open_i,
    input  logic        [ NumInc-1:0]                          inc_valid_i,
    input  buf_t        [ NumInc-1:0]                          inc_buf_i,
    input  bin_t        [ NumInc-1:0]                          inc_bin_i,
    input  buf_strobe_t                                        index_i,
    input  logic        [NumBufs-1:0][ EntryW-1:0]             start_i,
    output logic        [NumBufs-1:0][NumBins-1:0][EntryW-1:0] idx_o,
    output logic        [NumBufs-1:0]                          sealed_o,
    output logic        [NumBufs-1:0]                          ready_o
);

  `include "wac_assert.svh"

  localparam int unsigned ChunkBins = 16;
  localparam int unsigned NumChunks = NumBins / ChunkBins;
  localparam int unsigned ChunkW = $clog2(NumChunks);
  localparam int unsigned ScanLevels = $clog2(ChunkBins) + 1;
  localparam int unsigned IncW = $clog2(NumInc + 1);

  typedef logic [EntryW-1:0] entry_t;

  // Each entry holds a bin count until the build passes its chunk, and
  // idx(bin) afterwards.
  typedef entry_t [ChunkBins-1:0] chunk_t;

  chunk_t [NumBufs-1:0][NumChunks-1:0] bins_q;
  chunk_t [NumBufs-1:0][NumChunks-1:0] bins_d;

  logic                                build_q;
  logic   [ ChunkW-1:0]                chunk_q;
  buf_t                                build_buf_q;
  entry_t                              base_q;
  logic   [NumBufs-1:0]                sealed_q;
  logic   [NumBufs-1:0]                ready_q;

  logic                                scan_active;
  logic   [ ChunkW-1:0]                scan_chunk;
  buf_t                                scan_buf;
  entry_t                              scan_base;
  entry_t [ChunkBins:0]                scan;
  chunk_t                              scan_counts;

  // ==========================================================================
  // PREFIX SCAN
  // ==========================================================================
  // The first chunk is taken in the strobe cycle itself, so the eight chunks
  // finish in time for S_SEED.
  always_comb begin
    scan_active = index_i.valid || build_q;
    scan_chunk  = index_i.valid ? '0 : chunk_q;
    scan_buf    = index_i.valid ? index_i.buffer : build_buf_q;
    scan_base   = index_i.valid ? start_i[index_i.buffer] : base_q;
  end

  // The chunk is picked whole, because a read per bin at a computed index
  // elaborates into one wide shifter for every bin. The strobe selects only
  // between chunk 0 of its buffer and the chunk of a running build, which
  // keeps the strobe off the wide multiplexer.
  assign scan_counts = index_i.valid ? bins_q[index_i.buffer][0] : bins_q[build_buf_q][chunk_q];

  // Inclusive scan of {base, count[0], ..., count[15]}: entry k is idx of the
  // chunk's bin k, and entry 16 is the base of the next chunk.
  always_comb begin
    entry_t [ScanLevels:0][ChunkBins:0] level;

    level       = '0;
    level[0][0] = scan_base;
    for (int unsigned k = 1; k <= ChunkBins; k++) begin
      level[0][k] = scan_counts[k-1];
    end
    for (int unsigned step = 0; step < ScanLevels; step++) begin
      for (int unsigned k = 0; k <= ChunkBins; k++) begin
        level[step+1][k] = level[step][k];
        if (k >= (1 << step)) begin
          level[step+1][k] = level[step][k] + level[step][k-(1<<step)];
        end
      end
    end
    scan = level[ScanLevels];
  end

  // ==========================================================================
  // COUNTS
  // ==========================================================================
  // Every entry has its own write select, so the scan and the clear need no
  // write at a computed index.
  logic [NumInc-1:0][NumBufs-1:0] inc_hit;
  logic [NumInc-1:0][NumBins-1:0] inc_onehot;

  always_comb begin
    for (int unsigned source = 0; source < NumInc; source++) begin
      inc_onehot[source] = NumBins'(1) << inc_bin_i[source];
      for (int unsigned buffer = 0; buffer < NumBufs; buffer++) begin
        inc_hit[source][buffer] = inc_valid_i[source] && (inc_buf_i[source] == buf_t'(buffer));
      end
    end
  end

  always_comb begin
    for (int unsigned buffer = 0; buffer < NumBufs; buffer++) begin
      for (int unsigned chunk = 0; chunk < NumChunks; chunk++) begin
        logic scan_here;
        logic clear_here;
        scan_here  = scan_active && (scan_buf == buf_t'(buffer)) && (scan_chunk == ChunkW'(chunk));
        clear_here = open_i.valid && (open_i.buffer == buf_t'(buffer));

        for (int unsigned k = 0; k < ChunkBins; k++) begin
          logic [IncW-1:0] inc;
          inc = '0;
          for (int unsigned source = 0; source < NumInc; source++) begin
            inc = inc + IncW'(inc_hit[source][buffer] && inc_onehot[source][ChunkBins*chunk+k]);
          end

          if (clear_here) begin
            bins_d[buffer][chunk][k] = '0;
          end else if (scan_here) begin
            bins_d[buffer][chunk][k] = scan[k];
          end else begin
            bins_d[buffer][chunk][k] = bins_q[buffer][chunk][k] + entry_t'(inc);
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    bins_q <= bins_d;
  end

  // ==========================================================================
  // BUILD CONTROL
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      build_q     <= 1'b0;
      chunk_q     <= '0;
      build_buf_q <= '0;
      base_q      <= '0;
      sealed_q    <= '0;
      ready_q     <= '0;
    end else begin
      if (scan_active) begin
        build_q     <= (scan_chunk != ChunkW'(NumChunks - 1));
        chunk_q     <= scan_chunk + 1'b1;
        build_buf_q <= scan_buf;
        base_q      <= scan[ChunkBins];
      end
      if (index_i.valid) begin
        sealed_q[index_i.buffer] <= 1'b1;
      end
      if (scan_active && (scan_chunk == ChunkW'(NumChunks - 1))) begin
        ready_q[scan_buf] <= 1'b1;
      end
      if (open_i.valid) begin
        sealed_q[open_i.buffer] <= 1'b0;
        ready_q[open_i.buffer]  <= 1'b0;
      end
    end
  end

  assign idx_o    = bins_q;
  assign sealed_o = sealed_q;
  assign ready_o  = ready_q;

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
  `WAC_ASSERT_NEVER(IndexWhileBuilding, index_i.valid && build_q)
  `WAC_ASSERT_NEVER(IndexBufferRange, index_i.valid && (index_i.buffer >= buf_t'(NumBufs)))
  `WAC_ASSERT_NEVER(OpenBufferRange, open_i.valid && (open_i.buffer >= buf_t'(NumBufs)))
  `WAC_ASSERT_NEVER(OpenWhileBuilding, open_i.valid && scan_active && (open_i.buffer == scan_buf))
  `WAC_ASSERT_NEVER(IndexTwice, index_i.valid && sealed_q[index_i.buffer])
  `WAC_ASSERT_NEVER(BaseOverRun, scan_active && (scan[ChunkBins] > entry_t'(RunMax)))

  for (genvar source = 0; source < NumInc; source++) begin : gen_inc_check
    `WAC_ASSERT_NEVER(CountAfterSeal,
                      inc_valid_i[source] && (sealed_q[inc_buf_i[source]]
                      || (index_i.valid && (index_i.buffer == inc_buf_i[source]))))
  end

endmodule
