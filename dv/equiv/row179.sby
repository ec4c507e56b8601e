# Gold and gate seed generators in one flattened miter. The engine-done bit
# that row 179 changes feeds only the underrun assertion, which -DSYNTHESIS
# leaves out. The miter starts both copies in one state and proves that
# every register and every output stays equal, the engine-done field of the
# item pipeline and the item FIFO left out of the compare. The register list
# is that of the seed generator, its engines and their sub-modules.
[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS --top row179_binding --libmap lib.map +incdir+gold gold/wac_pkg.sv gold/wac_seed_bound.sv gold/wac_seed_cot.sv gold/wac_seed_held.sv gold/wac_seed_walk.sv gold/wac_seed_form.sv gold/wac_seed_engine.sv gold/wac_seed_gen.sv row179_miter.sv
prep -flatten -top row179_miter

[files]
gold gold/rtl
gate gate/rtl

[file lib.map]
library gold_lib gold/wac_seed_read.sv;
library gate_lib gate/wac_seed_read.sv;

[file row179_miter.sv]
module row179_miter
  import wac_pkg::*;
(
    input logic                                                      clk_i,
    input logic                                                      rst_ni,
    input evt_strobe_t                                               seed_start_i,
    input params_t    [NumBanksCfg-1:0]                              params_i,
    input const_t     [NumBanksCfg-1:0][ NumPairs-1:0][NumGrid-1:0]  seedc_i,
    input const_t     [NumBanksCfg-1:0][NumLayers-1:0][NumGrid-1:0]  rz_i,
    input run_t       [    NumBufs-1:0][NumLayers-1:0]               run_i,
    input home_lead_t [    NumBufs-1:0][          1:0]               home_lead_i,
    input range_rsp_t [  NumRanges-1:0]                              range_rsp_i,
    input quad_t      [ NumSgQuads-1:0]                              quad_rsp_i
);

  // as in wac_seed_form
  localparam int unsigned ItemCredits = QuadLatency + 3;

  range_req_t   [1:0][ NumRanges-1:0] range_req;
  quad_req_t    [1:0][NumSgQuads-1:0] quad_req;
  logic         [1:0][           1:0] seed_valid;
  seed_t        [1:0][           1:0] seed;
  flag_report_t [1:0]                 flag;
  cnt_inc_t     [1:0]                 cnt_inc;

  wac_seed_gen u_gold (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .seed_start_i(seed_start_i),
      .params_i    (params_i),
      .seedc_i     (seedc_i),
      .rz_i        (rz_i),
      .run_i       (run_i),
      .home_lead_i (home_lead_i),
      .range_req_o (range_req[0]),
      .range_rsp_i (range_rsp_i),
      .quad_req_o  (quad_req[0]),
      .quad_rsp_i  (quad_rsp_i),
      .seed_valid_o(seed_valid[0]),
      .seed_o      (seed[0]),
      .flag_o      (flag[0]),
      .cnt_inc_o   (cnt_inc[0])
  );

  wac_seed_gen u_gate (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .seed_start_i(seed_start_i),
      .params_i    (params_i),
      .seedc_i     (seedc_i),
      .rz_i        (rz_i),
      .run_i       (run_i),
      .home_lead_i (home_lead_i),
      .range_req_o (range_req[1]),
      .range_rsp_i (range_rsp_i),
      .quad_req_o  (quad_req[1]),
      .quad_rsp_i  (quad_rsp_i),
      .seed_valid_o(seed_valid[1]),
      .seed_o      (seed[1]),
      .flag_o      (flag[1]),
      .cnt_inc_o   (cnt_inc[1])
  );

  // FIFO pointers and buffer numbers within range, which an index must not
  // leave, because a read past the end takes a different value in each copy
  localparam int unsigned AnchorCredits = QuadLatency + RangeLatency + 2;

  logic legal;

  always_comb begin
    legal = u_gold.u_engine_a.u_form.item_rd_q < ItemCredits
         && u_gold.u_engine_a.u_form.item_wr_q < ItemCredits
         && u_gold.u_engine_b.u_form.item_rd_q < ItemCredits
         && u_gold.u_engine_b.u_form.item_wr_q < ItemCredits
         && u_gold.u_engine_a.u_read.anchor_rd_q < AnchorCredits
         && u_gold.u_engine_a.u_read.anchor_wr_q < AnchorCredits
         && u_gold.u_engine_b.u_read.anchor_rd_q < AnchorCredits
         && u_gold.u_engine_b.u_read.anchor_wr_q < AnchorCredits
         && u_gold.u_engine_a.u_walk.walk_buffer_q < NumBufs
         && u_gold.u_engine_b.u_walk.walk_buffer_q < NumBufs
         && u_gold.u_engine_a.u_read.current_q.buffer < NumBufs
         && u_gold.u_engine_b.u_read.current_q.buffer < NumBufs
         && u_gold.u_engine_a.u_form.item_bound_q.buffer < NumBufs
         && u_gold.u_engine_b.u_form.item_bound_q.buffer < NumBufs;
    for (int i = 0; i < QuadLatency; i++) begin
      legal &= u_gold.u_engine_a.u_read.anchor_pipe_q[i].buffer < NumBufs;
      legal &= u_gold.u_engine_b.u_read.anchor_pipe_q[i].buffer < NumBufs;
      legal &= u_gold.u_engine_a.u_form.item_pipe_q[i].buffer < NumBufs;
      legal &= u_gold.u_engine_b.u_form.item_pipe_q[i].buffer < NumBufs;
    end
    for (int i = 0; i <= RangeLatency; i++) begin
      legal &= u_gold.u_engine_a.u_read.range_pipe_q[i].buffer < NumBufs;
      legal &= u_gold.u_engine_b.u_read.range_pipe_q[i].buffer < NumBufs;
    end
    for (int i = 0; i < AnchorCredits; i++) begin
      legal &= u_gold.u_engine_a.u_read.anchor_fifo_q[i].buffer < NumBufs;
      legal &= u_gold.u_engine_b.u_read.anchor_fifo_q[i].buffer < NumBufs;
    end
    for (int i = 0; i < ItemCredits; i++) begin
      legal &= u_gold.u_engine_a.u_form.item_fifo_q[i].buffer < NumBufs;
      legal &= u_gold.u_engine_b.u_form.item_fifo_q[i].buffer < NumBufs;
    end
  end

  // REGISTERS OF BOTH COPIES
  logic agree;

  always_comb begin
    agree = 1'b1;
    agree &= u_gold.drop_left_q == u_gate.drop_left_q;
    agree &= u_gold.end_a_q == u_gate.end_a_q;
    agree &= u_gold.end_b_q == u_gate.end_b_q;
    agree &= u_gold.flag_flags_q == u_gate.flag_flags_q;
    agree &= u_gold.flag_seq_q == u_gate.flag_seq_q;
    agree &= u_gold.flag_valid_q == u_gate.flag_valid_q;
    agree &= u_gold.fresh_a_q == u_gate.fresh_a_q;
    agree &= u_gold.fresh_b_q == u_gate.fresh_b_q;
    agree &= u_gold.no_cot_inc_q == u_gate.no_cot_inc_q;
    agree &= u_gold.pending_end_a_q == u_gate.pending_end_a_q;
    agree &= u_gold.pending_end_b_q == u_gate.pending_end_b_q;
    agree &= u_gold.pending_idle_a_q == u_gate.pending_idle_a_q;
    agree &= u_gold.pending_idle_b_q == u_gate.pending_idle_b_q;
    agree &= u_gold.pending_seq_q == u_gate.pending_seq_q;
    agree &= u_gold.pending_home_drop_q == u_gate.pending_home_drop_q;
    agree &= u_gold.phase_q == u_gate.phase_q;
    agree &= u_gold.seed_q == u_gate.seed_q;
    agree &= u_gold.seed_valid_q == u_gate.seed_valid_q;
    agree &= u_gold.step_active_q == u_gate.step_active_q;
    agree &= u_gold.step_q == u_gate.step_q;
    agree &= u_gold.step_seq_q == u_gate.step_seq_q;
    agree &= u_gold.step_home_drop_q == u_gate.step_home_drop_q;
    agree &= u_gold.taken_a_q == u_gate.taken_a_q;
    agree &= u_gold.taken_b_q == u_gate.taken_b_q;
    agree &= u_gold.u_engine_a.phase_q == u_gate.u_engine_a.phase_q;
    agree &= u_gold.u_engine_a.u_form.anchor_window_q == u_gate.u_engine_a.u_form.anchor_window_q;
    agree &= u_gold.u_engine_a.u_form.gen_bound[0].u_seed_bound.compat_q == u_gate.u_engine_a.u_form.gen_bound[0].u_seed_bound.compat_q;
    agree &= u_gold.u_engine_a.u_form.gen_bound[0].u_seed_cot.compat_q == u_gate.u_engine_a.u_form.gen_bound[0].u_seed_cot.compat_q;
    agree &= u_gold.u_engine_a.u_form.gen_bound[0].u_seed_cot.spread_q == u_gate.u_engine_a.u_form.gen_bound[0].u_seed_cot.spread_q;
    agree &= u_gold.u_engine_a.u_form.gen_bound[0].u_seed_held.held_q == u_gate.u_engine_a.u_form.gen_bound[0].u_seed_held.held_q;
    agree &= u_gold.u_engine_a.u_form.gen_bound[0].u_seed_held.limit_q == u_gate.u_engine_a.u_form.gen_bound[0].u_seed_held.limit_q;
    agree &= u_gold.u_engine_a.u_form.gen_bound[0].u_seed_held.near_q == u_gate.u_engine_a.u_form.gen_bound[0].u_seed_held.near_q;
    agree &= u_gold.u_engine_a.u_form.gen_bound[0].u_seed_held.offer_o == u_gate.u_engine_a.u_form.gen_bound[0].u_seed_held.offer_o;
    agree &= u_gold.u_engine_a.u_form.gen_bound[0].u_seed_held.right_q == u_gate.u_engine_a.u_form.gen_bound[0].u_seed_held.right_q;
    agree &= u_gold.u_engine_a.u_form.gen_bound[1].u_seed_bound.compat_q == u_gate.u_engine_a.u_form.gen_bound[1].u_seed_bound.compat_q;
    agree &= u_gold.u_engine_a.u_form.gen_bound[1].u_seed_cot.compat_q == u_gate.u_engine_a.u_form.gen_bound[1].u_seed_cot.compat_q;
    agree &= u_gold.u_engine_a.u_form.gen_bound[1].u_seed_cot.spread_q == u_gate.u_engine_a.u_form.gen_bound[1].u_seed_cot.spread_q;
    agree &= u_gold.u_engine_a.u_form.gen_bound[1].u_seed_held.held_q == u_gate.u_engine_a.u_form.gen_bound[1].u_seed_held.held_q;
    agree &= u_gold.u_engine_a.u_form.gen_bound[1].u_seed_held.limit_q == u_gate.u_engine_a.u_form.gen_bound[1].u_seed_held.limit_q;
    agree &= u_gold.u_engine_a.u_form.gen_bound[1].u_seed_held.near_q == u_gate.u_engine_a.u_form.gen_bound[1].u_seed_held.near_q;
    agree &= u_gold.u_engine_a.u_form.gen_bound[1].u_seed_held.offer_o == u_gate.u_engine_a.u_form.gen_bound[1].u_seed_held.offer_o;
    agree &= u_gold.u_engine_a.u_form.gen_bound[1].u_seed_held.right_q == u_gate.u_engine_a.u_form.gen_bound[1].u_seed_held.right_q;
    agree &= u_gold.u_engine_a.u_form.inner_q == u_gate.u_engine_a.u_form.inner_q;
    agree &= u_gold.u_engine_a.u_form.item_bound_valid_q == u_gate.u_engine_a.u_form.item_bound_valid_q;
    agree &= u_gold.u_engine_a.u_form.item_count_q == u_gate.u_engine_a.u_form.item_count_q;
    agree &= u_gold.u_engine_a.u_form.item_pipe_valid_q == u_gate.u_engine_a.u_form.item_pipe_valid_q;
    agree &= u_gold.u_engine_a.u_form.item_rd_q == u_gate.u_engine_a.u_form.item_rd_q;
    agree &= u_gold.u_engine_a.u_form.item_wr_q == u_gate.u_engine_a.u_form.item_wr_q;
    agree &= u_gold.u_engine_a.u_read.anchor_count_q == u_gate.u_engine_a.u_read.anchor_count_q;
    agree &= u_gold.u_engine_a.u_read.anchor_fifo_q == u_gate.u_engine_a.u_read.anchor_fifo_q;
    agree &= u_gold.u_engine_a.u_read.anchor_pipe_q == u_gate.u_engine_a.u_read.anchor_pipe_q;
    agree &= u_gold.u_engine_a.u_read.anchor_rd_q == u_gate.u_engine_a.u_read.anchor_rd_q;
    agree &= u_gold.u_engine_a.u_read.anchor_valid_q == u_gate.u_engine_a.u_read.anchor_valid_q;
    agree &= u_gold.u_engine_a.u_read.anchor_wr_q == u_gate.u_engine_a.u_read.anchor_wr_q;
    agree &= u_gold.u_engine_a.u_read.current_addr_q == u_gate.u_engine_a.u_read.current_addr_q;
    agree &= u_gold.u_engine_a.u_read.current_q == u_gate.u_engine_a.u_read.current_q;
    agree &= u_gold.u_engine_a.u_read.current_valid_q == u_gate.u_engine_a.u_read.current_valid_q;
    agree &= u_gold.u_engine_a.u_read.item_credit_q == u_gate.u_engine_a.u_read.item_credit_q;
    agree &= u_gold.u_engine_a.u_read.range_buffer_q == u_gate.u_engine_a.u_read.range_buffer_q;
    agree &= u_gold.u_engine_a.u_read.range_hi_q == u_gate.u_engine_a.u_read.range_hi_q;
    agree &= u_gold.u_engine_a.u_read.range_lo_q == u_gate.u_engine_a.u_read.range_lo_q;
    agree &= u_gold.u_engine_a.u_read.range_pipe_q == u_gate.u_engine_a.u_read.range_pipe_q;
    agree &= u_gold.u_engine_a.u_read.range_pipe_valid_q == u_gate.u_engine_a.u_read.range_pipe_valid_q;
    agree &= u_gold.u_engine_a.u_read.range_valid_q == u_gate.u_engine_a.u_read.range_valid_q;
    agree &= u_gold.u_engine_a.u_walk.anchor_credit_q == u_gate.u_engine_a.u_walk.anchor_credit_q;
    agree &= u_gold.u_engine_a.u_walk.plan_end_q == u_gate.u_engine_a.u_walk.plan_end_q;
    agree &= u_gold.u_engine_a.u_walk.plan_first_q == u_gate.u_engine_a.u_walk.plan_first_q;
    agree &= u_gold.u_engine_a.u_walk.walk_active_q == u_gate.u_engine_a.u_walk.walk_active_q;
    agree &= u_gold.u_engine_a.u_walk.walk_bank_q == u_gate.u_engine_a.u_walk.walk_bank_q;
    agree &= u_gold.u_engine_a.u_walk.walk_bounds_q == u_gate.u_engine_a.u_walk.walk_bounds_q;
    agree &= u_gold.u_engine_a.u_walk.walk_buffer_q == u_gate.u_engine_a.u_walk.walk_buffer_q;
    agree &= u_gold.u_engine_a.u_walk.walk_enable_q == u_gate.u_engine_a.u_walk.walk_enable_q;
    agree &= u_gold.u_engine_a.u_walk.walk_end_q == u_gate.u_engine_a.u_walk.walk_end_q;
    agree &= u_gold.u_engine_a.u_walk.walk_point_q == u_gate.u_engine_a.u_walk.walk_point_q;
    agree &= u_gold.u_engine_a.u_walk.walk_position_q == u_gate.u_engine_a.u_walk.walk_position_q;
    agree &= u_gold.u_engine_b.phase_q == u_gate.u_engine_b.phase_q;
    agree &= u_gold.u_engine_b.u_form.anchor_window_q == u_gate.u_engine_b.u_form.anchor_window_q;
    agree &= u_gold.u_engine_b.u_form.gen_bound[0].u_seed_bound.compat_q == u_gate.u_engine_b.u_form.gen_bound[0].u_seed_bound.compat_q;
    agree &= u_gold.u_engine_b.u_form.gen_bound[0].u_seed_cot.compat_q == u_gate.u_engine_b.u_form.gen_bound[0].u_seed_cot.compat_q;
    agree &= u_gold.u_engine_b.u_form.gen_bound[0].u_seed_cot.spread_q == u_gate.u_engine_b.u_form.gen_bound[0].u_seed_cot.spread_q;
    agree &= u_gold.u_engine_b.u_form.gen_bound[0].u_seed_held.held_q == u_gate.u_engine_b.u_form.gen_bound[0].u_seed_held.held_q;
    agree &= u_gold.u_engine_b.u_form.gen_bound[0].u_seed_held.limit_q == u_gate.u_engine_b.u_form.gen_bound[0].u_seed_held.limit_q;
    agree &= u_gold.u_engine_b.u_form.gen_bound[0].u_seed_held.near_q == u_gate.u_engine_b.u_form.gen_bound[0].u_seed_held.near_q;
    agree &= u_gold.u_engine_b.u_form.gen_bound[0].u_seed_held.offer_o == u_gate.u_engine_b.u_form.gen_bound[0].u_seed_held.offer_o;
    agree &= u_gold.u_engine_b.u_form.gen_bound[0].u_seed_held.right_q == u_gate.u_engine_b.u_form.gen_bound[0].u_seed_held.right_q;
    agree &= u_gold.u_engine_b.u_form.inner_q == u_gate.u_engine_b.u_form.inner_q;
    agree &= u_gold.u_engine_b.u_form.item_bound_valid_q == u_gate.u_engine_b.u_form.item_bound_valid_q;
    agree &= u_gold.u_engine_b.u_form.item_count_q == u_gate.u_engine_b.u_form.item_count_q;
    agree &= u_gold.u_engine_b.u_form.item_pipe_valid_q == u_gate.u_engine_b.u_form.item_pipe_valid_q;
    agree &= u_gold.u_engine_b.u_form.item_rd_q == u_gate.u_engine_b.u_form.item_rd_q;
    agree &= u_gold.u_engine_b.u_form.item_wr_q == u_gate.u_engine_b.u_form.item_wr_q;
    agree &= u_gold.u_engine_b.u_read.anchor_count_q == u_gate.u_engine_b.u_read.anchor_count_q;
    agree &= u_gold.u_engine_b.u_read.anchor_fifo_q == u_gate.u_engine_b.u_read.anchor_fifo_q;
    agree &= u_gold.u_engine_b.u_read.anchor_pipe_q == u_gate.u_engine_b.u_read.anchor_pipe_q;
    agree &= u_gold.u_engine_b.u_read.anchor_rd_q == u_gate.u_engine_b.u_read.anchor_rd_q;
    agree &= u_gold.u_engine_b.u_read.anchor_valid_q == u_gate.u_engine_b.u_read.anchor_valid_q;
    agree &= u_gold.u_engine_b.u_read.anchor_wr_q == u_gate.u_engine_b.u_read.anchor_wr_q;
    agree &= u_gold.u_engine_b.u_read.current_addr_q == u_gate.u_engine_b.u_read.current_addr_q;
    agree &= u_gold.u_engine_b.u_read.current_q == u_gate.u_engine_b.u_read.current_q;
    agree &= u_gold.u_engine_b.u_read.current_valid_q == u_gate.u_engine_b.u_read.current_valid_q;
    agree &= u_gold.u_engine_b.u_read.item_credit_q == u_gate.u_engine_b.u_read.item_credit_q;
    agree &= u_gold.u_engine_b.u_read.range_buffer_q == u_gate.u_engine_b.u_read.range_buffer_q;
    agree &= u_gold.u_engine_b.u_read.range_hi_q == u_gate.u_engine_b.u_read.range_hi_q;
    agree &= u_gold.u_engine_b.u_read.range_lo_q == u_gate.u_engine_b.u_read.range_lo_q;
    agree &= u_gold.u_engine_b.u_read.range_pipe_q == u_gate.u_engine_b.u_read.range_pipe_q;
    agree &= u_gold.u_engine_b.u_read.range_pipe_valid_q == u_gate.u_engine_b.u_read.range_pipe_valid_q;
    agree &= u_gold.u_engine_b.u_read.range_valid_q == u_gate.u_engine_b.u_read.range_valid_q;
    agree &= u_gold.u_engine_b.u_walk.anchor_credit_q == u_gate.u_engine_b.u_walk.anchor_credit_q;
    agree &= u_gold.u_engine_b.u_walk.plan_end_q == u_gate.u_engine_b.u_walk.plan_end_q;
    agree &= u_gold.u_engine_b.u_walk.plan_first_q == u_gate.u_engine_b.u_walk.plan_first_q;
    agree &= u_gold.u_engine_b.u_walk.walk_active_q == u_gate.u_engine_b.u_walk.walk_active_q;
    agree &= u_gold.u_engine_b.u_walk.walk_bank_q == u_gate.u_engine_b.u_walk.walk_bank_q;
    agree &= u_gold.u_engine_b.u_walk.walk_bounds_q == u_gate.u_engine_b.u_walk.walk_bounds_q;
    agree &= u_gold.u_engine_b.u_walk.walk_buffer_q == u_gate.u_engine_b.u_walk.walk_buffer_q;
    agree &= u_gold.u_engine_b.u_walk.walk_enable_q == u_gate.u_engine_b.u_walk.walk_enable_q;
    agree &= u_gold.u_engine_b.u_walk.walk_end_q == u_gate.u_engine_b.u_walk.walk_end_q;
    agree &= u_gold.u_engine_b.u_walk.walk_point_q == u_gate.u_engine_b.u_walk.walk_point_q;
    agree &= u_gold.u_engine_b.u_walk.walk_position_q == u_gate.u_engine_b.u_walk.walk_position_q;
    agree &= u_gold.wide_inc_q == u_gate.wide_inc_q;
    agree &= u_gold.wide_seen_q == u_gate.wide_seen_q;
    for (int i = 0; i < QuadLatency; i++) begin
      agree &= u_gold.u_engine_a.u_form.item_pipe_q[i].bank == u_gate.u_engine_a.u_form.item_pipe_q[i].bank;
      agree &= u_gold.u_engine_a.u_form.item_pipe_q[i].buffer == u_gate.u_engine_a.u_form.item_pipe_q[i].buffer;
      agree &= u_gold.u_engine_a.u_form.item_pipe_q[i].anchor == u_gate.u_engine_a.u_form.item_pipe_q[i].anchor;
      agree &= u_gold.u_engine_a.u_form.item_pipe_q[i].anchor_addr == u_gate.u_engine_a.u_form.item_pipe_q[i].anchor_addr;
      agree &= u_gold.u_engine_a.u_form.item_pipe_q[i].side == u_gate.u_engine_a.u_form.item_pipe_q[i].side;
      agree &= u_gold.u_engine_a.u_form.item_pipe_q[i].position == u_gate.u_engine_a.u_form.item_pipe_q[i].position;
      agree &= u_gold.u_engine_a.u_form.item_pipe_q[i].anchor_done == u_gate.u_engine_a.u_form.item_pipe_q[i].anchor_done;
      agree &= u_gold.u_engine_a.u_form.item_pipe_q[i].chunk_valid == u_gate.u_engine_a.u_form.item_pipe_q[i].chunk_valid;
      agree &= u_gold.u_engine_a.u_form.item_pipe_q[i].chunk_addr == u_gate.u_engine_a.u_form.item_pipe_q[i].chunk_addr;
      agree &= u_gold.u_engine_a.u_form.item_pipe_q[i].stop == u_gate.u_engine_a.u_form.item_pipe_q[i].stop;
    end
    agree &= u_gold.u_engine_a.u_form.item_bound_q.bank == u_gate.u_engine_a.u_form.item_bound_q.bank;
    agree &= u_gold.u_engine_a.u_form.item_bound_q.buffer == u_gate.u_engine_a.u_form.item_bound_q.buffer;
    agree &= u_gold.u_engine_a.u_form.item_bound_q.anchor == u_gate.u_engine_a.u_form.item_bound_q.anchor;
    agree &= u_gold.u_engine_a.u_form.item_bound_q.anchor_addr == u_gate.u_engine_a.u_form.item_bound_q.anchor_addr;
    agree &= u_gold.u_engine_a.u_form.item_bound_q.side == u_gate.u_engine_a.u_form.item_bound_q.side;
    agree &= u_gold.u_engine_a.u_form.item_bound_q.position == u_gate.u_engine_a.u_form.item_bound_q.position;
    agree &= u_gold.u_engine_a.u_form.item_bound_q.anchor_done == u_gate.u_engine_a.u_form.item_bound_q.anchor_done;
    agree &= u_gold.u_engine_a.u_form.item_bound_q.chunk_addr == u_gate.u_engine_a.u_form.item_bound_q.chunk_addr;
    for (int i = 0; i < ItemCredits; i++) begin
      agree &= u_gold.u_engine_a.u_form.item_fifo_q[i].bank == u_gate.u_engine_a.u_form.item_fifo_q[i].bank;
      agree &= u_gold.u_engine_a.u_form.item_fifo_q[i].buffer == u_gate.u_engine_a.u_form.item_fifo_q[i].buffer;
      agree &= u_gold.u_engine_a.u_form.item_fifo_q[i].anchor == u_gate.u_engine_a.u_form.item_fifo_q[i].anchor;
      agree &= u_gold.u_engine_a.u_form.item_fifo_q[i].anchor_addr == u_gate.u_engine_a.u_form.item_fifo_q[i].anchor_addr;
      agree &= u_gold.u_engine_a.u_form.item_fifo_q[i].side == u_gate.u_engine_a.u_form.item_fifo_q[i].side;
      agree &= u_gold.u_engine_a.u_form.item_fifo_q[i].position == u_gate.u_engine_a.u_form.item_fifo_q[i].position;
      agree &= u_gold.u_engine_a.u_form.item_fifo_q[i].anchor_done == u_gate.u_engine_a.u_form.item_fifo_q[i].anchor_done;
      agree &= u_gold.u_engine_a.u_form.item_fifo_q[i].found == u_gate.u_engine_a.u_form.item_fifo_q[i].found;
      agree &= u_gold.u_engine_a.u_form.item_fifo_q[i].no_cot == u_gate.u_engine_a.u_form.item_fifo_q[i].no_cot;
      agree &= u_gold.u_engine_a.u_form.item_fifo_q[i].seeds == u_gate.u_engine_a.u_form.item_fifo_q[i].seeds;
    end
    for (int i = 0; i < QuadLatency; i++) begin
      agree &= u_gold.u_engine_b.u_form.item_pipe_q[i].bank == u_gate.u_engine_b.u_form.item_pipe_q[i].bank;
      agree &= u_gold.u_engine_b.u_form.item_pipe_q[i].buffer == u_gate.u_engine_b.u_form.item_pipe_q[i].buffer;
      agree &= u_gold.u_engine_b.u_form.item_pipe_q[i].anchor == u_gate.u_engine_b.u_form.item_pipe_q[i].anchor;
      agree &= u_gold.u_engine_b.u_form.item_pipe_q[i].anchor_addr == u_gate.u_engine_b.u_form.item_pipe_q[i].anchor_addr;
      agree &= u_gold.u_engine_b.u_form.item_pipe_q[i].side == u_gate.u_engine_b.u_form.item_pipe_q[i].side;
      agree &= u_gold.u_engine_b.u_form.item_pipe_q[i].position == u_gate.u_engine_b.u_form.item_pipe_q[i].position;
      agree &= u_gold.u_engine_b.u_form.item_pipe_q[i].anchor_done == u_gate.u_engine_b.u_form.item_pipe_q[i].anchor_done;
      agree &= u_gold.u_engine_b.u_form.item_pipe_q[i].chunk_valid == u_gate.u_engine_b.u_form.item_pipe_q[i].chunk_valid;
      agree &= u_gold.u_engine_b.u_form.item_pipe_q[i].chunk_addr == u_gate.u_engine_b.u_form.item_pipe_q[i].chunk_addr;
      agree &= u_gold.u_engine_b.u_form.item_pipe_q[i].stop == u_gate.u_engine_b.u_form.item_pipe_q[i].stop;
    end
    agree &= u_gold.u_engine_b.u_form.item_bound_q.bank == u_gate.u_engine_b.u_form.item_bound_q.bank;
    agree &= u_gold.u_engine_b.u_form.item_bound_q.buffer == u_gate.u_engine_b.u_form.item_bound_q.buffer;
    agree &= u_gold.u_engine_b.u_form.item_bound_q.anchor == u_gate.u_engine_b.u_form.item_bound_q.anchor;
    agree &= u_gold.u_engine_b.u_form.item_bound_q.anchor_addr == u_gate.u_engine_b.u_form.item_bound_q.anchor_addr;
    agree &= u_gold.u_engine_b.u_form.item_bound_q.side == u_gate.u_engine_b.u_form.item_bound_q.side;
    agree &= u_gold.u_engine_b.u_form.item_bound_q.position == u_gate.u_engine_b.u_form.item_bound_q.position;
    agree &= u_gold.u_engine_b.u_form.item_bound_q.anchor_done == u_gate.u_engine_b.u_form.item_bound_q.anchor_done;
    agree &= u_gold.u_engine_b.u_form.item_bound_q.chunk_addr == u_gate.u_engine_b.u_form.item_bound_q.chunk_addr;
    for (int i = 0; i < ItemCredits; i++) begin
      agree &= u_gold.u_engine_b.u_form.item_fifo_q[i].bank == u_gate.u_engine_b.u_form.item_fifo_q[i].bank;
      agree &= u_gold.u_engine_b.u_form.item_fifo_q[i].buffer == u_gate.u_engine_b.u_form.item_fifo_q[i].buffer;
      agree &= u_gold.u_engine_b.u_form.item_fifo_q[i].anchor == u_gate.u_engine_b.u_form.item_fifo_q[i].anchor;
      agree &= u_gold.u_engine_b.u_form.item_fifo_q[i].anchor_addr == u_gate.u_engine_b.u_form.item_fifo_q[i].anchor_addr;
      agree &= u_gold.u_engine_b.u_form.item_fifo_q[i].side == u_gate.u_engine_b.u_form.item_fifo_q[i].side;
      agree &= u_gold.u_engine_b.u_form.item_fifo_q[i].position == u_gate.u_engine_b.u_form.item_fifo_q[i].position;
      agree &= u_gold.u_engine_b.u_form.item_fifo_q[i].anchor_done == u_gate.u_engine_b.u_form.item_fifo_q[i].anchor_done;
      agree &= u_gold.u_engine_b.u_form.item_fifo_q[i].found == u_gate.u_engine_b.u_form.item_fifo_q[i].found;
      agree &= u_gold.u_engine_b.u_form.item_fifo_q[i].no_cot == u_gate.u_engine_b.u_form.item_fifo_q[i].no_cot;
      agree &= u_gold.u_engine_b.u_form.item_fifo_q[i].seeds == u_gate.u_engine_b.u_form.item_fifo_q[i].seeds;
    end
  end

  // Reset clears both copies alike, so the proof runs out of reset from one
  // state, with the start strobe naming a hit-store buffer.
  logic first = 1'b1;
  always_ff @(posedge clk_i) begin
    first <= 1'b0;
  end

  always_comb begin
    assume (rst_ni);
    assume (seed_start_i.desc.buffer < buf_t'(NumBufs));
    if (first) begin
      assume (agree && legal);
    end else begin
      assert (agree);
      assert (legal);
      assert (range_req[0] == range_req[1]);
      assert (quad_req[0] == quad_req[1]);
      assert (seed_valid[0] == seed_valid[1]);
      assert (seed[0] == seed[1]);
      assert (flag[0] == flag[1]);
      assert (cnt_inc[0] == cnt_inc[1]);
    end
  end

endmodule

config row179_binding;
  design row179_miter;
  instance row179_miter.u_gold.u_engine_a.u_read liblist gold_lib;
  instance row179_miter.u_gold.u_engine_b.u_read liblist gold_lib;
  instance row179_miter.u_gate.u_engine_a.u_read liblist gate_lib;
  instance row179_miter.u_gate.u_engine_b.u_read liblist gate_lib;
endconfig
