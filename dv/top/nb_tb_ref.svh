typedef class nb_env;

// link alignment as the interface rules state it, fed with the beats on the pins
class nb_link_ref;
  nb_env      env;
  int         link;

  bit         in_record;
  int         expected_beat;
  bit [11:0]  id;
  bit [5:0]   flags;
  bit [RecordWidth-1:0] data;

  bit         locked;
  int         lead;
  int         candidate_lead;
  int         candidate_count;
  entry_t     buffer[longint];

  int         dropped;
  int         flagged;
  bit [4:0]   sticky;

  function new(nb_env env, int link);
    this.env = env;
    this.link = link;
  endfunction

  function void reset();
    in_record = 0;
    unlock();
    sticky = 0;
  endfunction

  function void unlock();
    locked = 0;
    lead = 0;
    candidate_count = 0;
    buffer.delete();
  endfunction

  function void resync_seen();
    if (in_record) flags[CauseResync] = 1;
  endfunction

  function void observe(longint cycle, beat_t beat);
    if (!beat.valid) return;
    if (beat.beat == 0 && in_record) begin
      flags[CauseMissing] = 1;
      finish(cycle - 1);
    end
    if (!in_record) begin
      in_record = 1;
      flags = 0;
      data = 0;
      id = beat.crossing;
      expected_beat = 0;
    end
    if (beat.beat > expected_beat) flags[CauseMissing] = 1;
    else if (beat.beat < expected_beat) flags[CauseFraming] = 1;
    if (beat.crossing != id) flags[CauseFraming] = 1;
    if (beat.last && beat.beat != 3) flags[CauseFraming] = 1;
    data[TbLinkWidth*beat.beat+:TbLinkWidth] = beat.data;
    expected_beat = beat.beat + 1;
    if (beat.beat == 3 || beat.last) begin
      if (beat.beat != 3) flags[CauseMissing] = 1;
      finish(cycle);
    end
  endfunction

  function void finish(longint cycle);
    longint read_slot;
    int     match_count;
    int     match_lead;
    longint slot;
    bit     clean;
    entry_t entry;
    in_record = 0;
    if (!env.run_known) return;
    read_slot = env.read_slot_after(cycle + 2);
    match_count = 0;
    match_lead = 0;
    for (int d = 0; d < 4; d++) begin
      if (env.crossing_at(read_slot + d) == id) begin
        match_count++;
        match_lead = d;
      end
    end
    clean = (flags & 6'b010011) == 0;
    entry.valid = 1;
    entry.id = id;
    entry.data = data;
    entry.end_cycle = cycle;
    entry.cause = flags;
    if (!locked) begin
      if (match_count != 1) begin
        dropped++;
        sticky[CauseMisaligned] = 1;
        env.cause_seen[IrqLinkError] = 1;
        return;
      end
      if (clean) begin
        locked = 1;
        lead = match_lead;
      end
      slot = read_slot + match_lead;
    end else begin
      if (match_count == 1 && match_lead != lead) begin
        if (candidate_count != 0 && candidate_lead == match_lead) candidate_count++;
        else begin
          candidate_lead = match_lead;
          candidate_count = 1;
        end
      end else candidate_count = 0;
      if (candidate_count == 4) begin
        lead = candidate_lead;
        candidate_count = 0;
      end
      slot = read_slot + lead;
      if (env.crossing_at(slot) != id) begin
        bit late;
        late = 0;
        for (int back = 1; back <= 3; back++)
          if (read_slot - back >= 0 && env.crossing_at(read_slot - back) == id) late = 1;
        if (late) entry.cause[CauseLate] = 1;
        else entry.cause[CauseMisaligned] = 1;
      end
    end
    if (buffer.exists(slot)) entry.cause[CauseFraming] = 1;
    if (entry.cause != 0) begin
      flagged++;
      sticky |= entry.cause[4:0];
      env.cause_seen[IrqLinkError] = 1;
    end
    buffer[slot] = entry;
  endfunction

  // LINK_STATUS order: framing, missing beat, misaligned, late, resync
  function bit [4:0] status_bits();
    return {sticky[CauseResync], sticky[CauseLate], sticky[CauseMisaligned], sticky[CauseMissing],
            sticky[CauseFraming]};
  endfunction

  function entry_t take(longint slot);
    entry_t entry;
    entry.valid = 0;
    if (buffer.exists(slot)) begin
      entry = buffer[slot];
      buffer.delete(slot);
    end
    return entry;
  endfunction
endclass

class nb_dec_monitor;
  virtual nb_top_if bus;

  function new(virtual nb_top_if bus);
    this.bus = bus;
  endfunction

  function observed_t sample();
    observed_t seen;
    seen.valid = bus.dec_valid === 1'b1;
    seen.word = bus.dec_word;
    seen.accept = bus.dec_accept;
    seen.error = bus.dec_error;
    seen.playback = bus.dec_playback;
    seen.crossing = bus.dec_crossing;
    seen.epoch = bus.dec_epoch;
    seen.score = bus.dec_score;
    return seen;
  endfunction
endclass

class nb_scoreboard;
  nb_env   env;
  expect_t expected[$];
  int      histogram[int];
  int      decisions;
  int      errored;
  int      accepted;
  int      word_bits;
  int      vetoed;
  int      replayed;
  int      rail_high;
  int      rail_low;
  bit      keep;
  observed_t kept[longint];

  function new(nb_env env);
    this.env = env;
  endfunction

  function void reset();
    expected.delete();
  endfunction

  function void push(expect_t item);
    expected.push_back(item);
  endfunction

  // every expected decision at its cycle, and nothing else
  function void step(longint cycle, observed_t seen, int out_delay);
    expect_t item;
    int      latency;
    while (expected.size() != 0 && expected[0].due < cycle) begin
      item = expected.pop_front();
      env.fail($sformatf("no decision for slot %0d crossing %0d at cycle %0d", item.slot,
                         item.crossing, item.due));
    end
    if (!seen.valid) return;
    decisions++;
    if (seen.error === 1'b1) errored++;
    if (seen.accept === 1'b1) accepted++;
    if (expected.size() == 0) begin
      env.fail($sformatf("unexpected decision crossing %0d epoch %0d", seen.crossing, seen.epoch));
      return;
    end
    item = expected[0];
    if (item.due != cycle) begin
      env.fail($sformatf("decision crossing %0d at cycle %0d, expected crossing %0d at cycle %0d",
                         seen.crossing, cycle, item.crossing, item.due));
      if (seen.crossing == item.crossing) void'(expected.pop_front());
      return;
    end
    void'(expected.pop_front());
    env.checks++;
    if (keep) kept[item.slot] = seen;
    if (item.check_score) word_bits += $countones(item.word);
    if (item.check_score)
      for (int c = 0; c < TbClasses; c++) begin
        if (score_t'(item.score[18*c+:18]) == score_t'(ScoreMax)) rail_high++;
        if (score_t'(item.score[18*c+:18]) == score_t'(ScoreMin)) rail_low++;
      end
    if (seen.word !== item.word || seen.accept !== item.accept || seen.error !== item.error ||
        seen.playback !== item.playback || seen.crossing !== item.crossing ||
        seen.epoch !== item.epoch || (item.check_score && seen.score !== item.score))
      env.fail($sformatf({"slot %0d: seen word %08h accept %0d error %0d playback %0d ",
                          "crossing %0d epoch %0d score %018h, expected %08h %0d %0d %0d %0d %0d ",
                          "%018h%s"}, item.slot, seen.word, seen.accept, seen.error,
                         seen.playback, seen.crossing, seen.epoch, seen.score, item.word,
                         item.accept, item.error, item.playback, item.crossing, item.epoch,
                         item.score, item.check_score ? "" : ", score not compared"));
    if (item.playback) replayed++;
    if (item.last_beat >= 0 && item.check_score) begin
      latency = int'(cycle - item.last_beat) - out_delay;
      if (histogram.exists(latency)) histogram[latency]++;
      else histogram[latency] = 1;
    end
  endfunction

  // bins are the cycles from the lead-0 beat 3 to dec_valid_o, less the output delay
  function void print_histogram();
    $display("latency histogram of unerrored decisions:");
    foreach (histogram[latency])
      $display("  L = %0d cycles: %0d decisions", latency, histogram[latency]);
  endfunction
endclass
