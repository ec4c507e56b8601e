// Open, sealed and ready life of each hit-store buffer in one layer's bin index.
`include "wac_formal.svh"

module wac_hit_buffers_props
  import wac_pkg::*;
#(
    parameter int unsigned ChunkW = 3
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input buf_strobe_t               open_i,
    input buf_strobe_t               index_i,
    input logic        [NumBufs-1:0] sealed_o,
    input logic        [NumBufs-1:0] ready_o,
    input logic                      build_q,
    input logic        [ ChunkW-1:0] chunk_q,
    input buf_t                      build_buf_q
);

  localparam int unsigned BuildCycles = 8;  // index strobe to ready
  localparam int unsigned ReadSpan = 88;  // index strobe at s + 88 to the end of reads at s + 176
  localparam int unsigned SinceW = 7;

  typedef enum logic [1:0] {
    BufIdle,
    BufFilling,
    BufIndexed
  } phase_e;

  typedef logic [SinceW-1:0] since_t;

  `WAC_FORMAL_RESET

  // ==========================================================================
  // BUFFER PHASES
  // ==========================================================================
  phase_e [NumBufs-1:0] phase_q;
  since_t [NumBufs-1:0] since_index_q;  // cycles since the buffer's index strobe, saturating
  since_t               since_any_q;  // cycles since any index strobe, saturating

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q       <= {NumBufs{BufIdle}};
      since_index_q <= '1;
      since_any_q   <= '1;
    end else begin
      since_any_q <= index_i.valid ? since_t'(1) : since_any_q + since_t'(since_any_q != '1);
      for (int unsigned b = 0; b < NumBufs; b++) begin
        since_index_q[b] <= since_index_q[b] + since_t'(since_index_q[b] != '1);
        if (open_i.valid && open_i.buffer == buf_t'(b)) begin
          phase_q[b] <= BufFilling;
        end
        if (index_i.valid && index_i.buffer == buf_t'(b)) begin
          phase_q[b]       <= BufIndexed;
          since_index_q[b] <= since_t'(1);
        end
      end
    end
  end

  // ==========================================================================
  // ENVIRONMENT
  // ==========================================================================
  // The event timer gives these strobe rules, see the test plan.
  // verilog_format: off
  `WAC_REQUIRE(OpenBufValid, open_i.valid -> open_i.buffer < buf_t'(NumBufs))
  `WAC_REQUIRE(IndexBufValid, index_i.valid -> index_i.buffer < buf_t'(NumBufs))
  `WAC_REQUIRE(OpenNotIndex, !(open_i.valid && index_i.valid && open_i.buffer == index_i.buffer))
  `WAC_REQUIRE(IndexAfterOpen, index_i.valid -> phase_q[index_i.buffer] == BufFilling)
  `WAC_REQUIRE(IndexSpacing, index_i.valid -> since_any_q > since_t'(BuildCycles))
  `WAC_REQUIRE(OpenAfterReads,
               open_i.valid -> phase_q[open_i.buffer] != BufIndexed
                               || since_index_q[open_i.buffer] >= since_t'(ReadSpan))

  // ==========================================================================
  // PROPERTIES
  // ==========================================================================
  for (genvar b = 0; b < NumBufs; b++) begin : gen_buffer
    `WAC_PROVE(UnsealedUntilIndex, phase_q[b] != BufIndexed -> !sealed_o[b] && !ready_o[b])
    `WAC_PROVE(SealedFromIndex, phase_q[b] == BufIndexed -> sealed_o[b])
    `WAC_PROVE(ReadyAfterBuild,
               phase_q[b] == BufIndexed -> ready_o[b] == (since_index_q[b] >= since_t'(BuildCycles)))
    `WAC_PROVE(BuildOfIndexed,
               build_q && build_buf_q == buf_t'(b)
                 -> phase_q[b] == BufIndexed && since_t'(chunk_q) == since_index_q[b])
    `WAC_PROVE(LatestIndex, since_any_q <= since_index_q[b])
    `WAC_PROVE(BuildRuns,
               phase_q[b] == BufIndexed && since_index_q[b] < since_t'(BuildCycles)
                 -> build_q && build_buf_q == buf_t'(b))
  end
  `WAC_PROVE(BuildOfLatest, build_q -> since_t'(chunk_q) == since_any_q)
  `WAC_PROVE(PhaseKnown, phase_q[0] != 2'd3 && phase_q[1] != 2'd3 && phase_q[2] != 2'd3)
  // verilog_format: on

endmodule

`ifndef WAC_GATE
bind wac_bin_index wac_hit_buffers_props u_hit_buffers_props (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .open_i     (open_i),
    .index_i    (index_i),
    .sealed_o   (sealed_o),
    .ready_o    (ready_o),
    .build_q    (build_q),
    .chunk_q    (chunk_q),
    .build_buf_q(build_buf_q)
);
`endif
