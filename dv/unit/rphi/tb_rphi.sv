`timescale 1ns / 1ps

module tb_rphi;
  import wac_pkg::*;
  import wac_rphi_pkg::*;
  import rphi_ref_pkg::*;

  // ==========================================================================
  // CLOCK, RESET AND DUT
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n;

  always #0.9375 clk = ~clk;

  logic         [            1:0]                             seed_valid;
  seed_t        [            1:0]                             seed;
  params_t      [NumBanksCfg-1:0]                             params_port;
  const_t       [NumBanksCfg-1:0][NumLayers-1:0][NumGrid-1:0] rphi_port;
  const_t       [NumBanksCfg-1:0][NumLayers-1:0][NumGrid-1:0] rz_port;
  run_t         [    NumBufs-1:0][NumLayers-1:0]              run_port;
  sure_t        [    NumBufs-1:0][NumLayers-1:0]              sure_port;
  road_req_t    [            1:0][NumLayers-1:0]              road_req;
  road_rsp_t    [            1:0][NumLayers-1:0]              road_rsp;
  logic                                                       cand_valid;
  cand_t                                                      cand;
  logic                                                       cand_ready;
  flag_report_t                                               flag;
  cnt_inc_t                                                   cnt_inc;

  wac_rphi dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .seed_valid_i(seed_valid),
      .seed_i      (seed),
      .params_i    (params_port),
      .rphi_i      (rphi_port),
      .rz_i        (rz_port),
      .run_i       (run_port),
      .sure_i      (sure_port),
      .road_req_o  (road_req),
      .road_rsp_i  (road_rsp),
      .cand_valid_o(cand_valid),
      .cand_o      (cand),
      .cand_ready_i(cand_ready),
      .flag_o      (flag),
      .cnt_inc_o   (cnt_inc)
  );

  // Copies the model's tables and runs onto the DUT ports.
  function automatic void push_config();
    for (int bank = 0; bank < NumBanksCfg; bank++) begin
      params_port[bank] = params[bank];
      for (int layer = 0; layer < NumLayers; layer++) begin
        for (int grid = 0; grid < NumGrid; grid++) begin
          rphi_port[bank][layer][grid] = rphi[bank][layer][grid];
          rz_port[bank][layer][grid]   = rz[bank][layer][grid];
        end
      end
    end
    for (int buffer = 0; buffer < NumBufs; buffer++) begin
      for (int layer = 0; layer < NumLayers; layer++) begin
        run_port[buffer][layer]  = run[buffer][layer];
        sure_port[buffer][layer] = sure_bits(buffer, layer);
      end
    end
  endfunction

  // ==========================================================================
  // STIMULUS AND SCOREBOARD STATE
  // ==========================================================================
  typedef struct {
    logic [1:0] valid;
    seed_t      seed[2];
  } step_t;

  step_t      steps         [          $];
  outcome_t   roads_expected[          2] [$];
  int         road_states   [          2] [$];  // entries the requests so far can have reached
  cand_t      expected      [          $];
  cand_t      received      [          $];
  evt_flags_t flags_expected[int];
  evt_flags_t flags_received[int];
  int         cap_count     [int];
  longint     count_expected[NumCounters];
  longint     count_received[NumCounters];
  int         ready_percent;
  int         failures;
  int         test_failures;
  int         tests_run;
  int         fifo_peak;
  int         next_seq;
  road_rsp_t  road_pipe     [RoadLatency] [2] [NumLayers];

  // Reads past the run carry random words, so that a hit not marked valid
  // cannot pass for an empty one.
  function automatic road_rsp_t road_lookup(road_req_t req, int layer);
    road_rsp_t rsp;
    int        first;
    rsp = '0;
    for (int read = 0; read < RoadReads; read++) begin
      rsp.hits[read] = hit_t'({rng(), rng()});
    end
    if (!req.valid) return rsp;
    first    = idx(int'(req.buffer), layer, int'(req.phi) >> BinShift);
    rsp.base = hit_addr_t'(first);
    for (int read = 0; read < RoadReads; read++) begin
      if (first + read < int'(run[req.buffer][layer].stop)) begin
        rsp.valid[read] = 1'b1;
        rsp.hits[read]  = store[req.buffer][layer][first+read];
      end
    end
    return rsp;
  endfunction

  function automatic bit roads_match(int slot, outcome_t want);
    for (int layer = 0; layer < NumLayers; layer++) begin
      if (road_req[slot][layer].valid != want.road[layer]) return 0;
      if (want.road[layer] && int'(road_req[slot][layer].phi) != want.lookup[layer]) return 0;
    end
    return 1;
  endfunction

  // Road requests of a slot must come in seed order with the model's lookup
  // points. A seed without a live cot(theta) lane may skip its reads, since
  // nothing it reads can be used. Two seeds can ask for the same lookups, so
  // every position in the expected list that fits the requests so far is kept.
  function automatic void check_roads(int slot);
    int next     [$];
    bit reached  [int];
    int first;
    bit any;
    any = 1'b0;
    for (int layer = 0; layer < NumLayers; layer++) any |= road_req[slot][layer].valid;
    if (!any) return;

    foreach (road_states[slot][i]) begin
      for (int j = road_states[slot][i]; j < roads_expected[slot].size(); j++) begin
        if (roads_match(slot, roads_expected[slot][j]) && !reached.exists(j + 1)) begin
          reached[j+1] = 1'b1;
          next.push_back(j + 1);
        end
        if (!roads_expected[slot][j].no_cot) break;
      end
    end
    if (next.size() > 0) begin
      road_states[slot] = next;
      return;
    end

    // report against the first seed that had to read, then go past it
    first = roads_expected[slot].size();
    foreach (road_states[slot][i]) first = (road_states[slot][i] < first) ? road_states[slot][i] : first;
    while (first < roads_expected[slot].size() && roads_expected[slot][first].no_cot) first++;
    if (first >= roads_expected[slot].size()) begin
      check(0, $sformatf("road request from slot %0d without a live seed", slot));
      return;
    end
    for (int layer = 0; layer < NumLayers; layer++) begin
      outcome_t want;
      want = roads_expected[slot][first];
      if (road_req[slot][layer].valid != want.road[layer]
          || (want.road[layer] && int'(road_req[slot][layer].phi) != want.lookup[layer])) begin
        check(0, $sformatf(
              "slot %0d layer %0d road request %0d at %0d, expected %0d at %0d",
              slot,
              layer,
              road_req[slot][layer].valid,
              road_req[slot][layer].phi,
              want.road[layer],
              want.lookup[layer]
              ));
      end
    end
    road_states[slot] = '{first + 1};
  endfunction

  // True when some reachable position leaves only seeds that may skip their reads.
  function automatic bit roads_done(int slot);
    foreach (road_states[slot][i]) begin
      int j;
      j = road_states[slot][i];
      while (j < roads_expected[slot].size() && roads_expected[slot][j].no_cot) j++;
      if (j == roads_expected[slot].size()) return 1;
    end
    return 0;
  endfunction

  // Inputs change and outputs are sampled at the falling edge.
  always @(negedge clk) begin
    if (!rst_n) begin
      seed_valid = '0;
      seed       = '0;
      cand_ready = 1'b0;
      road_rsp   = '0;
      for (int d = 0; d < RoadLatency; d++) begin
        for (int slot = 0; slot < 2; slot++) begin
          for (int layer = 0; layer < NumLayers; layer++) road_pipe[d][slot][layer] = '0;
        end
      end
    end else begin
      cand_ready = (rng_range(0, 99) < ready_percent);
      if (int'(dut.u_cand_fifo.count_q) > fifo_peak) fifo_peak = int'(dut.u_cand_fifo.count_q);
      if (cand_valid && cand_ready) received.push_back(cand);
      if (flag.valid) begin
        if (!flags_received.exists(int'(flag.seq))) flags_received[int'(flag.seq)] = '0;
        flags_received[int'(flag.seq)] |= flag.flags;
      end
      for (int counter = 0; counter < NumCounters; counter++) begin
        count_received[counter] += longint'(cnt_inc[counter]);
      end

      for (int slot = 0; slot < 2; slot++) begin
        check_roads(slot);
        for (int layer = 0; layer < NumLayers; layer++) begin
          road_rsp[slot][layer] = road_pipe[RoadLatency-1][slot][layer];
          for (int d = RoadLatency - 1; d > 0; d--)
          road_pipe[d][slot][layer] = road_pipe[d-1][slot][layer];
          road_pipe[0][slot][layer] = road_lookup(road_req[slot][layer], layer);
        end
      end

      if (steps.size() > 0) begin
        step_t step;
        step       = steps.pop_front();
        seed_valid = step.valid;
        seed[0]    = step.seed[0];
        seed[1]    = step.seed[1];
      end else begin
        seed_valid = '0;
        seed       = '0;
      end
    end
  end

  // ==========================================================================
  // EXPECTED RESULTS
  // ==========================================================================
  function automatic void expect_flag(int seq, evt_flags_t flags);
    if (!flags_expected.exists(seq)) flags_expected[seq] = '0;
    flags_expected[seq] |= flags;
  endfunction

  // Runs the model on a seed and queues what the pipeline must produce.
  function automatic outcome_t expect_seed(seed_t s, int slot);
    outcome_t   out;
    evt_flags_t flags;
    int         seq;

    out = model_seed(s);
    seq = int'(s.seq);
    foreach (out.road[layer]) begin
      if (out.road[layer]) begin
        roads_expected[slot].push_back(out);
        break;
      end
    end
    flags = '0;
    if (out.third > 0) flags.third_hit = 1'b1;
    if (out.xsec_drop) flags.xsec_drop = 1'b1;
    if (out.drops > 0) flags.hyp_drop = 1'b1;
    count_expected[CntThirdHit] += out.third;
    count_expected[CntHypDrop] += out.drops;
    count_expected[CntXsecDrop] += out.xsec_drop;
    count_expected[CntSeedNoCot] += out.no_cot;
    if (out.has_cand) begin
      if (!cap_count.exists(seq)) cap_count[seq] = 0;
      cap_count[seq]++;
      if (cap_count[seq] <= MaxCands) begin
        expected.push_back(out.cand);
      end else begin
        flags.cand_cut = 1'b1;
        count_expected[CntCandDrop]++;
      end
    end
    if (flags != '0) expect_flag(seq, flags);
    return out;
  endfunction

  function automatic void add_step(logic [1:0] valid, seed_t first, seed_t second);
    step_t step;
    step.valid   = valid;
    step.seed[0] = first;
    step.seed[1] = second;
    if (valid[0]) void'(expect_seed(first, 0));
    if (valid[1]) void'(expect_seed(second, 1));
    steps.push_back(step);
  endfunction

  function automatic outcome_t add_one(seed_t s);
    step_t step;
    step.valid   = 2'b01;
    step.seed[0] = s;
    step.seed[1] = '0;
    steps.push_back(step);
    return expect_seed(s, 0);
  endfunction

  task automatic idle(int cycles);
    step_t step;
    step.valid   = '0;
    step.seed[0] = '0;
    step.seed[1] = '0;
    repeat (cycles) steps.push_back(step);
  endtask

  // ==========================================================================
  // TEST FLOW
  // ==========================================================================
  task automatic begin_test(string name);
    rng_seed(name);
    rst_n = 1'b0;
    steps.delete();
    for (int slot = 0; slot < 2; slot++) begin
      roads_expected[slot].delete();
      road_states[slot] = '{0};
    end
    expected.delete();
    received.delete();
    flags_expected.delete();
    flags_received.delete();
    cap_count.delete();
    for (int counter = 0; counter < NumCounters; counter++) begin
      count_expected[counter] = 0;
      count_received[counter] = 0;
    end
    ready_percent = 100;
    test_failures = 0;
    fifo_peak     = 0;
    num_hyp       = 2;
    num_reads     = RoadReads;
    z_windows     = 1'b1;
    load_tables();
    for (int buffer = 0; buffer < NumBufs; buffer++) begin
      clear_pending();
      write_store(buffer);
    end
    push_config();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
  endtask

  function automatic int new_seq();
    next_seq = (next_seq + 1) % 256;
    return next_seq;
  endfunction

  function automatic void check(bit ok, string what);
    if (!ok) begin
      $display("  check failed: %s", what);
      test_failures++;
    end
  endfunction

  function automatic string cand_text(cand_t c);
    return $sformatf(
        "seq %0d pair %0d owner %0d copied %b mask %b addr %p lane %0d max %0d min %0d base %0d live %b",
        c.seq,
        c.pair,
        c.owner,
        c.copied,
        c.mask,
        c.addr,
        c.lane,
        int'(c.phi0_max),
        int'(c.phi0_min),
        c.base,
        c.live
    );
  endfunction

  // Waits for the pipeline to drain and compares every output.
  task automatic end_test(string name);
    int waited;

    waited = 0;
    while ((steps.size() > 0 || received.size() < expected.size()) && waited < 4000) begin
      @(negedge clk);
      waited++;
    end
    repeat (PipeLatency + 40) @(negedge clk);

    check(roads_done(0) && roads_done(1), "every road requested");
    if (received.size() != expected.size()) begin
      $display("  %0d candidates received, %0d expected", received.size(), expected.size());
      test_failures++;
    end
    for (int i = 0; i < received.size() && i < expected.size(); i++) begin
      if (received[i] != expected[i]) begin
        $display("  candidate %0d differs\n    got      %s\n    expected %s", i, cand_text(
                 received[i]), cand_text(expected[i]));
        test_failures++;
        break;
      end
    end

    foreach (flags_expected[seq]) begin
      if (!flags_received.exists(seq) || flags_received[seq] != flags_expected[seq]) begin
        $display("  flags of seq %0d: got %b, expected %b", seq, flags_received.exists(seq
                 ) ? flags_received[seq] : '0, flags_expected[seq]);
        test_failures++;
      end
    end
    foreach (flags_received[seq]) begin
      if (!flags_expected.exists(seq)) begin
        $display("  unexpected flags %b for seq %0d", flags_received[seq], seq);
        test_failures++;
      end
    end

    for (int counter = 0; counter < NumCounters; counter++) begin
      if (count_received[counter] != count_expected[counter]) begin
        $display("  counter %0d: got %0d, expected %0d", counter, count_received[counter],
                 count_expected[counter]);
        test_failures++;
      end
    end

    tests_run++;
    if (test_failures == 0) begin
      $display(
          "PASS rphi_%s (%0d candidates, %0d third hits, %0d dropped hypotheses, %0d cut, %0d xsec, %0d without cot, FIFO peak %0d)",
          name, received.size(), count_received[CntThirdHit], count_received[CntHypDrop],
          count_received[CntCandDrop], count_received[CntXsecDrop], count_received[CntSeedNoCot],
          fifo_peak);
    end else begin
      $display("FAIL rphi_%s: %0d checks failed", name, test_failures);
      failures++;
    end
  endtask

  `include "rphi_tests.svh"

  initial begin
    string only;

    failures   = 0;
    tests_run  = 0;
    next_seq   = 0;
    rst_n      = 1'b0;
    seed_valid = '0;
    cand_ready = 1'b0;
    if (!$value$plusargs("test=%s", only)) only = "";

    run_tests(only);

    if (tests_run == 0) begin
      $display("FAIL rphi_%s: no such test", only);
    end else if (failures == 0) begin
      $display("rphi: all tests passed");
    end else begin
      $display("rphi: %0d tests failed", failures);
    end
    $finish;
  end

endmodule
