// Candidate FIFO with two writes per cycle, banked by write-pointer parity.
`include "wac_assert.svh"

module wac_cand_fifo
  import wac_pkg::*;
#(
    parameter int unsigned Depth = 128
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic  [1:0] push_i,   // push 0 is earlier in candidate order
    input  cand_t [1:0] data_i,
    output logic        valid_o,
    output cand_t       data_o,
    input  logic        ready_i
);

  localparam int unsigned BankWords = Depth / 2;
  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned BankAddrW = $clog2(BankWords);
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned Width = $bits(cand_t);
  localparam int unsigned OutDepth = 2;

  typedef logic [PtrW-1:0] ptr_t;
  typedef logic [CountW-1:0] count_t;

  // ==========================================================================
  // WRITE SIDE
  // ==========================================================================
  ptr_t                        wr_ptr_q;
  ptr_t                        rd_ptr_q;
  count_t                      count_q;
  logic   [1:0]                push_count;
  cand_t                       first;
  logic   [1:0]                wen;
  logic   [1:0][BankAddrW-1:0] waddr;
  cand_t  [1:0]                wdata;

  assign push_count = 2'(push_i[0]) + 2'(push_i[1]);
  assign first      = push_i[0] ? data_i[0] : data_i[1];

  always_comb begin
    ptr_t next_ptr;
    next_ptr = wr_ptr_q + ptr_t'(1);
    for (int bank = 0; bank < 2; bank++) begin
      if (wr_ptr_q[0] == bank[0]) begin
        wen[bank]   = push_count != 2'd0;
        waddr[bank] = BankAddrW'(wr_ptr_q >> 1);
        wdata[bank] = first;
      end else begin
        wen[bank]   = push_count == 2'd2;
        waddr[bank] = BankAddrW'(next_ptr >> 1);
        wdata[bank] = data_i[1];
      end
    end
  end

  // ==========================================================================
  // READ SIDE
  // ==========================================================================
  // Reads are issued ahead into a two-entry output buffer, so a candidate
  // can leave every cycle despite the one-cycle RAM read.
  logic                 pop;
  logic                 issue;
  logic                 in_flight_q;
  logic                 rd_bank_q;
  logic  [         1:0] out_count_q;
  logic                 out_head_q;
  cand_t [OutDepth-1:0] out_q;
  cand_t [         1:0] rdata;

  assign pop   = valid_o && ready_i;
  assign issue = (count_q != '0) && ((2'(out_count_q) + 2'(in_flight_q) - 2'(pop)) < 2'(OutDepth));

  for (genvar bank = 0; bank < 2; bank++) begin : gen_bank
    logic ren;

    assign ren = issue && (rd_ptr_q[0] == bank[0]);

    wac_ram_1r1w #(
        .Depth(BankWords),
        .Width(Width)
    ) u_ram (
        .clk_i  (clk_i),
        .wen_i  (wen[bank]),
        .waddr_i(waddr[bank]),
        .wdata_i(wdata[bank]),
        .ren_i  (ren),
        .raddr_i(BankAddrW'(rd_ptr_q >> 1)),
        .rdata_o(rdata[bank])
    );
  end

  // OUTPUT BUFFER
  always_ff @(posedge clk_i) begin
    if (in_flight_q) begin
      out_q[out_head_q^out_count_q[0]] <= rdata[rd_bank_q];
    end
  end

  assign valid_o = out_count_q != 2'd0;
  assign data_o  = out_q[out_head_q];

  // ==========================================================================
  // POINTERS AND COUNTS
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q    <= '0;
      rd_ptr_q    <= '0;
      count_q     <= '0;
      in_flight_q <= 1'b0;
      rd_bank_q   <= 1'b0;
      out_count_q <= '0;
      out_head_q  <= 1'b0;
    end else begin
      wr_ptr_q    <= wr_ptr_q + ptr_t'(push_count);
      rd_ptr_q    <= rd_ptr_q + ptr_t'(issue);
      count_q     <= count_q + count_t'(push_count) - count_t'(issue);
      in_flight_q <= issue;
      rd_bank_q   <= rd_ptr_q[0];
      out_count_q <= out_count_q + 2'(in_flight_q) - 2'(pop);
      out_head_q  <= out_head_q ^ pop;
    end
  end

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
  `WAC_ASSERT(
      FifoNoOverflow,
      (CountW + 1)'(count_q) + (CountW + 1)'(push_count) <= (CountW + 1)'(Depth) + (CountW + 1)'(issue))
  `WAC_ASSERT_NEVER(FifoNoUnderflow, issue && (count_q == '0))
  `WAC_ASSERT(FifoOutBound, out_count_q <= 2'(OutDepth))
  `WAC_ASSERT(FifoHoldWhileStalled, valid_o && !ready_i |=> valid_o && $stable(data_o))
  `WAC_ASSERT_KNOWN(FifoValidKnown, valid_o)

endmodule
