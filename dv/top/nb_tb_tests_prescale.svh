// PRESCALE writes with their access cycle placed in each cycle around the decision of an event
class nb_prescale_tests extends nb_tests;
  localparam int OrbitSlots = 400;
  localparam int WindowStart = 0;
  localparam int WindowLen = 380;
  // Slots from the last event of a trial to the first of the next. The decisions leave, the spy
  // readout is set up, and the writes on either side stay more than 32 cycles from every read.
  localparam int GapSlots = (LatencySpec + 76) / 4 + 1;
  localparam int SetupLead = 52;
  localparam int ClearReads = 36;
  localparam int SampleEvents = 200;
  localparam int OffsetLast = 6;

  typedef struct {
    int algo;
    int old_value;
    int events_before;
    int new_value;
    // percentage of events with the raw result set, 100 for a cut that always passes
    int raw_share;
  } case_t;

  typedef struct {
    int     case_index;
    int     offset;
    int     algo;
    int     old_value;
    int     new_value;
    longint first_slot;
    int     events;
    int     target;
    longint write_cycle;
    bit     spy;
  } trial_t;

  // a pass count that the monitor window of a trial gets beyond the model's own order
  typedef struct {
    longint first_slot;
    longint last_slot;
    int     algo;
    int     delta;
    bit     applied;
  } mon_fix_t;

  case_t           cases          [$];
  bit       [31:0] traced_algos;
  mon_fix_t        mon_fixes      [$];
  longint          cursor;
  int              trials_run;
  int              trials_failed;
  int              spy_trials;
  int              spy_cases[int];
  int              mon_fixed;
  // due bits and pass counts that the order seen moves away from the model's own order
  int              spy_changed;
  int              mon_changed;
  int              raw_counts     [2];
  string           splits[int];

  function new(nb_env env);
    super.new(env);
  endfunction

  static function bit owns(string name);
    return name inside {"prescale_write_order"};
  endfunction

  task run_prescale(string name);
    case (name)
      "prescale_write_order": prescale_write_order();
      default: begin
        $display("TEST FAILED: unknown prescale test %s", name);
        $fatal(1, "unknown test");
      end
    endcase
  endtask

  // slots and cycles
  function longint decision_cycle(longint slot);
    return slot_cycle(slot) + LatencySpec - 2 + env.out_delay;
  endfunction

  function int model_prescale(int algo);
    int value;
    void'(nbm_reg_read(int'(RegPrescale) + 4 * algo, value));
    return value;
  endfunction

  // a trial and the gaps on either side of it lie in one quiet window
  function bit fits(longint first, int events);
    for (longint s = first - GapSlots; s < first + events + GapSlots; s++) begin
      if (!env.window_open(s)) return 0;
    end
    return 1;
  endfunction

  // events after E up to the first one read 32 cycles or more after the write, and enough beyond
  // it to show the new prescale
  function int events_after(int offset, int new_value);
    int reads;
    reads = (LatencySpec - 2 + offset + 32 + 3) / 4;
    return reads + (new_value > 0 && new_value < 8 ? new_value : 2) + 1;
  endfunction

  function void case_add(int algo, int old_value, int events_before, int new_value, int raw_share);
    case_t spec;
    spec.algo = algo;
    spec.old_value = old_value;
    spec.events_before = events_before;
    spec.new_value = new_value;
    spec.raw_share = raw_share;
    cases.push_back(spec);
  endfunction

  // model setup
  function void set_cut(nb_ensemble model, int algo, bit [63:0] cut);
    foreach (model.rows[i]) begin
      row_t row;
      if (model.rows[i] != RowCutBase + algo / 8) continue;
      row = model.data[i];
      row[64*(algo%8)+:64] = cut;
      model.data[i] = row;
    end
  endfunction

  // class 0 scores of the model over random events
  function void class0_scores(nb_ensemble model, ref int scores[$]);
    row_t rows[int];
    foreach (model.rows[i]) rows[model.rows[i]] = model.data[i];
    for (int n = 0; n < SampleEvents; n++) begin
      bit [1023:0] features;
      int          score    [4];
      nbm_features(env.random_payload(), features);
      model_scores(rows, features, score);
      scores.push_back(score[0]);
    end
  endfunction

  // an always true cut, or a class 0 cut that passes about the share of events wanted
  function void cuts_set(nb_ensemble model);
    int scores[$];
    class0_scores(model, scores);
    scores.sort();
    foreach (cases[c]) begin
      int cut;
      cut = ScoreMin;
      if (cases[c].raw_share < 100) cut = scores[SampleEvents*(100-cases[c].raw_share)/100];
      set_cut(model, cases[c].algo, builder.cut(cut, 0, 0, 0, 0));
      traced_algos[cases[c].algo] = 1;
    end
  endfunction

  // The Prescale section's counter rule, written here because the reference model keeps a
  // single counter and cannot give the state of an order that it did not take. The write falls
  // before event split, which starts from the new value with the counter at 0.
  function void order(int old_value, int new_value, bit raw[$], int split, output bit word[$],
                      output bit due[$]);
    longint count;
    longint value;
    count = 0;
    value = old_value;
    foreach (raw[e]) begin
      bit now_due;
      if (e == split) begin
        value = new_value;
        count = 0;
      end
      now_due = value != 0 && count >= value - 1;
      word.push_back(raw[e] && now_due);
      due.push_back(now_due);
      if (raw[e]) count = now_due ? 0 : (count + 1) % (longint'(1) << 24);
    end
  endfunction

  function longint counter_at(int old_value, bit raw[$], int target);
    longint count;
    count = 0;
    for (int e = 0; e < target; e++) begin
      bit now_due;
      now_due = old_value != 0 && count >= old_value - 1;
      if (raw[e]) count = now_due ? 0 : count + 1;
    end
    return count;
  endfunction

  function bit same(bit left[$], bit right[$]);
    if (left.size() != right.size()) return 0;
    foreach (left[e]) if (left[e] != right[e]) return 0;
    return 1;
  endfunction

  function string bits_text(bit bits[$], int target);
    string text;
    text = "";
    foreach (bits[e]) begin
      if (e == target) text = {text, "|"};
      text = {text, bits[e] ? "1" : "0"};
    end
    return text;
  endfunction

  function string signed_text(int value);
    return value < 0 ? $sformatf("%0d", value) : $sformatf("+%0d", value);
  endfunction

  function string split_name(int split, int target);
    return {"E", signed_text(split - target)};
  endfunction

  // writes
  task write_at(bit [11:0] addr, bit [31:0] data, longint done, string what);
    nb_apb_txn txn;
    env.check(env.cycle < done - 12, $sformatf("%s for cycle %0d planned too late", what, done));
    wait (env.cycle >= done - 12);
    apb_hold = 1;
    env.wait_apb_idle();
    wait (env.cycle >= done - 2);
    txn = new();
    txn.write = 1;
    txn.addr = addr;
    txn.data = data;
    txn.strb = 4'hF;
    env.apb.push(txn);
    wait (txn.done);
    apb_hold = 0;
    env.check(txn.done_cycle == done && !txn.err, $sformatf(
              "%s: 0x%03h completed in cycle %0d with pslverr %0d, planned %0d",
              what,
              addr,
              txn.done_cycle,
              txn.err,
              done
              ));
  endtask

  // A write that meets no event: every decision read before it has left, and no event is read
  // from its access cycle for the next 36 cycles.
  task clean_write(bit [11:0] addr, bit [31:0] data, string what);
    longint done;
    bit     clear;
    env.write(addr, data);
    done  = env.cycle;
    clear = env.board.expected.size() == 0;
    for (longint s = (done - env.base + 3) / 4; slot_cycle(s) < done + ClearReads; s++)
      if (!env.window_open(s) || env.intrude.exists(s)) clear = 0;
    env.check(clear, $sformatf("%s in cycle %0d meets an event in flight", what, done));
  endtask

  // one trial
  task trial(int case_index, int offset);
    trial_t t;
    longint first;
    longint last;
    bit     matched;
    bit     due         [$];
    int     model_value;
    int     model_count;
    t.case_index = case_index;
    t.offset = offset;
    t.algo = cases[case_index].algo;
    t.old_value = cases[case_index].old_value;
    t.new_value = cases[case_index].new_value;
    t.target = cases[case_index].events_before;
    t.events = t.target + 1 + events_after(offset, t.new_value);
    // every third offset, the one of D - 2 among them, so that a readout ends before the next
    // ARM, which is refused while it runs
    t.spy = cases[case_index].raw_share == 100 && (offset + 2) % 3 == 0;
    if (t.spy) while (env.spy_reading || env.spy_stopping) env.wait_cycles(1);

    // placement
    first = cursor;
    if (first < now_slot() + GapSlots) first = now_slot() + GapSlots;
    while (!fits(first, t.events)) first++;
    last = first + t.events - 1;
    t.first_slot = first;
    t.write_cycle = decision_cycle(first + t.target) + offset;
    for (int e = 0; e < t.events; e++) begin
      env.intrude[first+e] = 1;
      env.trace_algo[first+e] = t.algo;
      env.trace_free[first+e] = decision_cycle(first + e) > t.write_cycle;
    end

    // old value with the counter at 0, the algorithm and three others unmasked
    write_at(RegPrescale + 12'(4 * t.algo), t.old_value, slot_cycle(first) - SetupLead,
             "PRESCALE before the trial");
    env.check(env.board.expected.size() == 0, "PRESCALE before the trial meets an event in flight");
    model_value = model_prescale(t.algo);
    model_count = nbm_prescale_counter(t.algo);
    env.check(model_value == t.old_value && model_count == 0, $sformatf(
              "model PRESCALE %0d counter %0d for algorithm %0d after writing %0d",
              model_value,
              model_count,
              t.algo,
              t.old_value
              ));
    begin
      bit [31:0] mask;
      mask = '1;
      mask[t.algo] = 0;
      for (int k = 0; k < 3; k++) begin
        int other;
        do other = env.rng.below(NumAlgos); while (traced_algos[other]);
        mask[other] = 0;
      end
      clean_write(RegMask, mask, "MASK");
    end
    if (t.spy) begin
      clean_write(RegSpyCtrl, SpyArm | SpyStopOnError, "ARM");
      env.check(env.spy_capturing, "ARM before a trial refused");
    end
    env.check(env.cycle + ClearReads <= slot_cycle(first), $sformatf(
              "setup of the trial at slot %0d ends in cycle %0d", first, env.cycle));

    // the write
    write_at(RegPrescale + 12'(4 * t.algo), t.new_value, t.write_cycle, "PRESCALE in the trial");
    if (t.spy) begin
      wait (env.cycle >= slot_cycle(last) + 1);
      env.write(RegSpyCtrl, SpyStop | SpyStopOnError);
    end
    wait (env.cycle >= decision_cycle(last) + 1);
    judge(t, matched, due);
    if (t.spy && matched) spy_check(t, due);

    // both counters back to 0, so that the model and the block agree again
    clean_write(RegPrescale + 12'(4 * t.algo), t.new_value, "PRESCALE after the trial");
    for (int e = 0; e < t.events; e++) begin
      env.trace_algo.delete(first + e);
      env.trace_free.delete(first + e);
      env.traced.delete(first + e);
    end
    cursor = last + GapSlots;
    trials_run++;
  endtask

  // The bits seen against every order that the rule allows. An event decided by the access cycle
  // of the write is before it, and an event read 32 cycles or more after it is after it.
  function void judge(trial_t t, output bit matched, output bit due_seen[$]);
    bit     raw         [$];
    bit     seen        [$];
    bit     model_bits  [$];
    bit     word        [$];
    bit     due         [$];
    int     lowest;
    int     highest;
    int     model_split;
    int     split;
    int     seen_ones;
    int     model_ones;
    string  text;
    string  model_text;
    string  rule_text;
    string  previous;
    int     run_first;
    longint last;
    matched = 0;
    seen_ones = 0;
    model_ones = 0;
    last = t.first_slot + t.events - 1;
    for (int e = 0; e < t.events; e++) begin
      longint  slot;
      expect_t item;
      slot = t.first_slot + e;
      if (!env.traced.exists(slot) || !env.board.kept.exists(slot)) begin
        env.fail(
            $sformatf(
            "trial offset %0d algorithm %0d: no decision kept for slot %0d", t.offset, t.algo, slot
            ));
        return;
      end
      item = env.traced[slot];
      if (item.error) begin
        env.fail($sformatf("trial offset %0d: slot %0d errored", t.offset, slot));
        return;
      end
      raw.push_back(item.free_words[32+t.algo]);
      seen.push_back(env.board.kept[slot].word[t.algo]);
      model_bits.push_back(item.word[t.algo]);
      if (cases[t.case_index].raw_share < 100) raw_counts[item.free_words[32+t.algo]]++;
    end

    lowest = 0;
    highest = t.events;
    model_split = 0;
    for (int e = 0; e < t.events; e++) begin
      longint slot;
      slot = t.first_slot + e;
      if (decision_cycle(slot) <= t.write_cycle) lowest = e + 1;
      if (slot_cycle(slot) < t.write_cycle) model_split = e + 1;
      if (slot_cycle(slot) >= t.write_cycle + 32 && highest == t.events) highest = e;
    end

    // the reference model applies the write before the read of its access cycle
    order(t.old_value, t.new_value, raw, model_split, word, due);
    model_text = bits_text(model_bits, t.target);
    rule_text  = bits_text(word, t.target);
    env.check(same(word, model_bits), $sformatf(
              "trial offset %0d algorithm %0d: the C model gives %s, the counter rule %s",
              t.offset,
              t.algo,
              model_text,
              rule_text
              ));

    text = "";
    previous = "";
    run_first = lowest;
    split = -1;
    for (int s = lowest; s <= highest + 1; s++) begin
      string bits;
      bits = "";
      if (s <= highest) begin
        word.delete();
        due.delete();
        order(t.old_value, t.new_value, raw, s, word, due);
        bits = bits_text(word, t.target);
        if (same(word, seen) && split < 0) begin
          split = s;
          due_seen = due;
        end
      end
      if (s > lowest && bits != previous) begin
        string splits_run;
        splits_run = split_name(run_first, t.target);
        if (s - 1 > run_first) splits_run = {splits_run, "..", split_name(s - 1, t.target)};
        if (text != "") text = {text, ", "};
        text = {text, splits_run, " ", previous};
        run_first = s;
      end
      previous = bits;
    end
    matched = split >= 0;
    env.checks++;
    if (!matched) begin
      string  offset_text;
      string  seen_text;
      longint count;
      offset_text = signed_text(t.offset);
      seen_text = bits_text(seen, t.target);
      count = counter_at(t.old_value, raw, t.target);
      trials_failed++;
      env.fail($sformatf(
               {
                 "PRESCALE write at D%s: algorithm %0d, %0d -> %0d, counter %0d at E: seen %s, ",
                 "orders (write before) %s"
               },
               offset_text,
               t.algo,
               t.old_value,
               t.new_value,
               count,
               seen_text,
               text
               ));
    end
    if (matched) splits[t.case_index] = {splits[t.case_index], " ", signed_text(split - t.target)};
    else splits[t.case_index] = {splits[t.case_index], " x"};

    // the monitor counts raw and due before the mask, which is the word bit here
    foreach (seen[e]) seen_ones += seen[e];
    foreach (model_bits[e]) model_ones += model_bits[e];
    foreach (env.mon_snaps[i]) begin
      if (env.mon_snaps[i].slot > t.first_slot)
        env.fail($sformatf("trial at slot %0d judged after its snapshot", t.first_slot));
    end
    mon_fixes.push_back('{t.first_slot, last, t.algo, seen_ones - model_ones, 0});
    if (seen_ones != model_ones) mon_changed++;
  endfunction

  // The entries of the trial with the due bit of the order seen, and the word bit and accept
  // seen at the port, which the scoreboard has checked. Every other field stays the model's.
  task spy_check(trial_t t, bit due[$]);
    longint start;
    start = env.cycle;
    while (!env.spy_stopped && env.cycle < start + 100) env.wait_cycles(1);
    env.check(env.spy_stopped && env.spy_ring.size() == t.events, $sformatf(
              "trial offset %0d: the spy model holds %0d entries, stopped %0d, expected %0d",
              t.offset,
              env.spy_ring.size(),
              env.spy_stopped,
              t.events
              ));
    if (env.spy_ring.size() != t.events) return;
    for (int e = 0; e < t.events; e++) begin
      spy_entry_t entry;
      observed_t  seen;
      entry = env.spy_ring[e];
      seen  = env.board.kept[t.first_slot+e];
      env.check(entry.slot == t.first_slot + e, $sformatf(
                "spy entry %0d holds slot %0d, expected %0d", e, entry.slot, t.first_slot + e));
      if (entry.due[t.algo] != due[e]) spy_changed++;
      entry.due[t.algo] = due[e];
      entry.word[t.algo] = seen.word[t.algo];
      entry.accept = seen.accept;
      env.spy_ring[e] = entry;
    end
    env.write(RegSpyStart, 0);
    env.write(RegSpyLen, t.events);
    env.write(RegSpyCtrl, SpyRead | SpyStopOnError);
    env.check(env.spy_reading, "readout of a trial refused");
    spy_trials++;
    if (spy_cases.exists(t.case_index)) spy_cases[t.case_index]++;
    else spy_cases[t.case_index] = 1;
  endtask

  // pass count corrections, each to the snapshot of the window that holds its trial
  task mon_adjust();
    int index;
    index = 0;
    while (mon_run) begin
      while (index < env.mon_snaps.size()) begin
        nb_mon_snapshot        snap;
        bit             [11:0] addr;
        snap = env.mon_snaps[index];
        foreach (mon_fixes[i]) begin
          if (mon_fixes[i].applied || mon_fixes[i].last_slot >= snap.slot) continue;
          addr = RegMonPass + 12'(4 * mon_fixes[i].algo);
          snap.value[addr] = snap.value[addr] + mon_fixes[i].delta;
          mon_fixes[i].applied = 1;
          mon_fixed++;
        end
        index++;
      end
      env.wait_cycles(1);
    end
  endtask

  // One trial per case and offset of the access cycle, from L + 2 cycles before to 6 cycles after
  // the decision cycle D of an event E. The events of a trial are sent inside a quiet window,
  // with empty slots on either side, so that the write before them sets the old value with the
  // counter at 0 and the write after them brings the counters of the block and the model
  // together again.
  task prescale_write_order();
    nb_ensemble        model;
    bit         [31:0] mask;
    bit         [31:0] veto;
    longint            last_trial_slot;
    longint            limit;
    // algorithm, old value, events before E, new value, raw share
    case_add(5, 1, 8, 3, 100);
    case_add(5, 10, 15, 3, 100);
    case_add(12, 0, 8, 2, 100);
    case_add(20, 3, 8, 0, 100);
    case_add(31, 2, 7, 1, 100);
    case_add(0, 4, 6, 4, 100);
    case_add(26, 24'hFF_FFFF, 8, 2, 100);
    case_add(9, 7, 12, 5, 50);
    case_add(17, 3, 10, 2, 30);

    reset_block(0);
    timing(OrbitSlots, WindowStart, WindowLen, 0, LinkEnAll);
    env.load_sine();
    decision_setup(1);
    model = case_model(TbBuild == BuildTower ? "ens_twr_2.hex" : "ens_rand_4.hex");
    cuts_set(model);
    mask = env.rng.word() & env.rng.word() & ~traced_algos;
    veto = env.rng.word() & env.rng.word() & env.rng.word() & ~traced_algos;
    env.write(RegMask, mask);
    env.write(RegVeto, veto);
    env.write(RegMonWindow, 1);
    env.load_model(model);
    env.lead = '{1, 0, 2, 0};
    env.send_links = LinkEnAll;
    env.first_slot = 0;
    env.last_slot = 1000 * OrbitSlots;
    env.board.keep = 1;
    env.start_run(0, 1);
    model_tests.wait_commits(1);
    mon_run = 1;
    fork
      mon_checker();
      mon_adjust();
    join_none

    cursor = now_slot() + GapSlots;
    foreach (cases[c]) begin
      splits[c] = "";
      for (int offset = -(LatencySpec + 2); offset <= OffsetLast; offset++) trial(c, offset);
    end
    last_trial_slot = cursor - GapSlots;

    // the snapshot of the last trial's window, read back
    limit = env.cycle + 8 * OrbitSlots;
    while (env.cycle < limit && !(env.mon_snaps.size() != 0 &&
                                  env.mon_snaps[$].slot > last_trial_slot &&
                                  mon_checked == env.mon_snaps.size()))
      env.wait_cycles(1);
    mon_run = 0;
    while (env.spy_reading) env.wait_cycles(1);
    env.last_slot = now_slot() + 10;
    while (env.window_open(env.last_slot) || env.window_open(env.last_slot + 1)) env.last_slot++;
    env.stop_run();
    env.drain();

    print_summary();
    foreach (cases[c])
      $display(
          "algorithm %2d, PRESCALE %0d -> %0d, %0d events before E, raw %0d %%: write before%s",
          cases[c].algo,
          cases[c].old_value,
          cases[c].new_value,
          cases[c].events_before,
          cases[c].raw_share,
          splits[c]
      );
    $display("  (the earliest order that matches, per offset from D-%0d to D+%0d, x for none)",
             LatencySpec + 2, OffsetLast);
    $display("%0d trials, %0d failed, %0d read back from the spy, %0d monitor corrections",
             trials_run, trials_failed, spy_trials, mon_fixed);
    $display("%0d monitor snapshots compared", mon_checked);
    $display("the order seen differs from the model's in %0d spy due bits and %0d pass counts",
             spy_changed, mon_changed);
    $display("raw results of the data-dependent cuts: %0d clear, %0d set", raw_counts[0],
             raw_counts[1]);
    env.check(trials_run == cases.size() * (LatencySpec + 3 + OffsetLast), $sformatf(
              "%0d trials run", trials_run));
    env.check(mon_fixed == mon_fixes.size(), $sformatf(
              "%0d of %0d monitor corrections reached a snapshot", mon_fixed, mon_fixes.size()));
    env.check(
        mon_checked >= 2 && env.mon_snaps.size() > 0 && env.mon_snaps[$].slot > last_trial_slot,
        $sformatf("%0d snapshots compared", mon_checked));
    foreach (cases[c])
      if (cases[c].raw_share == 100)
        env.check(spy_cases.exists(c), $sformatf("no spy readout for case %0d", c));
    env.check(raw_counts[0] >= 50 && raw_counts[1] >= 50, "data-dependent cuts kept one value");
    check_latency();
    counters_check();
  endtask
endclass
