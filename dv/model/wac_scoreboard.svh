// ============================================================================
// OUTPUT SCOREBOARD
// ============================================================================
class wac_scoreboard;
  wac_model ref_model;
  int errors;
  int events_checked;
  int events_lost;
  int max_printed = 50;

  int lost_since_header;
  wac_expected current;  // event on the output
  beat_t beats[$];
  bit lasts[$];
  int beat_index;
  bit waiting;  // a beat was presented and not taken in the previous cycle
  beat_t taken_tracks[$];  // track beats of the current event taken so far

  int free_buffers = NumResultBufs;
  int peak_buffers;  // most result buffers in use at once
  int events_refused;
  longint unsigned counter_offset[NumCounters];
  wac_store_check store_check;  // null until a test switches it on

  // A reset builds a new scoreboard, so the dump file is shared by all of them.
  static int fit_dump;
  static bit fit_dump_opened;
  int fit_lines;

  function new(wac_model model);
    string path;
    ref_model = model;
    if (!fit_dump_opened && $value$plusargs("FIT_DUMP=%s", path)) begin
      fit_dump_opened = 1'b1;
      fit_dump = $fopen(path, "w");
      if (fit_dump == 0) error(-1, $sformatf("cannot open the fit dump %s", path));
    end
  endfunction

  function void error(longint cycle, string text);
    errors++;
    if (errors <= max_printed) $display("ERROR wac_scoreboard cycle %0d: %s", cycle, text);
    if (errors == max_printed) $display("ERROR wac_scoreboard: further errors are counted only");
  endfunction

  // ==========================================================================
  // STORE VIEW
  // ==========================================================================
  // A test with disk links switches the store view check on before its
  // first event and calls store_cycle in every cycle after the link words.
  function void check_store(bit barrel_links = 1'b1);
    if (store_check == null) store_check = new(ref_model, this);
    store_check.barrel_links = barrel_links;
  endfunction

  function void store_cycle(longint cycle, ef_out_t ef_out[NumLinks],
                            run_t disk_run[NumBufs][NumDisks][NumEnds]);
    if (store_check != null) store_check.store_cycle(cycle, ef_out, disk_run);
  endfunction

  function void out_cycle(longint cycle, bit tvalid, bit tready, bit [127:0] data, bit tlast);
    bit slot_now = 1'b0;

    take_buffers();

    while (ref_model.num_expected() > 0 && ref_model.peek_expected().release_cycle <= cycle) begin
      wac_expected next = ref_model.pop_expected();
      if (next.release_cycle < cycle) begin
        error(cycle, $sformatf("event tag %02h seq %02h was due at %0d and reached the scoreboard late",
                               next.tag, next.seq, next.release_cycle));
        continue;
      end
      slot_now = start_event(next, tready);
    end

    check_beat(cycle, slot_now, tvalid, tready, data, tlast);
  endfunction

  // ==========================================================================
  // RESULT BUFFERS
  // ==========================================================================
  // The block takes a buffer at the event's first track, flag or class count
  // write, which the model cannot time, so the model takes it at t0, the
  // earliest such write. A buffer freed in a cycle serves takes of the next.
  function void take_buffers();
    while (ref_model.accepted_queue.size() > 0) begin
      wac_expected next = ref_model.accepted_queue.pop_front();
      if (free_buffers > 0) begin
        free_buffers--;
        next.result_buffer = NumResultBufs - 1 - free_buffers;
        peak_buffers = max_int(peak_buffers, NumResultBufs - free_buffers);
      end else begin
        next.result_buffer = -2;
      end
    end
  endfunction

  // ==========================================================================
  // SLOT
  // ==========================================================================
  // The lost count is cleared when a header is presented, so an event whose
  // own header is not taken is reported in the next header.
  function bit start_event(wac_expected next, bit tready);
    beat_t header = next.header;

    if (next.result_buffer == -2) begin
      events_lost++;
      events_refused++;
      lost_since_header++;
      return 1'b0;
    end

    if (current != null) begin
      events_lost++;
      lost_since_header++;
      free_buffers++;
      return 1'b0;
    end

    header[107:100] = 8'(min_int(lost_since_header, 255));
    lost_since_header = 0;
    beats.delete();
    lasts.delete();
    taken_tracks.delete();
    beats.push_back(header);
    lasts.push_back(1'b0);

    if (!tready) begin
      events_lost++;
      lost_since_header++;
      beats.push_back(make_close(BeatLost, next.tag, next.seq));
      lasts.push_back(1'b1);
    end else if (next.tracks.size() == 0) begin
      beats.push_back(make_close(BeatTrailer, next.tag, next.seq));
      lasts.push_back(1'b1);
    end else begin
      foreach (next.tracks[i]) begin
        beats.push_back(next.tracks[i]);
        lasts.push_back(i == next.tracks.size() - 1);
      end
    end

    current = next;
    beat_index = 0;
    return 1'b1;
  endfunction

  // ==========================================================================
  // BEATS
  // ==========================================================================
  function void check_beat(longint cycle, bit slot_now, bit tvalid, bit tready, beat_t data,
                           bit tlast);
    if (current == null) begin
      if (tvalid) error(cycle, $sformatf("beat %032h with no event due", data));
      waiting = 1'b0;
      return;
    end

    if (!tvalid) begin
      if (slot_now)
        error(cycle, $sformatf("header of tag %02h seq %02h not presented at its slot",
                               current.tag, current.seq));
      else if (waiting)
        error(cycle, $sformatf("TVALID dropped while beat %0d of tag %02h seq %02h waited",
                               beat_index, current.tag, current.seq));
      waiting = 1'b0;
      return;
    end

    if (data != beats[beat_index] || tlast != lasts[beat_index])
      error(cycle, $sformatf("tag %02h seq %02h beat %0d: expected %032h last %0d, got %032h last %0d",
                             current.tag, current.seq, beat_index, beats[beat_index],
                             lasts[beat_index], data, tlast));

    waiting = !tready;
    if (!tready) return;
    if (data[127:124] == BeatTrack && beat_index > 0 && beat_index <= current.track_data.size()) begin
      check_track(cycle, current, beat_index - 1, data);
      dump_fit(current, beat_index - 1, data);
      taken_tracks.push_back(data);
    end
    beat_index++;
    if (beat_index == beats.size()) begin
      check_shared(cycle, current);
      events_checked++;
      free_buffers++;
      current = null;
    end
  endfunction

  // ==========================================================================
  // TRACK INVARIANTS
  // ==========================================================================
  // The reported lanes must hold minmax >= 0 over the reported layers in both
  // views, with the hits of the model's track behind the beat.
  function void check_track(longint cycle, wac_expected event_data, int index, beat_t data);
    wac_track track = event_data.track_data[index];
    wac_tables tables = event_data.tables;
    bit [NumLayers-1:0] mask = data[35:30];
    int c = int'(data[26:22]);
    int t = int'(data[21:17]);
    int rphi_lo = -(1 << 30);
    int rphi_hi = 1 << 30;
    int rz_lo = tables.z0_min();
    int rz_hi = tables.z0_max();
    string where = $sformatf("tag %02h seq %02h track %0d", event_data.tag, event_data.seq, index);

    for (int layer = 0; layer < NumLayers; layer++) begin
      wac_hit hit = track.hit[layer];
      if (!mask[layer]) continue;
      if (hit == null) begin
        error(cycle, $sformatf("%s: layer %0d reported without a hit of the model", where, layer));
        return;
      end
      rphi_lo = max_int(rphi_lo, hit.lead - tables.rphi_const(layer, c));
      rphi_hi = min_int(rphi_hi, hit.trail - tables.rphi_const(layer, c));
      rz_lo = max_int(rz_lo, hit.z_lo - tables.rz_const(layer, t));
      rz_hi = min_int(rz_hi, hit.z_hi - tables.rz_const(layer, t));
    end
    if (rphi_hi - rphi_lo < 0)
      error(cycle, $sformatf("%s: mask %02h fails r-phi minmax at lane %0d (%0d > %0d)", where,
                             mask, c, rphi_lo, rphi_hi));
    if (rz_hi - rz_lo < 0)
      error(cycle, $sformatf("%s: mask %02h fails r-z minmax at lane %0d (%0d > %0d)", where, mask,
                             t, rz_lo, rz_hi));
  endfunction

  // No two reported tracks of one event may be duplicates.
  function void check_shared(longint cycle, wac_expected event_data);
    int limit;
    if (event_data.tables == null) return;
    limit = event_data.tables.n_shared();
    if (limit == 0) return;
    for (int i = 0; i < taken_tracks.size(); i++) begin
      for (int j = i + 1; j < taken_tracks.size(); j++) begin
        wac_track a = event_data.track_data[i];
        wac_track b = event_data.track_data[j];
        bit [NumLayers-1:0] both = taken_tracks[i][35:30] & taken_tracks[j][35:30];
        int same = 0;
        for (int layer = 0; layer < NumLayers; layer++)
          if (both[layer] && a.addr[layer] == b.addr[layer]) same++;
        if (same >= limit)
          error(cycle, $sformatf("tag %02h seq %02h: tracks %0d and %0d share %0d hits",
                                 event_data.tag, event_data.seq, i, j, same));
      end
    end
  endfunction

  // ==========================================================================
  // FIT DUMP
  // ==========================================================================
  // One line per reported track of four layers or more: the fit inputs of the
  // model and the block's rho and z0 from the beat.
  function void dump_fit(wac_expected event_data, int index, beat_t data);
    wac_track track = event_data.track_data[index];
    string u_text = "";
    string v_text = "";
    if (fit_dump == 0 || track.entry < 0) return;
    for (int layer = 0; layer < NumLayers; layer++) begin
      if (layer > 0) begin
        u_text = {u_text, ","};
        v_text = {v_text, ","};
      end
      u_text = {u_text, $sformatf("%0d", track.u[layer])};
      v_text = {v_text, $sformatf("%0d", track.v[layer])};
    end
    $fdisplay(fit_dump, "track tag=%02h seq=%02h mask=%0d region=%0d u=%s v=%s rho=%0d z0=%0d rho_grid=%0d z0_grid=%0d",
              event_data.tag, event_data.seq, track.mask, track.region, u_text, v_text,
              int'(signed'(data[123:106])), int'(signed'(data[69:52])),
              event_data.tables.rho_grid(track.lane), 32 * track.z0_sum());
    fit_lines++;
  endfunction

  // ==========================================================================
  // COUNTERS
  // ==========================================================================
  // Called after the last release, with every COUNT[n] as read.
  function longint unsigned expected_count(int index);
    longint unsigned value = ref_model.counts[index];
    if (index == int'(CntLost)) value += longint'(events_lost);
    value -= counter_offset[index];
    return (value > 64'hffff_ffff) ? 64'hffff_ffff : value;
  endfunction

  function void check_counters(int unsigned counts[]);
    if (counts.size() < NumCounters)
      error(-1, $sformatf("%0d counters read, %0d expected", counts.size(), NumCounters));
    for (int index = 0; index < NumCounters && index < counts.size(); index++) begin
      if (longint'(counts[index]) != expected_count(index))
        error(-1, $sformatf("COUNT[%0d] reads %0d, the model has %0d", index, counts[index],
                            expected_count(index)));
    end
  endfunction

  // A write to COUNT[index], valid while no event is in flight.
  function void clear_counter(int index);
    counter_offset[index] = ref_model.counts[index] + ((index == int'(CntLost)) ? events_lost : 0);
  endfunction

  // ==========================================================================
  // END OF TEST
  // ==========================================================================
  function void final_check();
    if (current != null)
      error(-1, $sformatf("tag %02h seq %02h ended after %0d of %0d beats", current.tag,
                          current.seq, beat_index, beats.size()));
    while (ref_model.num_expected() > 0) begin
      wac_expected next = ref_model.pop_expected();
      error(-1, $sformatf("tag %02h seq %02h due at %0d never seen", next.tag, next.seq,
                          next.release_cycle));
    end
    if (ref_model.num_unfinished() > 0)
      error(-1, $sformatf("%0d accepted events still being framed", ref_model.num_unfinished()));
    if (store_check != null) store_check.final_check();
    if (fit_dump != 0) $fflush(fit_dump);
    $display("wac_scoreboard: %0d events checked, %0d lost, %0d refused a result buffer, %0d errors",
             events_checked, events_lost, events_refused, errors);
    $display("wac_scoreboard: at most %0d of %0d result buffers in use", peak_buffers,
             NumResultBufs);
  endfunction
endclass
