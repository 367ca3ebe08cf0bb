typedef class nb_env;

class nb_dec_monitor;
  virtual nb_top_if bus;

  function new(virtual nb_top_if bus);
    this.bus = bus;
  endfunction

  function observed_t sample ();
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
  nb_env     env;
  expect_t   expected       [$];
  int        histogram[int];
  int        decisions;
  int        errored;
  int        accepted;
  int        word_bits;
  int        vetoed;
  int        live_compared;
  int        live_accepts;
  int        replayed;
  int        unknown_words;
  int        rail_high;
  int        rail_low;
  bit        keep;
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
    bit      word_ok;
    string   free_text;
    while (expected.size() != 0 && expected[0].due < cycle) begin
      item = expected.pop_front();
      env.fail(
          $sformatf(
          "no decision for slot %0d crossing %0d at cycle %0d", item.slot, item.crossing, item.due
          ));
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
      env.fail($sformatf(
               "decision crossing %0d at cycle %0d, expected crossing %0d at cycle %0d",
               seen.crossing,
               cycle,
               item.crossing,
               item.due
               ));
      if (seen.crossing == item.crossing) void'(expected.pop_front());
      return;
    end
    void'(expected.pop_front());
    env.checks++;
    if (keep) kept[item.slot] = seen;
    if (item.word_unknown) unknown_words++;
    if (item.check_score) word_bits += $countones(item.word);
    if (item.check_score)
      for (int c = 0; c < TbClasses; c++) begin
        if (score_t'(item.score[18*c+:18]) == score_t'(ScoreMax)) rail_high++;
        if (score_t'(item.score[18*c+:18]) == score_t'(ScoreMin)) rail_low++;
      end
    word_ok = item.word_unknown || word_match(item, seen);
    free_text = item.free != 0 ? $sformatf(", either due value for word bits %08h", item.free) : "";
    if (!word_ok || seen.error !== item.error ||
        seen.playback !== item.playback || seen.crossing !== item.crossing ||
        seen.epoch !== item.epoch || (item.check_score && seen.score !== item.score))
      env.fail($sformatf(
               {
                 "slot %0d: seen word %08h accept %0d error %0d playback %0d ",
                 "crossing %0d epoch %0d score %018h, expected %08h %0d %0d %0d %0d %0d ",
                 "%018h%s%s"
               },
               item.slot,
               seen.word,
               seen.accept,
               seen.error,
               seen.playback,
               seen.crossing,
               seen.epoch,
               seen.score,
               item.word,
               item.accept,
               item.error,
               item.playback,
               item.crossing,
               item.epoch,
               item.score,
               item.word_unknown && !item.check_score ? ", word, accept and score not compared" :
                   item.word_unknown ? ", word and accept not compared" :
                   item.check_score ? "" : ", score not compared",
               free_text
               ));
    if (item.playback) replayed++;
    // accept counts of the model, over the decisions whose word and accept were compared
    if (!item.playback && !item.error && !item.word_unknown) begin
      live_compared++;
      if (item.accept) live_accepts++;
    end
    if (item.last_beat >= 0 && item.check_score) begin
      latency = int'(cycle - item.last_beat) - out_delay;
      if (histogram.exists(latency)) histogram[latency]++;
      else histogram[latency] = 1;
    end
  endfunction

  // A free word bit may take either due value, with the accept that the model gives for it. Every
  // other bit is compared as usual.
  function bit word_match(expect_t item, observed_t seen);
    if (item.free == 0) return seen.word === item.word && seen.accept === item.accept;
    for (int value = 0; value < 2; value++) begin
      if (seen.word === item.free_words[32*value+:32] && seen.accept === item.free_accept[value])
        return 1;
    end
    return 0;
  endfunction

  // bins are the cycles from the lead-0 beat 3 to dec_valid_o, less the output delay
  function void print_histogram();
    $display("latency histogram of unerrored decisions:");
    foreach (histogram[latency]) begin
      $display("  L = %0d cycles: %0d decisions", latency, histogram[latency]);
    end
  endfunction
endclass
