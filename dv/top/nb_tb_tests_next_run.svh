// what a run leaves to the next: decisions in flight at a re-enable, the monitor window left
// open, and a capture replayed under another LINK_EN
class nb_next_run_tests extends nb_spy_edge_tests;
  localparam int MonOrbitSlots = 200;
  localparam int MonWindowStart = 100;
  localparam int MonWindowLen = 80;
  localparam int PlayEntries = 30;
  localparam int ReenableOrbitSlots = 400;
  localparam int ReenableWindowStart = 100;
  localparam int ReenableWindowLen = 80;
  // the first slots of a run without records, which are errored and advance no counter
  localparam int EmptySlots = 8;

  function new(nb_env env);
    super.new(env);
  endfunction

  task run_next_run(string name);
    case (name)
      "mon_run_start": mon_run_start();
      "play_link_en": play_link_en();
      "reenable_counters": reenable_counters();
      default: begin
        $display("TEST FAILED: unknown next-run test %s", name);
        $fatal(1, "unknown test");
      end
    endcase
  endtask

  // live events read in slots first to last of one run with no restart, which are the slots
  // outside the quiet window
  function int live_events(longint first, longint last);
    int count;
    count = 0;
    for (longint s = first; s <= last; s++) begin
      int x;
      x = int'(s % MonOrbitSlots);
      if (x < MonWindowStart || x >= MonWindowStart + MonWindowLen) count++;
    end
    return count;
  endfunction

  // enable and a pin resync in cycle t, so that slot 0 is read in t + RESYNC_DELAY
  task run_from_pin(longint first_slot, longint last_slot, output longint run_start);
    longint t;
    env.first_slot = first_slot;
    env.last_slot  = last_slot;
    env.write(RegCtrl, CtrlEnable);
    env.wait_cycles(4);
    t = env.cycle + 8;
    env.resync.pulses.push_back(t);
    run_start = t + env.resync_delay;
  endtask

  // MON_SEQ read with its setup phase in the given cycle
  task seq_at(longint setup, int expected, string what);
    nb_apb_txn txn;
    access_done(0, RegMonSeq, 0, setup + 1, txn);
    env.check(!txn.err && txn.rdata == 32'(expected), $sformatf(
              "%s: MON_SEQ %0d set up in cycle %0d, expected %0d", what, txn.rdata, setup, expected
              ));
  endtask

  // Every snapshot register against the model's last snapshot, and the sequence number, event
  // count and error count against those that the test planned. The traffic is clean from the
  // commit on.
  task snapshot_check(int seq, int events, string what);
    nb_mon_snapshot        snap;
    bit             [31:0] data;
    env.mon_settle();
    env.check(
        env.mon_snaps.size() == seq, $sformatf(
        "%s: the monitor model took %0d snapshots, %0d planned", what, env.mon_snaps.size(), seq));
    if (env.mon_snaps.size() == 0) return;
    snap = env.mon_snaps[$];
    env.check(
        snap.value[RegMonSeq] == seq && snap.value[RegMonEvents] == events &&
              snap.value[RegMonErrors] == 0,
        $sformatf(
        "%s: the model's snapshot has MON_SEQ %0d, %0d events and %0d errors, planned %0d, %0d and 0",
        what,
        snap.value[RegMonSeq],
        snap.value[RegMonEvents],
        snap.value[RegMonErrors],
        seq,
        events
        ));
    foreach (snap.value[addr]) begin
      env.read(addr, data);
      env.check(data == snap.value[addr], $sformatf(
                "%s: 0x%03h reads 0x%08h, the model 0x%08h", what, addr, data, snap.value[addr]));
    end
    env.read(RegMonSeq, data);
    env.check(data == 32'(seq), $sformatf("%s: MON_SEQ %0d after the snapshot reads", what, data));
  endtask

  // Four runs with one-orbit windows, each stopped inside a window. The window that a run
  // leaves open ends at the next run start, with its snapshot in r + L - 1, unless the monitor
  // was stopped in it. MON_SEQ is read on both sides of that cycle, and the first window of
  // each run counts the events of that run only.
  task mon_run_start();
    longint run_start;
    int     open_events;
    string  case_name;
    case_name = TbBuild == BuildTower ? "ens_twr_1.hex" : "ens_rand_3.hex";
    reset_block(0);
    timing(MonOrbitSlots, MonWindowStart, MonWindowLen, 0, LinkEnAll);
    env.load_sine();
    decision_setup(1);
    env.write(RegIntEnable, 32'hFF);
    env.write(RegMonWindow, 1);
    env.load_model(case_model(case_name));
    env.lead = '{0, 2, 1, 3};
    env.send_links = LinkEnAll;

    // run 1: the commit in the first quiet window, then two whole windows and part of a third
    env.first_slot = 0;
    env.last_slot = 2 * MonOrbitSlots + 60;
    env.start_run(0, 1);
    model_tests.wait_commits(1);
    env.stop_run();
    env.drain();
    open_events = live_events(2 * MonOrbitSlots, env.last_slot);
    snapshot_check(2, live_events(MonOrbitSlots, 2 * MonOrbitSlots - 1), "run 1 stopped");
    env.wait_cycles(4 * MonOrbitSlots);
    snapshot_check(2, live_events(MonOrbitSlots, 2 * MonOrbitSlots - 1),
                   "an orbit later, still disabled");
    env.write(RegIntCause, 32'hFF);

    // run 2: its start ends the window left open by run 1
    run_from_pin(0, MonOrbitSlots + 50, run_start);
    seq_at(run_start + LatencySpec - 2, 2, "run 2 start");
    seq_at(run_start + LatencySpec, 3, "run 2 start");
    env.check(env.run_known && env.base == run_start, $sformatf(
              "run 2 starts in cycle %0d, planned %0d", env.base, run_start));
    snapshot_check(3, open_events, "the window left open by run 1");
    env.check_causes();
    env.write(RegIntCause, 32'hFF);

    // the second window of run 2 keeps one orbit, and the next window takes the stop
    wait (env.cycle >= env.base + 4 * (MonOrbitSlots + 10));
    env.write(RegMonWindow, 0);
    env.stop_run();
    env.drain();
    snapshot_check(4, live_events(0, MonOrbitSlots - 1), "run 2 stopped");
    open_events = live_events(MonOrbitSlots, env.last_slot);
    env.write(RegIntCause, 32'hFF);

    // run 3: the window left open by run 2 ends with its snapshot, and the monitor is stopped
    // from the run start, so the orbit start of run 3 takes none
    run_from_pin(0, MonOrbitSlots + 30, run_start);
    seq_at(run_start + LatencySpec - 3, 4, "run 3 start");
    seq_at(run_start + LatencySpec - 1, 5, "run 3 start");
    snapshot_check(5, open_events, "the window left open by run 2");
    env.check_causes();
    env.write(RegIntCause, 32'hFF);
    env.stop_run();
    env.drain();
    snapshot_check(5, open_events, "run 3 stopped, with the monitor stopped");
    env.check_causes();
    env.write(RegMonWindow, 1);
    env.write(RegIntCause, 32'hFF);

    // run 4: the stopped window left open by run 3 ends with no snapshot, and the new length
    // counts from the run start with the counters at zero
    run_from_pin(0, MonOrbitSlots + 20, run_start);
    seq_at(run_start + LatencySpec + 4, 5, "run 4 start");
    env.check_causes();
    env.stop_run();
    env.drain();
    snapshot_check(6, live_events(0, MonOrbitSlots - 1), "run 4 stopped");

    print_summary();
    env.check(
        env.errored_read == MonWindowStart, $sformatf(
        "%0d errored events, planned the %0d before the commit", env.errored_read, MonWindowStart));
    check_latency();
    counters_check();
    env.check_status();
  endtask

  // entries of the ring with data on a link outside the given enables
  function int entries_beyond(bit [3:0] links);
    int count;
    count = 0;
    foreach (env.spy_ring[i]) begin
      bit data;
      data = 0;
      for (int l = 0; l < TbLinks; l++) begin
        if (!links[l] && env.spy_ring[i].payload[RecordWidth*l+:RecordWidth] != 0) data = 1;
      end
      if (data) count++;
    end
    return count;
  endfunction

  // A capture under one LINK_EN, a new run under another and a playback of the capture. The
  // replay carries the captured payload, so every replayed decision equals its original. The
  // first leg disables links at the replay, and the second enables them again for a capture
  // in which they are zero. A missing record on an enabled link errors one captured event.
  task play_link_en();
    bit     [3:0] enables [2];
    longint       s;
    longint       p;
    int           replays;
    int           beyond;
    enables[0] = LinkEnAll;
    enables[1] = TbBuild == BuildTower ? 4'h0 : 4'h9;
    start(0, 80);
    replays = 0;
    for (int leg = 0; leg < 2; leg++) begin
      bit [3:0] capture_links;
      bit [3:0] replay_links;
      string    what;
      capture_links = enables[leg];
      replay_links = enables[1-leg];
      what =
          $sformatf("capture with LINK_EN 0x%0h, replay with 0x%0h", capture_links, replay_links);
      env.check(env.link_en == capture_links, $sformatf("%s: LINK_EN is 0x%0h", what, env.link_en));

      // capture, with a missing record in the first leg (link 1, or link 0 of the tower build)
      s = clear_slot(now_slot() + 8, PlayEntries + 20);
      if (leg == 0) fault_at(s + 10, 1, FaultAbsent);
      capture(s, s + PlayEntries, 1, SpyArm);
      spy_stopped_wait(400, {what, ": capture stop"});
      irq_clear();
      ring_check(PlayEntries, s + 1, s + PlayEntries, what);
      if (leg == 0)
        env.check(env.spy_ring[9].error && env.spy_ring[9].cause[CauseMissing], $sformatf(
                  "%s: the entry of slot %0d is not errored", what, s + 10));
      beyond = entries_beyond(capture_links);
      if (leg == 1)
        env.check(beyond == 0, $sformatf(
                  "%s: %0d entries hold data of a disabled link", what, beyond));
      spy_readout(0, PlayEntries, 100);
      irq_clear();

      // a new run with the other enables
      env.last_slot = now_slot() + 4;
      env.stop_run();
      env.drain();
      env.write(RegLinkEn, replay_links);
      env.read_check(RegLinkEn, replay_links, 32'hFFFF_FFFF, {what, ": LINK_EN"});
      // the missing record leaves the errored entry of the tower build empty
      beyond = entries_beyond(replay_links);
      if (leg == 0)
        env.check(beyond == PlayEntries - (TbLinks == 1 ? 1 : 0), $sformatf(
                  "%s: %0d of %0d entries hold data of the links that the replay run disables",
                  what,
                  beyond,
                  PlayEntries
                  ));
      run_again();
      env.check(!nbm_spy_committed(), {what, ": a commit since the arm"});
      spy_status_check(4'h2, {what, ": SPY_STATUS before the playback"});

      // the whole capture, one entry per slot from the second slot after the PLAY
      env.write(RegSpyStart, 0);
      env.write(RegSpyLen, PlayEntries);
      p = clear_slot(now_slot() + 8, PlayEntries + 10);
      command_done(SpyPlay, slot_cycle(p) + 1, {what, ": PLAY"});
      playback_wait({what, ": playback end"});
      irq_clear();
      env.wait_cycles(LatencySpec + 8);
      for (int j = 0; j < PlayEntries; j++) begin
        spy_entry_t entry;
        observed_t  seen;
        bit         same;
        entry = env.spy_ring[j];
        same  = env.board.kept.exists(p + 2 + j);
        if (same) begin
          seen = env.board.kept[p+2+j];
          same = seen.playback === 1'b1 && seen.word === entry.word &&
              seen.accept === entry.accept && seen.error === entry.error;
        end
        env.check(
            same, $sformatf(
            "%s: the replay of entry %0d in slot %0d differs from its capture", what, j, p + 2 + j
            ));
      end
      replays += PlayEntries;
    end
    finish();
    env.check(env.board.replayed == replays, $sformatf(
              "%0d replayed decisions, %0d expected", env.board.replayed, replays));
  endtask

  // every algorithm accepts every scored event, so its counter steps on every unerrored event
  function nb_ensemble accept_all(nb_ensemble model);
    nb_ensemble changed = new();
    foreach (model.rows[i]) begin
      row_t row;
      row = model.data[i];
      if (model.rows[i] >= RowCutBase && model.rows[i] < RowCutBase + NumAlgos / 8)
        for (int a = 0; a < 8; a++) row[64*a+:64] = builder.cut(ScoreMin, 0, 0, 0, 0);
      changed.add(model.rows[i], row);
    end
    return changed;
  endfunction

  // The disabling write completes in the read cycle of the last slot and a write of ENABLE and
  // RESYNC follows as the next transfer, while the decisions of the last slots are in flight.
  // The 0-to-1 write clears every prescale counter, so the events of the new run count from 0.
  task reenable_counters();
    longint    stop_slot;
    longint    target;
    nb_apb_txn disable_txn;
    nb_apb_txn enable_txn;
    int        events_before;
    int        errored_before;
    string     case_name;

    case_name = TbBuild == BuildTower ? "ens_twr_1.hex" : "ens_rand_3.hex";
    reset_block(0);
    timing(ReenableOrbitSlots, ReenableWindowStart, ReenableWindowLen, 0, LinkEnAll);
    env.load_sine();
    decision_setup(0);
    env.write(RegMask, 0);
    env.write(RegVeto, 0);
    // prescales of 2 to 8, so that a counter left at 1 to 4 shows in a due bit
    for (int a = 0; a < NumAlgos; a++) env.post(RegPrescale + 12'(4 * a), 2 + a % 7);
    env.wait_apb_idle();
    env.load_model(accept_all(case_model(case_name)));
    env.lead = '{0, 2, 1, 3};
    env.send_links = LinkEnAll;
    stop_slot = ReenableWindowStart + ReenableWindowLen + 40;
    env.first_slot = EmptySlots;
    env.last_slot = stop_slot;
    env.start_run(0, 1);
    model_tests.wait_commits(1);
    env.check(now_slot() < stop_slot - 16, $sformatf(
              "the commit completed at slot %0d, too late for the test", now_slot()));

    // both writes are queued together, so they complete two cycles apart
    target = env.base + 4 * stop_slot;
    wait (env.cycle >= target - 12);
    env.wait_apb_idle();
    wait (env.cycle >= target - 2);
    disable_txn = new();
    disable_txn.write = 1;
    disable_txn.addr = RegCtrl;
    disable_txn.data = 0;
    disable_txn.strb = 4'hF;
    enable_txn = new();
    enable_txn.write = 1;
    enable_txn.addr = RegCtrl;
    enable_txn.data = CtrlEnable | CtrlResync;
    enable_txn.strb = 4'hF;
    env.apb.push(disable_txn);
    env.apb.push(enable_txn);
    wait (disable_txn.done);
    env.check(
        disable_txn.done_cycle == target, $sformatf(
        "the disabling write completed in cycle %0d, planned %0d", disable_txn.done_cycle, target));
    // the new run is planned in its own numbering once its run-start resync is seen
    env.first_slot = EmptySlots;
    env.last_slot  = EmptySlots + 60;
    events_before  = env.events_read;
    errored_before = env.errored_read;
    wait (enable_txn.done);
    env.check(
        enable_txn.done_cycle == target + 2, $sformatf(
        "ENABLE and RESYNC completed in cycle %0d, planned %0d", enable_txn.done_cycle, target + 2
        ));
    env.check(!enable_txn.err && !disable_txn.err, "a CTRL write was refused");
    while (!env.run_known) env.wait_cycles(1);
    env.check(
        env.base == target + 2 + ResyncDelayDefault, $sformatf(
        "the new run starts in cycle %0d, expected %0d", env.base, target + 2 + ResyncDelayDefault
        ));

    env.stop_run();
    env.drain();
    print_summary();
    env.check(env.events_read - events_before == env.last_slot + 1, $sformatf(
              "%0d events in the new run, %0d expected",
              env.events_read - events_before,
              env.last_slot + 1
              ));
    env.check(env.errored_read - errored_before == EmptySlots, $sformatf(
              "%0d errored events in the new run, %0d expected",
              env.errored_read - errored_before,
              EmptySlots
              ));
    check_latency();
    counters_check();
    env.check_status();
  endtask
endclass
