// Home hits of one store that each neighbor holds for certain, kept beside the macros.
module wac_hit_sure
  import wac_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // Only the home hits' edge-former bits and buffers are read, and home_end of the runs.
    /* verilator lint_off UNUSEDSIGNAL */
    input  ef_out_t                   home_i,
    input  logic                      drop_i,  // the store's order check dropped the home hit
    input  run_t        [NumBufs-1:0] run_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  buf_strobe_t               open_i,
    output sure_t       [NumBufs-1:0] sure_o
);

  `include "wac_assert.svh"

  localparam int unsigned BankW = $clog2(NumBanks);
  localparam int unsigned TailW = $clog2(MaxNbr + 1);
  localparam hit_addr_t LeftEnd = hit_addr_t'(HomeBase + MaxNbr);  // first address past the left bits

  typedef logic [BankW-1:0] bank_t;

  // ==========================================================================
  // STATE
  // ==========================================================================
  // A home hit's bits are written at the address it takes, left bits for the
  // first eight home addresses and right bits by bank for the last eight. The
  // history marks which of the share's last eight hits the store kept, so
  // that a spoil and the tail count find their addresses past a dropped hit.
  logic [NumBufs-1:0][NumBanks-1:0] left_q;
  logic [NumBufs-1:0][NumBanks-1:0] left_d;
  logic [NumBufs-1:0][NumBanks-1:0] right_q;
  logic [NumBufs-1:0][NumBanks-1:0] right_d;
  logic [NumBufs-1:0][  MaxNbr-1:0] kept_q;  // newest in bit 0
  logic [NumBufs-1:0][  MaxNbr-1:0] kept_d;
  logic                             fold_q;  // the home share of fold_buf_q ended last cycle
  buf_t                             fold_buf_q;
  logic [  TailW-1:0]               fold_tail_q;
  logic                             fold_clean_q;

  // ==========================================================================
  // UPDATES
  // ==========================================================================
  always_comb begin
    buf_t                   spoil_buf;
    buf_t                   hit_buf;
    hit_addr_t              spoil_addr[2];
    hit_addr_t              hit_addr;
    logic      [MaxNbr-1:0] tail_mask;
    logic      [ TailW-1:0] qualified;

    left_d        = left_q;
    right_d       = right_q;
    kept_d        = kept_q;

    // spoils, ahead of the beat's own hit
    spoil_buf     = home_i.own.spoil_buf;
    spoil_addr[0] = run_i[spoil_buf].home_end - 1'b1;
    spoil_addr[1] = run_i[spoil_buf].home_end - 1'b1 - hit_addr_t'(kept_q[spoil_buf][0]);
    for (int hit = 0; hit < 2; hit++) begin
      if (home_i.own.spoil[hit] && kept_q[spoil_buf][hit]) begin
        if (spoil_addr[hit] < LeftEnd) begin
          left_d[spoil_buf][spoil_addr[hit][BankW-1:0]] = 1'b0;
        end
        right_d[spoil_buf][spoil_addr[hit][BankW-1:0]] = 1'b0;
      end
    end

    hit_buf  = home_i.data.buffer;
    hit_addr = run_i[hit_buf].home_end;
    if (home_i.valid) begin
      kept_d[hit_buf] = {kept_q[hit_buf][MaxNbr-2:0], !drop_i};
      if (!drop_i) begin
        if (hit_addr < LeftEnd) begin
          left_d[hit_buf][hit_addr[BankW-1:0]] = home_i.own.left;
        end
        right_d[hit_buf][hit_addr[BankW-1:0]] = home_i.own.right;
      end
    end

    // The cycle after the share's end, the tail count of the share's hits
    // becomes the kept hits at the top of the run, and an unclean share
    // clears every bit.
    tail_mask = MaxNbr'((1 << fold_tail_q) - 1);
    qualified = TailW'($countones(kept_q[fold_buf_q] & tail_mask));
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      bank_t from_top;
      from_top = bank_t'(run_i[fold_buf_q].home_end - 1'b1) - bank_t'(bank);
      if (fold_q) begin
        left_d[fold_buf_q][bank] = left_q[fold_buf_q][bank] && fold_clean_q;
        right_d[fold_buf_q][bank] = right_q[fold_buf_q][bank] && fold_clean_q
                                 && (TailW'(from_top) < qualified);
      end
    end

    if (open_i.valid) begin
      kept_d[open_i.buffer] = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kept_q <= '0;
      fold_q <= 1'b0;
    end else begin
      kept_q <= kept_d;
      fold_q <= home_i.last;
    end
  end

  always_ff @(posedge clk_i) begin
    left_q       <= left_d;
    right_q      <= right_d;
    fold_buf_q   <= home_i.data.buffer;
    fold_tail_q  <= TailW'(home_i.own.tail);
    fold_clean_q <= home_i.own.clean;
  end

  for (genvar buffer = 0; buffer < NumBufs; buffer++) begin : gen_out
    assign sure_o[buffer] = '{left: left_q[buffer], right: right_q[buffer]};
  end

  // ==========================================================================
  // ASSERTIONS
  // ==========================================================================
  `WAC_ASSERT_NEVER(TailOverList, home_i.last && (home_i.own.tail > 4'(MaxNbr)))
  `WAC_ASSERT_NEVER(
      FoldBesideShare,
      fold_q && (((home_i.valid || home_i.last) && (home_i.data.buffer == fold_buf_q)) || ((home_i.own.spoil != '0) && (home_i.own.spoil_buf == fold_buf_q))))

endmodule
