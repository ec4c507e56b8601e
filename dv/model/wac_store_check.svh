// ============================================================================
// STORE VIEW CHECK
// ============================================================================
// No disk hit reaches a track yet, so the disk front end is checked at the
// hit store's inputs (ef_out of wac_top) and at its disk run bounds
// (disk_run of wac_top). The testbench calls store_cycle once per cycle,
// after the model has seen the cycle's link words.
typedef class wac_scoreboard;

class wac_store_check;
  wac_model ref_model;
  wac_scoreboard board;
  bit barrel_links = 1'b1;  // compare the hits of the barrel links too
  int events_checked;
  int hits_checked;
  int runs_checked;

  ef_hit_t seen[NumLinks][int][$];  // by link and seq, until the event's index strobe
  wac_frame waiting[$];  // accepted, index strobe still to come
  wac_frame holding[$];  // indexed, disk runs still held
  wac_frame skipped[$];  // framed with every disk link masked, not compared

  // The index strobe of an event comes at s + 88 and its hits reach the
  // store before it. One cycle of slack is left for where a monitor samples
  // ef_out. The disk runs are compared twice while the store holds them,
  // two cycles after the strobe and in the last cycle of the event's reads.
  localparam int HitSlack = 1;
  localparam int RunFirst = int'(IndexOffset) + 2;
  localparam int RunLast = int'(SeedOffset) + HitReadSpan - 1;

  function new(wac_model model, wac_scoreboard scoreboard);
    ref_model = model;
    board = scoreboard;
    ref_model.watch_store = 1'b1;
  endfunction

  function bit has_disks(wac_frame frame);
    return frame.links[NumLinks-1:NumBarrelLinks] != '0;
  endfunction

  // ==========================================================================
  // ONE CYCLE
  // ==========================================================================
  // Events framed with every disk link masked are not compared, so the check
  // costs nothing in the barrel-only tests.
  function void store_cycle(longint cycle, ef_out_t ef_out[NumLinks],
                            run_t disk_run[NumBufs][NumDisks][NumEnds]);
    while (ref_model.store_frames.size() > 0) begin
      wac_frame frame = ref_model.store_frames.pop_front();
      if (has_disks(frame)) waiting.push_back(frame);
      else skipped.push_back(frame);
    end
    while (skipped.size() > 0 && cycle >= skipped[0].s + longint'(IndexOffset) + HitSlack)
      void'(skipped.pop_front());
    if (waiting.size() == 0 && holding.size() == 0) return;

    for (int link = 0; link < NumLinks; link++) begin
      if (ef_out[link].valid) take_hit(cycle, link, ef_out[link].data);
    end

    while (waiting.size() > 0 && cycle >= waiting[0].s + longint'(IndexOffset) + HitSlack) begin
      wac_frame frame = waiting.pop_front();
      compare_hits(cycle, frame);
      holding.push_back(frame);
    end

    foreach (holding[i]) begin
      if (cycle == holding[i].s + RunFirst || cycle == holding[i].s + RunLast)
        compare_runs(cycle, holding[i], disk_run[holding[i].buffer]);
    end
    while (holding.size() > 0 && cycle >= holding[0].s + RunLast) void'(holding.pop_front());
  endfunction

  // A hit whose event has no index strobe to come was written too late, or
  // belongs to no accepted event.
  function void take_hit(longint cycle, int link, ef_hit_t data);
    foreach (waiting[i]) begin
      if (waiting[i].seq == data.seq) begin
        seen[link][int'(data.seq)].push_back(data);
        return;
      end
    end
    foreach (skipped[i]) if (skipped[i].seq == data.seq) return;
    board.error(cycle, $sformatf("link %0d: hit of seq %02h buffer %0d with no accepted event before its index strobe",
                                 link, data.seq, data.buffer));
  endfunction

  // ==========================================================================
  // EDGE FORMER HITS
  // ==========================================================================
  function void compare_hits(longint cycle, wac_frame frame);
    int seq = int'(frame.seq);

    events_checked++;
    if (frame.proc == null) begin
      board.error(cycle, $sformatf("seq %02h: still framed by the model at its index strobe", frame.seq));
      foreach (seen[link]) seen[link].delete(seq);
      return;
    end

    for (int link = 0; link < NumLinks; link++) begin
      ef_hit_t got[$];
      wac_hit want[$] = frame.proc.emitted[link];

      if (seen[link].exists(seq)) got = seen[link][seq];
      seen[link].delete(seq);
      if (link < int'(NumBarrelLinks) && !barrel_links) continue;

      for (int i = 0; i < got.size() && i < want.size(); i++) begin
        string diff = hit_diff(frame, want[i], got[i]);
        hits_checked++;
        if (diff != "") begin
          board.error(cycle, $sformatf("seq %02h link %0d hit %0d of %0d: %s", frame.seq, link, i,
                                       want.size(), diff));
          break;
        end
      end
      if (got.size() != want.size())
        board.error(cycle, $sformatf("seq %02h link %0d: %0d hits emitted, the model has %0d",
                                     frame.seq, link, got.size(), want.size()));
    end
  endfunction

  // The spare bits of a hit are not specified and are not compared, nor is
  // end_minus of a barrel hit.
  function string hit_diff(wac_frame frame, wac_hit want, ef_hit_t got);
    string diff = "";
    if (int'(got.buffer) != frame.buffer)
      diff = {diff, $sformatf(" buffer %0d (expected %0d)", got.buffer, frame.buffer)};
    if (got.disk != want.disk) diff = {diff, $sformatf(" disk %0b (expected %0b)", got.disk, want.disk)};
    if (want.disk && got.end_minus != want.end_minus)
      diff = {diff, $sformatf(" end_minus %0b (expected %0b)", got.end_minus, want.end_minus)};
    if (int'(got.layer) != want.layer)
      diff = {diff, $sformatf(" layer %0d (expected %0d)", got.layer, want.layer)};
    if (got.hit.lead != phi_t'(want.lead) || got.hit.trail != phi_t'(want.trail))
      diff = {diff, $sformatf(" lead/trail %0d/%0d (expected %0d/%0d)", got.hit.lead, got.hit.trail,
                              want.lead, want.trail)};
    if (got.hit.z_lo != z_t'(want.z_lo) || got.hit.z_hi != z_t'(want.z_hi))
      diff = {diff, $sformatf(" z %0d/%0d (expected %0d/%0d)", got.hit.z_lo, got.hit.z_hi,
                              want.z_lo, want.z_hi)};
    if (got.hit.src != want.src)
      diff = {diff, $sformatf(" src %0d (expected %0d)", got.hit.src, want.src)};
    return diff;
  endfunction

  // ==========================================================================
  // DISK RUN BOUNDS
  // ==========================================================================
  // A disk neighbor's cut marks both end runs of its disk.
  function void compare_runs(longint cycle, wac_frame frame, run_t runs[NumDisks][NumEnds]);
    if (frame.proc == null) return;
    for (int disk = 0; disk < NumDisks; disk++) begin
      for (int end_minus = 0; end_minus < NumEnds; end_minus++) begin
        run_t got = runs[disk][end_minus];
        int start = frame.proc.disk_start[disk][end_minus];
        int stop = frame.proc.disk_stop[disk][end_minus];
        int home_end = frame.proc.disk_home_end[disk][end_minus];
        bit cut_left = frame.proc.disk_cut[disk][SrcLeft];
        bit cut_right = frame.proc.disk_cut[disk][SrcRight];
        runs_checked++;
        if (int'(got.start) != start || int'(got.stop) != stop || int'(got.home_end) != home_end)
          board.error(cycle, $sformatf("seq %02h buffer %0d disk %0d %s end: run %0d..%0d home end %0d, expected %0d..%0d home end %0d",
                                       frame.seq, frame.buffer, disk, (end_minus == 1) ? "negative" : "positive",
                                       got.start, got.stop, got.home_end, start, stop, home_end));
        if (got.cut_left != cut_left || got.cut_right != cut_right)
          board.error(cycle, $sformatf("seq %02h buffer %0d disk %0d %s end: cut %0b%0b, expected %0b%0b",
                                       frame.seq, frame.buffer, disk, (end_minus == 1) ? "negative" : "positive",
                                       got.cut_left, got.cut_right, cut_left, cut_right));
      end
    end
  endfunction

  // ==========================================================================
  // END OF TEST
  // ==========================================================================
  function void final_check();
    foreach (seen[link]) begin
      foreach (seen[link][seq]) begin
        if (seen[link][seq].size() > 0)
          board.error(-1, $sformatf("link %0d: %0d hits of seq %02h never compared", link,
                                    seen[link][seq].size(), seq));
      end
    end
    $display("wac_store_check: %0d events, %0d hits and %0d end runs compared", events_checked,
             hits_checked, runs_checked);
  endfunction
endclass
