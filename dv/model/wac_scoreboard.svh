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

  function new(wac_model model);
    ref_model = model;
  endfunction

  function void error(longint cycle, string text);
    errors++;
    if (errors <= max_printed) $display("ERROR wac_scoreboard cycle %0d: %s", cycle, text);
    if (errors == max_printed) $display("ERROR wac_scoreboard: further errors are counted only");
  endfunction

  function void out_cycle(longint cycle, bit tvalid, bit tready, bit [127:0] data, bit tlast);
    bit slot_now = 1'b0;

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
  // SLOT
  // ==========================================================================
  // Loss for want of a result buffer is not modelled. Accepted events start
  // at least 56 cycles apart, so at most seven are between t0 and release,
  // and with the one on the output they fit the eight buffers.
  // The lost count is cleared when a header is presented, so an event whose
  // own header is not taken is reported in the next header.
  function bit start_event(wac_expected next, bit tready);
    beat_t header = next.header;

    if (current != null) begin
      events_lost++;
      lost_since_header++;
      return 1'b0;
    end

    header[107:100] = 8'(min_int(lost_since_header, 255));
    lost_since_header = 0;
    beats.delete();
    lasts.delete();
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
    beat_index++;
    if (beat_index == beats.size()) begin
      events_checked++;
      current = null;
    end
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
    $display("wac_scoreboard: %0d events checked, %0d lost, %0d errors", events_checked,
             events_lost, errors);
  endfunction
endclass
