module tb_edge_former;
  import wac_pkg::*;

  localparam int unsigned ParamW = TolW + ZTolW + $bits(own_limits_t);
  localparam int unsigned EntryW = $bits(geom_t);
  localparam int Drain = 40;  // cycles for the last beat to leave the pipeline

  // ==========================================================================
  // CLOCK, RESET, DUT
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = ~clk;

  logic                                                                 word_valid;
  link_word_t                                                           word;
  logic                                                                 word_end;
  seq_t                                                                 word_end_seq;
  buf_t                                                                 word_end_buf;
  seq_t                                                                 word_seq;
  buf_t                                                                 word_buf;
  logic       [NumBanksCfg-1:0][       0:0][NumModules-1:0][EntryW-1:0] geom;
  logic       [NumBanksCfg-1:0][ParamW-1:0]                             params;
  ef_out_t                                                              hit;

  wac_edge_former #(
      .Source(SrcHome),
      .Disk  (1'b0)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .word_valid_i  (word_valid),
      .word_i        (word),
      .word_end_i    (word_end),
      .word_end_seq_i(word_end_seq),
      .word_end_buf_i(word_end_buf),
      .word_seq_i    (word_seq),
      .word_buf_i    (word_buf),
      .word_bank_i   (1'b0),
      .geom_i        (geom),
      .params_i      (params),
      .hit_o         (hit)
  );

  // ==========================================================================
  // MONITOR
  // ==========================================================================
  // last beat of every share, by sequence number
  int   ends_seen [seq_t];
  logic clean_seen[seq_t];
  int   hits_seen;

  always @(posedge clk) begin
    if (rst_n) begin
      if (hit.valid) hits_seen++;
      if (hit.last) begin
        ends_seen[hit.data.seq]  = ends_seen.exists(hit.data.seq) ? ends_seen[hit.data.seq] + 1 : 1;
        clean_seen[hit.data.seq] = hit.own.clean;
      end
    end
  end

  // ==========================================================================
  // STIMULUS
  // ==========================================================================
  // One module, one row and one z segment, 16 phi units per strip, so no two
  // words pair and the leads follow the strips.
  initial begin
    geom_t entry;
    entry = '0;
    entry.seg_len = 8'd10;
    entry.pitch = 16'h1000;
    entry.phi_origin = phi_t'(1000);
    geom = '0;
    for (int bank = 0; bank < NumBanksCfg; bank++) begin
      for (int m = 0; m < NumModules; m++) geom[bank][0][m] = entry;
    end
    params = '0;
    for (int bank = 0; bank < NumBanksCfg; bank++) params[bank][TolW-1:0] = TolW'(4);
  end

  function automatic link_word_t cluster(int strip);
    link_word_t value = '0;
    value.strip = StripW'(strip);
    value.zseg  = ZSegW'(5);
    return value;
  endfunction

  task automatic idle();
    word_valid = 1'b0;
    word_end   = 1'b0;
    word       = '0;
  endtask

  // One cycle of input: a word of share seq in buffer seq mod 3, none when
  // seq is negative, and the end of share end_of when it is not negative.
  task automatic put(int seq, int strip, int end_of = -1);
    @(negedge clk);
    idle();
    if (seq >= 0) begin
      word_valid = 1'b1;
      word       = cluster(strip);
      word_seq   = seq_t'(seq);
      word_buf   = buf_t'(seq % 3);
    end
    if (end_of >= 0) begin
      word_end     = 1'b1;
      word_end_seq = seq_t'(end_of);
      word_end_buf = buf_t'(end_of % 3);
    end
  endtask

  task automatic settle();
    @(negedge clk);
    idle();
    repeat (Drain) @(posedge clk);
  endtask

  // ==========================================================================
  // TESTS
  // ==========================================================================
  string failure;

  function automatic void expect_end(int seq, logic clean);
    seq_t key = seq_t'(seq);
    if (failure != "") return;
    if (!ends_seen.exists(key)) failure = $sformatf("share %0d: no last beat", seq);
    else if (ends_seen[key] != 1)
      failure = $sformatf("share %0d: %0d last beats", seq, ends_seen[key]);
    else if (clean_seen[key] !== clean)
      failure = $sformatf("share %0d: clean %0b, expected %0b", seq, clean_seen[key], clean);
  endfunction

  initial begin
    string test;
    if (!$value$plusargs("TEST=%s", test)) test = "tlast_with_word";
    idle();
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    case (test)
      // the end comes with the share's TLAST word
      "tlast_with_word": begin
        put(1, 10);
        put(1, 20);
        put(1, 30, 1);
        settle();
        expect_end(1, 1'b1);
      end

      // the share is ended a cycle after its last word, as by the close
      "forced_end": begin
        put(1, 10);
        put(1, 20);
        put(1, 30);
        put(-1, 0, 1);
        settle();
        expect_end(1, 1'b0);
      end

      // step 2 ends the share beside the next share's first word, which
      // then ends with its own TLAST word
      "end_beside_next_share": begin
        put(1, 10);
        put(1, 20);
        put(2, 40, 1);
        put(2, 50, 2);
        settle();
        expect_end(1, 1'b0);
        expect_end(2, 1'b1);
      end

      // a lead below the one before leaves the share not clean even with TLAST
      "lead_decreases": begin
        put(1, 20);
        put(1, 10);
        put(1, 30, 1);
        settle();
        expect_end(1, 1'b0);
      end

      default: failure = $sformatf("unknown test %s", test);
    endcase

    if (failure == "" && hits_seen == 0) failure = "no hit left the edge former";
    if (failure == "") $display("PASS edge_former_%s (%0d hits)", test, hits_seen);
    else $display("FAIL edge_former_%s: %s", test, failure);
    $finish;
  end

endmodule
