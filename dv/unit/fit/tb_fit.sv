module tb_fit;
  import wac_pkg::*;
  import wac_model_pkg::*;
  import tb_fit_pkg::*;

  localparam int ClearWindow = 4;  // S_FIT to the clear of the kept list
  localparam int EndSlack = 48;  // S_FIT + 2 n to the event's end, at most

  // ==========================================================================
  // CLOCK, RESET, DUT
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = ~clk;

  evt_strobe_t                                               fit_start;
  logic        [    NumBufs-1:0][MaxTracks-1:0]              kept_bits;
  buf_strobe_t                                               clear;
  kept_req_t                                                 req;
  kept_t                                                     payload;
  fitc_req_t                                                 fitc_req;
  logic        [    FitRamW-1:0]                             fitc_data;
  const_t      [NumBanksCfg-1:0][NumLayers-1:0][NumGrid-1:0] rphi_port;
  const_t      [NumBanksCfg-1:0][NumLayers-1:0][NumGrid-1:0] rz_port;
  fit_aux_t    [NumBanksCfg-1:0]                             aux_port;
  logic                                                      out_valid;
  fit_out_t                                                  out;
  cnt_inc_t                                                  cnt_inc;

  wac_fit u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .fit_start_i(fit_start),
      .kept_i     (kept_bits),
      .clear_o    (clear),
      .req_o      (req),
      .payload_i  (payload),
      .fitc_req_o (fitc_req),
      .fitc_data_i(fitc_data),
      .rphi_i     (rphi_port),
      .rz_i       (rz_port),
      .aux_i      (aux_port),
      .out_valid_o(out_valid),
      .out_o      (out),
      .cnt_inc_o  (cnt_inc)
  );

  fit_env env;
  string  failure;
  int     errors;
  int     cycle;

  function automatic void error(string text);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, text);
    if (failure == "") failure = text;
  endfunction

  // ==========================================================================
  // EVENTS
  // ==========================================================================
  class fit_event;
    int       seq;
    int       buffer;
    int       bank;
    int       s_fit                                                         = -1;
    wac_track tracks                                     [$];  // fit order
    int       next;  // next track expected on the output
    int       last_order;
  endclass

  fit_event pending[$];  // started, end not yet seen
  fit_event by_seq[int];
  int next_seq;
  int tracks_seen;
  int events_seen;
  int worst_slack;
  int fitc_reads;
  int fitc_reads_due;  // two per track of four layers or more

  // ==========================================================================
  // KEPT LISTS AND FIT-CONSTANT RAM
  // ==========================================================================
  kept_t payload_mem[NumBufs][MaxTracks];
  logic [MaxTracks-1:0] snapshot[NumBufs];  // kept bits at S_FIT
  int clear_due[NumBufs];
  logic [FitRamW-1:0] ram[NumBanksCfg][FitRamWords];

  always @(posedge clk) begin
    payload   <= env.payload_of(env.make_track(0, 6'(env.rand32()), 1'b1, 0));
    fitc_data <= {6{env.rand32()}};
    if (rst_n) begin
      if (req.valid) begin
        if (req.buffer >= NumBufs || !snapshot[req.buffer][req.slot])
          error($sformatf("read of buffer %0d slot %0d, not in its list", req.buffer, req.slot));
        else payload <= payload_mem[req.buffer][req.slot];
      end
      if (fitc_req.valid) begin
        fitc_reads++;
        if (fitc_req.addr >= FitRamWords)
          error($sformatf("fit-constant read at %0d", fitc_req.addr));
        else fitc_data <= ram[fitc_req.bank][fitc_req.addr];
      end
      if (clear.valid) begin
        if (clear.buffer >= NumBufs || clear_due[clear.buffer] < 0)
          error($sformatf("clear of buffer %0d without its event", clear.buffer));
        else if (cycle - clear_due[clear.buffer] > ClearWindow)
          error($sformatf(
                "clear of buffer %0d %0d cycles after S_FIT",
                clear.buffer,
                cycle - clear_due[clear.buffer]
                ));
        if (clear.buffer < NumBufs) begin
          clear_due[clear.buffer] = -1;
          kept_bits[clear.buffer] <= '0;
        end
      end
      if (fit_start.valid) begin
        by_seq[int'(fit_start.desc.seq)].s_fit = cycle;
        snapshot[fit_start.desc.buffer] = kept_bits[fit_start.desc.buffer];
        clear_due[fit_start.desc.buffer] = cycle;
      end
      if (cnt_inc != '0) error($sformatf("counter increment %h", cnt_inc));
    end
  end

  // ==========================================================================
  // MONITOR
  // ==========================================================================
  function automatic void finish_event(fit_event ev);
    int slack = cycle - ev.s_fit - 2 * ev.tracks.size();
    if (slack > worst_slack) worst_slack = slack;
    if (slack > EndSlack)
      error($sformatf("seq %0d ended %0d cycles after S_FIT + 2 n", ev.seq, slack));
    void'(pending.pop_front());
    events_seen++;
  endfunction

  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      if (pending.size() == 0 || pending[0].s_fit < 0) begin
        error($sformatf("output beat of seq %0d with no event due", out.seq));
      end else begin
        fit_event ev;
        ev = pending[0];
        if (out.seq != seq_t'(ev.seq) || out.bank != 1'(ev.bank))
          error($sformatf(
                "beat of seq %0d bank %0d, expected seq %0d bank %0d",
                out.seq,
                out.bank,
                ev.seq,
                ev.bank
                ));
        if (ev.next < ev.tracks.size()) begin
          wac_track track;
          beat_t want;
          track = ev.tracks[ev.next];
          want  = track.beat();
          if (out.empty) error($sformatf("seq %0d: end marker before track %0d", ev.seq, ev.next));
          else if (beat_t'(out.beat) != want)
            error($sformatf(
                  "seq %0d track %0d: beat %032h, expected %032h (%s)",
                  ev.seq,
                  ev.next,
                  out.beat,
                  want,
                  track.show()
                  ));
          if (ev.next > 0 && int'(out.order) <= ev.last_order)
            error($sformatf("seq %0d: fit order %0d after %0d", ev.seq, out.order, ev.last_order));
          ev.last_order = int'(out.order);
          ev.next++;
          tracks_seen++;
          if (out.last != (ev.next == ev.tracks.size()))
            error(
                $sformatf(
                "seq %0d: last %0d on track %0d of %0d", ev.seq, out.last, ev.next, ev.tracks.size()
                ));
          if (ev.next == ev.tracks.size()) finish_event(ev);
        end else begin
          if (!out.empty || !out.last)
            error($sformatf("seq %0d: event without a track not ended by an end mark", ev.seq));
          finish_event(ev);
        end
      end
    end
    cycle <= cycle + 1;
  end

  // ==========================================================================
  // STIMULUS
  // ==========================================================================
  function automatic void publish_tables();
    env.lane_ports(rphi_port, rz_port);
    for (int bank = 0; bank < NumBanksCfg; bank++) begin
      aux_port[bank] = env.aux_of(bank);
      for (int addr = 0; addr < FitRamWords; addr++)
      ram[bank][addr] = env.tables[bank].fit_ram_word(addr);
    end
  endfunction

  // CLAMPS REACHED
  int clamped_result;  // rho, phi0, cot(theta) or z0 at an 18-bit limit
  int clamped_residual;  // u or v at a 16-bit limit
  int chi2_full;  // chi2 of 65535 with four layers or more

  function automatic bit at_limit(int value, int bits);
    return value == (1 << (bits - 1)) - 1 || value == -(1 << (bits - 1));
  endfunction

  function automatic void note_clamps(wac_track track);
    if (at_limit(
            track.rho, FitW
        ) || at_limit(
            track.phi0, FitW
        ) || at_limit(
            track.cot, FitW
        ) || at_limit(
            track.z0, FitW
        ))
      clamped_result++;
    foreach (track.u[layer])
    if (at_limit(track.u[layer], 16) || at_limit(track.v[layer], 16)) clamped_residual++;
    if (track.entry >= 0 && track.chi2 == 65535) chi2_full++;
  endfunction

  // Tracks go to random slots, which the fitter takes in slot order.
  function automatic fit_event new_event(int buffer, int bank, wac_track tracks[$]);
    fit_event ev = new();
    wac_back  model = new(env.tables[bank]);
    int       free                          [$];
    ev.seq = next_seq;
    next_seq = (next_seq + 1) % 256;
    ev.buffer = buffer;
    ev.bank = bank;
    for (int slot = 0; slot < MaxTracks; slot++) free.push_back(slot);
    free.shuffle();
    foreach (tracks[i]) begin
      tracks[i].slot = free[i];
      model.slots[free[i]] = tracks[i];
    end
    model.fit_event();
    ev.tracks = model.fitted;
    foreach (ev.tracks[i]) begin
      note_clamps(ev.tracks[i]);
      if (ev.tracks[i].entry >= 0) fitc_reads_due += 2;
    end
    by_seq[ev.seq] = ev;
    return ev;
  endfunction

  // Writes the kept list, then gives S_FIT in the next cycle.
  task automatic start_event(fit_event ev);
    evt_desc_t desc;
    logic [MaxTracks-1:0] bits = '0;
    foreach (ev.tracks[i]) begin
      bits[ev.tracks[i].slot] = 1'b1;
      payload_mem[ev.buffer][ev.tracks[i].slot] = env.payload_of(ev.tracks[i]);
    end
    kept_bits[ev.buffer] = bits;
    pending.push_back(ev);
    @(negedge clk);
    for (int bit_index = 0; bit_index < $bits(evt_desc_t); bit_index += 32)
      desc[bit_index+:32] = env.rand32();
    desc.seq = seq_t'(ev.seq);
    desc.buffer = buf_t'(ev.buffer);
    desc.bank = 1'(ev.bank);
    fit_start.valid = 1'b1;
    fit_start.desc = desc;
    @(negedge clk);
    fit_start.valid = 1'b0;
  endtask

  // Events 64 cycles apart, buffers in turn
  task automatic run_events(fit_event events[$]);
    foreach (events[i]) begin
      start_event(events[i]);
      repeat (EventPeriod - 2) @(negedge clk);
    end
  endtask

  function automatic wac_track make(int bank, bit [NumLayers-1:0] mask, bit limits);
    return env.make_track(bank, mask, limits, limits ? 0 : 60);
  endfunction

  function automatic fit_event random_event(int index, int bank, int max_tracks, bit limits,
                                            int min_layers);
    wac_track tracks[$];
    repeat (env.rand_range(
        0, max_tracks
    ))
    tracks.push_back(make(bank, env.random_mask(min_layers, 6), limits));
    return new_event(index % NumBufs, bank, tracks);
  endfunction

  bit tables_ok;

  function automatic void reference_tables();
    string dir;
    if (!$value$plusargs("TABLES=%s", dir)) dir = "tables";
    tables_ok = env.load_reference(0, dir) && env.load_reference(1, dir);
    if (!tables_ok) error({"reference tables not found in ", dir});
    publish_tables();
  endfunction

  // ==========================================================================
  // TESTS
  // ==========================================================================
  task automatic test_typical();
    fit_event events[$];
    reference_tables();
    for (int i = 0; i < 8; i++) events.push_back(random_event(i, i % 2, 32, 1'b0, 4));
    run_events(events);
  endtask

  task automatic test_field_limits();
    fit_event events[$];
    reference_tables();
    for (int i = 0; i < 8; i++) events.push_back(random_event(i, i % 2, 32, 1'b1, 4));
    run_events(events);
  endtask

  task automatic test_saturate();
    fit_event events[$];
    for (int i = 0; i < 10; i++) begin
      env.load_random(0);
      env.load_random(1);
      publish_tables();
      events.delete();
      events.push_back(random_event(i, i % 2, 32, 1'b1, 2));
      run_events(events);
      repeat (EventPeriod) @(negedge clk);
    end
  endtask

  task automatic test_few_layers();
    fit_event events[$];
    reference_tables();
    for (int i = 0; i < 6; i++) begin
      wac_track tracks[$];
      repeat (env.rand_range(1, 20)) tracks.push_back(make(i % 2, env.random_mask(2, 3), i >= 3));
      repeat (env.rand_range(0, 6)) tracks.push_back(make(i % 2, env.random_mask(4, 6), i >= 3));
      tracks.shuffle();
      events.push_back(new_event(i % NumBufs, i % 2, tracks));
    end
    run_events(events);
  endtask

  task automatic test_no_track();
    fit_event events[$];
    wac_track none  [$];
    wac_track three [$];
    reference_tables();
    repeat (3) three.push_back(make(0, 6'b111111, 1'b0));
    events.push_back(new_event(0, 0, none));
    events.push_back(new_event(1, 0, three));
    events.push_back(new_event(2, 1, none));
    events.push_back(new_event(0, 0, none));
    run_events(events);
  endtask

  task automatic test_full_32();
    fit_event events[$];
    wac_track tracks[$];
    reference_tables();
    repeat (MaxTracks) tracks.push_back(make(1, env.random_mask(2, 6), 1'b0));
    events.push_back(new_event(2, 1, tracks));
    run_events(events);
  endtask

  task automatic test_back_to_back();
    fit_event events[$];
    reference_tables();
    env.load_random(1);
    publish_tables();
    for (int i = 0; i < 2; i++) begin
      wac_track tracks[$];
      repeat (MaxTracks) tracks.push_back(make(i, env.random_mask(2, 6), i == 1));
      events.push_back(new_event(i, i, tracks));
    end
    run_events(events);
  endtask

  task automatic test_random_stream();
    fit_event events[$];
    reference_tables();
    env.load_random(1);
    publish_tables();
    for (int i = 0; i < 24; i++)
      events.push_back(random_event(i, env.rand_range(0, 1), 32, env.rand32() % 2 == 0, 2));
    run_events(events);
  endtask

  // ==========================================================================
  // MAIN
  // ==========================================================================
  initial begin
    string       test;
    int unsigned seed_value;

    if (!$value$plusargs("TEST=%s", test)) test = "typical";
    if (!$value$plusargs("SEED=%d", seed_value)) seed_value = 1;
    env         = new(seed_value);
    failure     = "";
    next_seq    = int'(env.rand32() % 256);
    cycle       = 0;
    worst_slack = -1000;
    fit_start   = '0;
    kept_bits   = '0;
    for (int buffer = 0; buffer < NumBufs; buffer++) begin
      clear_due[buffer] = -1;
      snapshot[buffer]  = '0;
    end
    publish_tables();

    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    case (test)
      "typical":       test_typical();
      "field_limits":  test_field_limits();
      "saturate": begin
        test_saturate();
        if (clamped_result == 0 || clamped_residual == 0 || chi2_full == 0)
          error("stimulus: a clamp was not reached");
      end
      "few_layers":    test_few_layers();
      "no_track":      test_no_track();
      "full_32":       test_full_32();
      "back_to_back":  test_back_to_back();
      "random_stream": test_random_stream();
      default:         error({"unknown test ", test});
    endcase
    repeat (2 * EventPeriod) @(negedge clk);

    if (pending.size() > 0)
      error($sformatf("%0d events not ended, seq %0d first", pending.size(), pending[0].seq));
    for (int buffer = 0; buffer < NumBufs; buffer++)
    if (clear_due[buffer] >= 0) error($sformatf("buffer %0d never cleared", buffer));
    if (fitc_reads != fitc_reads_due)
      error($sformatf("%0d fit-constant reads, expected %0d", fitc_reads, fitc_reads_due));

    if (failure == "")
      $display(
          "PASS fit_%s (%0d events, %0d tracks, clamps %0d/%0d/%0d, end by S_FIT + 2 n + %0d)",
          test,
          events_seen,
          tracks_seen,
          clamped_result,
          clamped_residual,
          chi2_full,
          worst_slack
      );
    else $display("FAIL fit_%s: %s", test, failure);
    $finish;
  end

endmodule
