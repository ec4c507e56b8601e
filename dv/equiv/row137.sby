# Gold and gate edge formers of a home barrel link in one flattened miter.
# Row 137 changes the spoil of a hit that left before the next word of its
# share arrived. A home link sends each share's words without a word of
# another share between them, so when a word finds its share's history
# started, the share's last single word is still pending and that branch
# is never taken. The miter assumes this order on the edge stage and
# proves the two invariants that carry it, with the flops split so that
# opt merges the two copies' pipelines.
[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS --top row137_binding --libmap lib.map +incdir+gold gold/wac_pkg.sv row137_miter.sv
prep -flatten -top row137_miter
techmap t:$*ff*
opt -full

[files]
gold gold/rtl
gate gate/rtl

[file lib.map]
library gold_lib gold/wac_edge_former.sv;
library gate_lib gate/wac_edge_former.sv;

[file row137_miter.sv]
// The copies are connected by name, so that a port that leaves the edge
// former leaves its input here unused.
module row137_miter
  import wac_pkg::*;
#(
    localparam int unsigned ParamW = TolW + ZTolW + $bits(own_limits_t)
) (
    input logic                                                  clk_i,
    input logic                                                  rst_ni,
    input logic                                                  word_valid_i,
    input logic                                                  word_drop_i,
    input link_word_t                                            word_i,
    input logic                                                  word_end_i,
    input seq_t                                                  word_end_seq_i,
    input buf_t                                                  word_end_buf_i,
    input seq_t                                                  word_seq_i,
    input buf_t                                                  word_buf_i,
    input logic                                                  word_bank_i,
    input logic [NumBanksCfg-1:0][0:0][NumModules-1:0][$bits(geom_t)-1:0] geom_i,
    input logic [NumBanksCfg-1:0][ParamW-1:0]                    params_i
);

  ef_out_t [1:0] hit;

  wac_edge_former u_gold (
      .*,
      .hit_o(hit[0])
  );

  wac_edge_former u_gate (
      .*,
      .hit_o(hit[1])
  );

  // EDGE STAGE
  logic edge_word;
  buf_t edge_buf;
  seq_t edge_seq;
  logic end_valid;
  logic end_behind;
  buf_t end_buf;
  seq_t end_seq;

  assign edge_word  = u_gold.edge_valid_q;
  assign edge_buf   = u_gold.edge_q.data.buffer;
  assign edge_seq   = u_gold.edge_q.data.seq;
  assign end_valid  = u_gold.edge_end_valid_q;
  assign end_behind = u_gold.end_behind;
  assign end_buf    = u_gold.edge_end_q.buffer;
  assign end_seq    = u_gold.edge_end_q.seq;

  // SHARE ORDER
  // started_q[b] holds from a word of buffer b to the end of its share, and
  // current_q is the share of the latest word.
  logic [NumBufs-1:0] started_q;
  logic               current_valid_q;
  buf_t               current_buf_q;
  seq_t               current_seq_q;

  always_ff @(posedge clk_i) begin
    for (int b = 0; b < NumBufs; b++) begin
      started_q[b] <= (started_q[b] || (edge_word && (edge_buf == buf_t'(b))))
                   && !(end_valid && (end_buf == buf_t'(b)));
    end
    if (edge_word) begin
      current_valid_q <= 1'b1;
      current_buf_q   <= edge_buf;
      current_seq_q   <= edge_seq;
    end
  end

  // the share order, held by the design's history
  logic order_holds;
  always_comb begin
    order_holds = 1'b1;
    for (int b = 0; b < NumBufs; b++) begin
      order_holds &= started_q[b] == (u_gold.gen_own.count_q[b] != '0);
      order_holds &= u_gold.gen_own.count_q[b] <= 4'(MaxNbr + 1);
      if (started_q[b] && current_valid_q && (current_buf_q == buf_t'(b)) && u_gold.gen_own.single_q[b])
        order_holds &= u_gold.pend_valid_q && (u_gold.pend_q.data.seq == current_seq_q);
    end
  end

  // the state that the two copies do not share once opt has merged them
  logic copies_agree;
  assign copies_agree = (u_gold.gen_own.count_q == u_gate.gen_own.count_q)
                     && (u_gold.gen_own.tail_q == u_gate.gen_own.tail_q)
                     && (u_gold.gen_own.clean_q == u_gate.gen_own.clean_q)
                     && (u_gold.gen_own.last_lead_q == u_gate.gen_own.last_lead_q)
                     && (u_gold.gen_own.last_trail_q == u_gate.gen_own.last_trail_q)
                     && (u_gold.gen_own.last_module_q == u_gate.gen_own.last_module_q)
                     && (u_gold.gen_own.last_zseg_q == u_gate.gen_own.last_zseg_q)
                     && (u_gold.gen_own.last_row_q == u_gate.gen_own.last_row_q)
                     && (u_gold.gen_own.above_q == u_gate.gen_own.above_q)
                     && (u_gold.gen_own.single_q == u_gate.gen_own.single_q)
                     && (u_gold.pend_valid_q == u_gate.pend_valid_q)
                     && (u_gold.pend_q == u_gate.pend_q)
                     && (u_gold.spill_q == u_gate.spill_q)
                     && (u_gold.out_q == u_gate.out_q);

  logic first = 1'b1;
  always_ff @(posedge clk_i) begin
    first <= 1'b0;
  end

  always_comb begin
    // a started share goes on only as the current share
    if (edge_word && (edge_buf < buf_t'(NumBufs)) && started_q[edge_buf])
      assume (current_valid_q && (current_buf_q == edge_buf) && (current_seq_q == edge_seq));
    // Reset clears both copies alike, so the proof runs out of reset.
    assume (rst_ni);
    assume (edge_buf < buf_t'(NumBufs));
    assume (end_buf < buf_t'(NumBufs));
    // an end ahead of a word is another share's, one behind it the word's own
    if (end_valid && !u_gold.edge_end_q.after_word && edge_word) assume (end_buf != edge_buf);
    if (end_behind) assume (edge_word && (end_buf == edge_buf) && (end_seq == edge_seq));
    // an end of the current share carries its seq, and one seq names one buffer
    if (end_valid && current_valid_q && (end_seq == current_seq_q)) assume (end_buf == current_buf_q);
    if (end_valid && current_valid_q && (end_buf == current_buf_q) && started_q[end_buf])
      assume (end_seq == current_seq_q);
    assume (!(edge_word && current_valid_q && (edge_seq == current_seq_q) && (edge_buf != current_buf_q)));

    if (first) begin
      assume (order_holds);
      assume (copies_agree);
    end else begin
      assert (order_holds);
      assert (copies_agree);
      assert (hit[0] == hit[1]);
    end
  end

endmodule

config row137_binding;
  design row137_miter;
  instance row137_miter.u_gold liblist gold_lib work;
  instance row137_miter.u_gate liblist gate_lib work;
endconfig
