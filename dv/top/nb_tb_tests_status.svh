// register reads and live records at the cycles where a capture, a disable, an epoch change and a
// waiting playback meet them
class nb_status_tests extends nb_tests;
  localparam int OrbitSlots = 400;
  localparam int WindowStart = 150;
  localparam int WindowLen = 160;
  localparam int ChainReads = 10;

  int played;

  function new(nb_env env);
    super.new(env);
  endfunction

  task run_status(string name);
    case (name)
      "status_edges": status_edges();
      default: begin
        $display("TEST FAILED: unknown status test %s", name);
        $fatal(1, "unknown test");
      end
    endcase
  endtask

  // the first slot at or after the given one that starts count slots outside the quiet window
  function longint clear_slot(longint slot, int count);
    forever begin
      bit clear;
      clear = 1;
      for (int k = 0; k < count; k++) if (env.window_open(slot + k)) clear = 0;
      if (clear) return slot;
      slot++;
    end
  endfunction

  function nb_apb_txn transfer(bit write, bit [11:0] addr, bit [31:0] data = 0);
    nb_apb_txn txn = new();
    txn.write = write;
    txn.addr  = addr;
    txn.data  = data;
    txn.strb  = 4'hF;
    return txn;
  endfunction

  // Transfers back to back, the first set up in the given cycle and each next one two cycles
  // later. Every transfer here completes without a wait state.
  task burst(longint setup, nb_apb_txn txns[$]);
    env.check(env.cycle <= setup - 1, $sformatf("transfers for cycle %0d planned too late", setup));
    if (env.cycle < setup - 12) wait (env.cycle >= setup - 12);
    env.wait_apb_idle();
    wait (env.cycle >= setup - 1);
    foreach (txns[i]) env.apb.push(txns[i]);
    wait (txns[txns.size()-1].done);
    foreach (txns[i])
      env.check(txns[i].start_cycle == setup + 2 * i, $sformatf(
                "access to 0x%03h set up in cycle %0d, planned %0d",
                txns[i].addr,
                txns[i].start_cycle,
                setup + 2 * i
                ));
  endtask

  function void refusal_check(nb_apb_txn txn, string what);
    env.check(!txn.err, $sformatf("%s: access to 0x%03h refused", what, txn.addr));
  endfunction

  // Entries as the capture rule counts them in a read set up in the given cycle: every event
  // captured since the ARM whose read cycle is at least two cycles earlier, up to the depth.
  function int entries_rule(longint setup, output int first);
    int later;
    int total;
    later = 0;
    foreach (env.spy_ring[i]) if (slot_cycle(env.spy_ring[i].slot) + 2 > setup) later++;
    total = env.spy_total - later;
    first = total > SpyDepth ? total % SpyDepth : 0;
    return total > SpyDepth ? SpyDepth : total;
  endfunction

  function void entries_check(nb_apb_txn txn, string what);
    int entries;
    int first;
    entries = entries_rule(txn.start_cycle, first);
    if (txn.addr == RegSpyFirst)
      env.check(int'(txn.rdata[8:0]) == first, $sformatf(
                "%s: SPY_FIRST %0d set up in cycle %0d, expected %0d",
                what,
                txn.rdata[8:0],
                txn.start_cycle,
                first
                ));
    else
      env.check(int'(txn.rdata[25:16]) == entries, $sformatf(
                "%s: SPY_STATUS 0x%08h set up in cycle %0d, expected %0d entries",
                what,
                txn.rdata,
                txn.start_cycle,
                entries
                ));
  endfunction

  // a chain of reads set up from the given cycle, each against the rule
  task count_chain(longint setup, bit [11:0] addr, string what);
    nb_apb_txn txns[$];
    for (int i = 0; i < ChainReads; i++) txns.push_back(transfer(0, addr));
    burst(setup, txns);
    foreach (txns[i]) entries_check(txns[i], what);
  endtask

  // the slot of the given count of captured events, counting on from the next slot read
  function longint capture_slot(int count);
    longint slot;
    int     total;
    slot  = now_slot() + 1;
    total = env.spy_total;
    forever begin
      if (!env.window_open(slot) || env.intrude.exists(slot)) total++;
      if (total >= count) return slot;
      slot++;
    end
  endfunction

  // SPY_STATUS entries and SPY_FIRST around the read cycle of captured events
  task entries_edges();
    nb_apb_txn txns[$];
    longint    s;
    longint    t;

    // ARM in the read cycle of slot s, reads in the odd cycles after it: slot s is not captured,
    // and each later read cycle r is met by reads set up in r - 1 and r + 1
    s = clear_slot(now_slot() + 8, 3 * ChainReads);
    txns.push_back(transfer(1, RegSpyCtrl, SpyArm | SpyStopOnError));
    for (int i = 0; i < ChainReads; i++) txns.push_back(transfer(0, RegSpyStatus));
    burst(slot_cycle(s) - 1, txns);
    refusal_check(txns[0], "ARM in a read cycle");
    env.check(env.spy_ring.size() != 0 && env.spy_ring[0].slot == s + 1, $sformatf(
              "the first entry after the ARM in slot %0d is from slot %0d",
              s,
              env.spy_ring.size() != 0 ? env.spy_ring[0].slot : -1
              ));
    for (int i = 1; i <= ChainReads; i++)
      entries_check(txns[i], "reads in odd cycles after an ARM");

    // reads set up in a read cycle and every second cycle after it, r + 2 included
    t = clear_slot(now_slot() + 4, ChainReads);
    count_chain(slot_cycle(t), RegSpyStatus, "reads from a read cycle");
    t = clear_slot(now_slot() + 4, ChainReads);
    count_chain(slot_cycle(t) + 1, RegSpyStatus, "reads from the cycle after a read");
    t = clear_slot(now_slot() + 4, ChainReads);
    count_chain(slot_cycle(t) + 1, RegSpyFirst, "SPY_FIRST before the ring wraps");

    // the event that fills the ring, and the first ones that overwrite an entry
    t = capture_slot(SpyDepth);
    count_chain(slot_cycle(t) - 3, RegSpyStatus, "reads as the ring fills");
    t = capture_slot(env.spy_total + 3);
    count_chain(slot_cycle(t) - 3, RegSpyFirst, "SPY_FIRST in odd cycles as the ring wraps");
    t = capture_slot(env.spy_total + 3);
    count_chain(slot_cycle(t), RegSpyFirst, "SPY_FIRST from a read cycle as the ring wraps");

    // STOP in a read cycle: that event is the last captured and is counted from two cycles on
    s = clear_slot(now_slot() + 8, ChainReads);
    txns.delete();
    txns.push_back(transfer(1, RegSpyCtrl, SpyStop | SpyStopOnError));
    for (int i = 0; i < 4; i++) txns.push_back(transfer(0, i % 2 ? RegSpyFirst : RegSpyStatus));
    burst(slot_cycle(s) - 1, txns);
    refusal_check(txns[0], "STOP in a read cycle");
    env.check(env.spy_ring[$].slot == s, $sformatf(
              "the last entry after a STOP in slot %0d is from slot %0d", s, env.spy_ring[$].slot));
    for (int i = 1; i < 5; i++) entries_check(txns[i], "reads after a STOP in a read cycle");
    spy_stopped_wait(400, "capture stop in a read cycle");
    env.check(env.spy_total > SpyDepth + 6, $sformatf(
              "%0d events captured for the ring wrap", env.spy_total));
  endtask

  // a copy requested in the sixth slot of the next window ends with EPOCH incrementing in a read
  // cycle, with traffic in the slots around it
  function void change_plan(output longint slot, output longint change);
    longint opens;
    opens  = model_tests.window_opens(now_slot() + 12);
    slot   = opens + 5;
    change = env.base + 4 * slot + env.num_rows + 3;
    for (longint s = slot - 1; s <= (change - env.base) / 4 + 1; s++) env.intrude[s] = 1;
  endfunction

  // STATUS, EPOCH and INT_CAUSE reads set up from cycle e + offset, the epoch changing in e
  task epoch_reads(bit [11:0] addrs[$], int offset, string what);
    nb_apb_txn txns         [$];
    longint    slot;
    longint    change;
    int        epoch_before;
    env.load_model(model_tests.variant(8));
    env.write(RegIntCause, 32'h3);
    change_plan(slot, change);
    epoch_before = env.commit.dones;
    model_tests.commit_on_read(slot);
    env.check(env.commit.last_row + 1 == change, $sformatf(
              "%s: the copy ends in cycle %0d, the change was planned for %0d",
              what,
              env.commit.last_row + 1,
              change
              ));
    foreach (addrs[i]) txns.push_back(transfer(0, addrs[i]));
    burst(change + offset, txns);
    model_tests.meeting(change, what);
    foreach (txns[i]) begin
      longint        setup;
      bit     [31:0] kept;
      int            epoch;
      setup = txns[i].start_cycle;
      // the new epoch from a read set up in e, COMMIT_DONE from one that completes in e + 1
      epoch = setup >= change ? epoch_before + 1 : epoch_before;
      case (txns[i].addr)
        RegStatus: begin
          env.check(env.status_at(setup, kept) && (txns[i].rdata & 32'hFF1F) == (kept & 32'hFF1F),
                    $sformatf(
                    "%s: STATUS 0x%08h set up in cycle %0d, the model keeps 0x%08h",
                    what,
                    txns[i].rdata,
                    setup,
                    kept & 32'hFF1F
                    ));
          env.check(
              txns[i].rdata[15:8] == 8'(epoch) && txns[i].rdata[3:1] == (setup >= change ?
                                                                           3'b100 : 3'b111),
              $sformatf(
              "%s: STATUS 0x%08h set up in cycle %0d, the epoch changed in %0d",
              what,
              txns[i].rdata,
              setup,
              change
              ));
        end
        RegEpoch: begin
          env.check(env.status_at(setup, kept) && txns[i].rdata == 32'(kept[15:8]), $sformatf(
                    "%s: EPOCH %0d set up in cycle %0d, the model keeps %0d",
                    what,
                    txns[i].rdata,
                    setup,
                    kept[15:8]
                    ));
          env.check(txns[i].rdata == 32'(epoch % 256), $sformatf(
                    "%s: EPOCH %0d set up in cycle %0d, the epoch changed in %0d",
                    what,
                    txns[i].rdata,
                    setup,
                    change
                    ));
        end
        default: begin
          env.check(txns[i].rdata[1:0] == (txns[i].done_cycle > change ? 2'b01 : 2'b00), $sformatf(
                    "%s: INT_CAUSE 0x%02h completed in cycle %0d, the epoch changed in %0d",
                    what,
                    txns[i].rdata[7:0],
                    txns[i].done_cycle,
                    change
                    ));
        end
      endcase
    end
  endtask

  // irq_o rises in e + 1 with COMMIT_DONE alone enabled
  task irq_edge();
    longint slot;
    longint change;
    env.load_model(model_tests.variant(8));
    env.write(RegIntEnable, 32'h1);
    env.write(RegIntCause, 32'hFF);
    change_plan(slot, change);
    model_tests.commit_on_read(slot);
    wait (env.cycle >= change);
    #2;
    env.check(env.bus.irq === 1'b0, "irq_o high in the cycle EPOCH increments");
    wait (env.cycle >= change + 1);
    #2;
    env.check(env.bus.irq === 1'b1, "irq_o low in the cycle after EPOCH increments");
    model_tests.meeting(change, "irq_o at the epoch change");
    env.write(RegIntEnable, 32'hFF);
  endtask

  task epoch_edges();
    epoch_reads('{RegStatus, RegEpoch}, -1, "STATUS from e - 1, EPOCH from e + 1");
    epoch_reads('{RegEpoch, RegIntCause}, -1, "EPOCH from e - 1, INT_CAUSE ending in e + 2");
    epoch_reads('{RegIntCause, RegStatus}, -1, "INT_CAUSE ending in e, STATUS from e + 1");
    epoch_reads('{RegStatus, RegIntCause}, 0, "STATUS from e, INT_CAUSE ending in e + 3");
    epoch_reads('{RegEpoch, RegStatus}, 0, "EPOCH from e, STATUS from e + 2");
    epoch_reads('{RegIntCause, RegEpoch}, 0, "INT_CAUSE ending in e + 1, EPOCH from e + 2");
    epoch_reads('{RegIntCause, RegIntCause}, -2, "INT_CAUSE ending in e - 1 and e + 1");
    irq_edge();
  endtask

  // A PLAY completing in the given cycle, with live records in the slots of the window that opens
  // in the given slot and the first of them misaligned on link 0. The records of slots read while
  // playing give no event. The last record is in the last window slot, and the counts are read
  // after it.
  task play_waits(longint done, longint opens, int length, longint records[$], string what);
    nb_apb_txn txns       [$];
    longint    replays    [$];
    longint    last;
    int        events;
    int        errored;
    int        flagged;
    int        live;
    bit        error_live;
    foreach (records[i]) env.intrude[records[i]] = 1;
    fault_at(records[0], 0, FaultMisalign);
    for (longint slot = (done - env.base) / 4 + 2; replays.size() < length; slot++)
      if (!env.window_open(slot)) replays.push_back(slot);
    last = records[records.size()-1];
    env.check(env.window_open(last) && !env.window_open(last + 1) && replays[$] > last, $sformatf(
              "%s: the last record is not in the last window slot before replays", what));
    env.write(RegLinkStatus, 32'h1F);
    env.write(RegIntCause, 32'h0C);
    flagged = env.link_errors(0);
    env.write(RegSpyStart, 0);
    env.write(RegSpyLen, length);

    // the counts from the window opening, or from the PLAY when it comes first
    if (slot_cycle(opens) < done) wait (env.cycle >= slot_cycle(opens) - 1);
    events  = env.events_read;
    errored = env.errored_read;
    txns.push_back(transfer(1, RegSpyCtrl, SpyPlay | SpyStopOnError));
    burst(done - 1, txns);
    refusal_check(txns[0], what);
    if (slot_cycle(opens) >= done) begin
      events  = env.events_read;
      errored = env.errored_read;
    end

    // counts and causes once the last record is read, replays are not counted
    live = 0;
    error_live = 0;
    foreach (records[i])
      if (slot_cycle(records[i]) <= done) begin
        live++;
        if (i == 0) error_live = 1;
      end
    txns.delete();
    txns.push_back(transfer(0, RegEventCount));
    txns.push_back(transfer(0, RegErrorCount));
    txns.push_back(transfer(0, RegIntCause));
    txns.push_back(transfer(0, RegLinkStatus));
    txns.push_back(transfer(0, RegLinkErrors));
    burst(slot_cycle(last) + 1, txns);
    env.check(env.play_active, $sformatf("%s: the playback ended before the counts", what));
    env.check(txns[0].rdata == 32'(events + live) && env.events_read == events + live, $sformatf(
              "%s: EVENT_COUNT %0d, the model %0d, expected %0d",
              what,
              txns[0].rdata,
              env.events_read,
              events + live
              ));
    env.check(
        txns[1].rdata == 32'(errored + error_live) && env.errored_read == errored + error_live,
        $sformatf(
        "%s: ERROR_COUNT %0d, the model %0d, expected %0d",
        what,
        txns[1].rdata,
        env.errored_read,
        errored + error_live
        ));
    env.check(txns[2].rdata[3:2] == {error_live, 1'b1} && env.cause_seen[3:2] == {error_live, 1'b1},
              $sformatf(
              "%s: INT_CAUSE 0x%02h, model 0x%02h, EVENT_ERROR expected %0d with LINK_ERROR",
              what,
              txns[2].rdata[7:0],
              env.cause_seen,
              error_live
              ));

    // the misaligned record flags its link whether its slot is live or not
    env.check((txns[3].rdata & 32'h371F) == env.link_status(0
              ) && txns[3].rdata[2] && txns[4].rdata == 32'(env.link_errors(0
              )) && txns[4].rdata == 32'(flagged + 1), $sformatf(
              "%s: LINK_STATUS 0x%08h and LINK_ERRORS %0d of link 0, the model 0x%08h and %0d, expected %0d errors",
              what,
              txns[3].rdata,
              txns[4].rdata,
              env.link_status(
                  0
              ),
              env.link_errors(
                  0
              ),
              flagged + 1
              ));

    // live decisions up to the PLAY, none from the records after it, then the replays
    while (env.play_active) env.wait_cycles(1);
    wait (env.cycle >= slot_cycle(replays[$] + 1) + LatencySpec + 4);
    foreach (records[i]) begin
      bit live_slot;
      live_slot = slot_cycle(records[i]) <= done;
      env.check(env.board.kept.exists(records[i]
                ) == live_slot && (!live_slot || env.board.kept[records[i]].playback === 1'b0),
                $sformatf(
                "%s: the record of window slot %0d (read in cycle %0d, PLAY in %0d) %s",
                what,
                records[i],
                slot_cycle(
                    records[i]
                ),
                done,
                live_slot ? "gave no live decision" : "gave a decision"
                ));
    end
    foreach (replays[j])
      env.check(env.board.kept.exists(replays[j]) && env.board.kept[replays[j]].playback === 1'b1,
                $sformatf("%s: no replayed decision in slot %0d", what, replays[j]));
    env.check(env.board.kept.exists(replays[$] + 1
              ) && env.board.kept[replays[$]+1].playback === 1'b0, $sformatf(
              "%s: no live decision in slot %0d after the last replay", what, replays[$] + 1));
    played += length;
    poll(RegSpyStatus, 3, 0, 100, {what, ": playback end"});
  endtask

  // The monitor snapshot of the orbit that holds the given slot, against the model's and against
  // the live decisions of that orbit. It is read after its change and before the next one.
  task orbit_counts(longint slot, string what);
    nb_mon_snapshot        snap;
    bit             [31:0] data;
    longint                first;
    int                    events;
    int                    errors;
    first = slot - slot % OrbitSlots;
    while (snap == null) begin
      foreach (env.mon_snaps[i])
      if (env.mon_snaps[i].slot == first + OrbitSlots) snap = env.mon_snaps[i];
      if (snap == null) env.wait_cycles(4);
    end
    wait (env.cycle >= snap.change + 4);
    events = 0;
    errors = 0;
    for (longint s = first; s < first + OrbitSlots; s++)
      if (env.board.kept.exists(s) && env.board.kept[s].playback === 1'b0) begin
        events++;
        if (env.board.kept[s].error === 1'b1) errors++;
      end
    env.read(RegMonEvents, data);
    env.check(data == snap.value[RegMonEvents] && data == 32'(events), $sformatf(
              "%s: MON_EVENTS %0d for the orbit from slot %0d, the model %0d, live decisions %0d",
              what,
              data,
              first,
              snap.value[RegMonEvents],
              events
              ));
    env.read(RegMonErrors, data);
    env.check(data == snap.value[RegMonErrors] && data == 32'(errors), $sformatf(
              "%s: MON_ERRORS %0d for the orbit from slot %0d, the model %0d, errored live decisions %0d",
              what,
              data,
              first,
              snap.value[RegMonErrors],
              errors
              ));
    env.read(RegMonSeq, data);
    env.check(data == snap.value[RegMonSeq], $sformatf(
              "%s: MON_SEQ %0d, the model %0d", what, data, snap.value[RegMonSeq]));
  endtask

  // live records in the quiet-window slots that a started playback skips, with the monitor
  // counting whole orbits
  task playback_edges();
    longint w;
    longint opens;
    longint records[$];
    env.write(RegMonWindow, 1);
    while (env.mon_length == 0) env.wait_cycles(4);

    // PLAY in phase 3 before, in, and in the cycle after the read of window slot w
    for (int offset = -1; offset <= 1; offset++) begin
      opens = model_tests.window_opens(now_slot() + 12);
      w = opens + 10;
      records = '{w, w + 1, w - 1, w + 2, opens + WindowLen - 1};
      play_waits(slot_cycle(w) + offset, opens, 6, records, $sformatf(
                 "PLAY %0d cycles from the read of window slot %0d", offset, w - opens));
      orbit_counts(w, $sformatf("PLAY %0d cycles from a window read", offset));
    end

    // a playback that starts before the window and has entries left when it opens
    opens   = model_tests.window_opens(now_slot() + 12);
    records = '{opens, opens + 1, opens + WindowLen - 1};
    play_waits(slot_cycle(opens - 3) + 1, opens, 8, records, "PLAY before the window opens");
    orbit_counts(opens, "PLAY before the window opens");

    // the monitor stops at the next orbit start
    env.write(RegMonWindow, 0);
    while (env.mon_length != 0) env.wait_cycles(4);
  endtask

  // STATUS.running after a write that clears CTRL.ENABLE in each slot phase, read from a + 1
  // and a + 3, or from a + 2 and a + 4
  task running_edges();
    for (int phase = 0; phase < 4; phase++)
      for (int from = 1; from <= 2; from ++) begin
        nb_apb_txn txns[$];
        longint    stop;
        longint    done;
        longint    setup;
        env.board.kept.delete();
        env.first_slot = 4;
        env.last_slot  = 40;
        env.start_run(phase, 0);
        stop = clear_slot(16, 2);
        done = slot_cycle(stop) + phase;
        txns.push_back(transfer(1, RegCtrl, 0));
        burst(done - 1, txns);
        refusal_check(txns[0], "CTRL.ENABLE clear");
        txns.delete();
        txns.push_back(transfer(0, RegStatus));
        txns.push_back(transfer(0, RegStatus));
        txns.push_back(transfer(0, RegEventCount));
        burst(done + from, txns);
        for (int i = 0; i < 2; i++) begin
          bit [31:0] kept;
          setup = txns[i].start_cycle;
          env.check(env.status_at(setup, kept) && (txns[i].rdata & 32'hFF1F) == (kept & 32'hFF1F),
                    $sformatf(
                    "STATUS 0x%08h set up in cycle %0d, the model keeps 0x%08h",
                    txns[i].rdata,
                    setup,
                    kept & 32'hFF1F
                    ));
          env.check(txns[i].rdata[0] == (setup == done + 1), $sformatf(
                    "STATUS.running %0d set up in cycle %0d after a disable completing in %0d (phase %0d)",
                    txns[i].rdata[0],
                    setup,
                    done,
                    phase
                    ));
        end
        env.check(txns[2].rdata == 32'(env.events_read), $sformatf(
                  "EVENT_COUNT %0d after the disable, expected %0d", txns[2].rdata, env.events_read
                  ));
        env.drain();
        env.check(env.board.kept.exists(stop) && !env.board.kept.exists(stop + 1), $sformatf(
                  "decisions around the disable in phase %0d of slot %0d", phase, stop));
      end
  endtask

  task status_edges();
    reset_block(0);
    timing(OrbitSlots, WindowStart, WindowLen, 0, LinkEnAll);
    env.load_sine();
    decision_setup(1);
    env.write(RegIntEnable, 32'hFF);
    env.load_model(case_model(TbBuild == BuildTower ? "ens_twr_1.hex" : "ens_rand_2.hex"));
    env.lead = '{1, 0, 3, 2};
    env.send_links = LinkEnAll;
    env.first_slot = 4;
    env.last_slot = 30 * OrbitSlots;
    env.board.keep = 1;
    env.start_run(0, 1);
    model_tests.wait_commits(1);

    entries_edges();
    epoch_edges();
    playback_edges();
    env.last_slot = now_slot() + 10;
    env.stop_run();
    env.drain();
    model_tests.check_meetings();
    running_edges();

    print_summary();
    env.check(model_tests.meeting_cycles.size() == 8, $sformatf(
              "%0d epoch changes met by the reads", model_tests.meeting_cycles.size()));
    env.check(env.board.replayed == played, $sformatf(
              "%0d replayed decisions, expected %0d", env.board.replayed, played));
    env.check(env.commit.dones == 9 && env.commit.aborts == 0, $sformatf(
              "%0d commits and %0d aborts", env.commit.dones, env.commit.aborts));
    check_latency();
    counters_check();
    env.check_status();
  endtask
endclass
