typedef class nb_tests;

typedef struct {
  longint start;
  longint last_row;
} copy_t;

class nb_tests_model;
  nb_tests tests;
  nb_env   env;
  copy_t   copies        [$];
  longint  epoch_changes [$];
  bit      watching;
  longint  meeting_cycles[$];
  int      meeting_epochs[$];
  string   meeting_names [$];

  function new(nb_tests tests);
    this.tests = tests;
    env = tests.env;
  endfunction

  // the next slot at or after the given one in which the window opens, in the numbering known now
  function longint window_opens(longint slot);
    for (longint s = slot; s < slot + 2 * OrbitLenMax; s++) begin
      if (env.window_open(s) && !env.window_open(s - 1)) return s;
    end
    env.fail($sformatf("no quiet window after slot %0d", slot));
    return slot;
  endfunction

  // a pin resync at cycle t, with the upstream starting its new numbering in the restart slot
  function longint resync_at(longint t);
    longint restart;
    // the first read cycle at or after t + RESYNC_DELAY
    restart = (t + env.resync_delay - env.base + 3) / 4;
    env.check(t > env.cycle + 1 && env.base + 4 * restart - 32 > env.cycle, $sformatf(
              "resync at cycle %0d planned too late", t));
    env.upstream_restarts.push_back(restart);
    env.resync.pulses.push_back(t);
    return restart;
  endfunction

  // The pulse, in cycles after a copy start in phase 0, closest to the wanted one whose restart
  // still ends the window before the last row. It is -1 when the copy is shorter than any
  // restart that a pulse in it can schedule (below 8 trees).
  function int pulse_in_copy(int wanted);
    for (int offset = wanted; offset >= 1; offset--) begin
      if (4 * ((offset + env.resync_delay + 3) / 4) <= int'(env.num_rows) + 1) return offset;
    end
    return -1;
  endfunction

  task wait_commits(int count);
    while (env.commit.dones < count) env.wait_cycles(1);
  endtask

  // a model that differs from the one in the shadow in a few trees, the bias and the cuts
  function nb_ensemble variant(int trees);
    nb_ensemble          model = new();
    bit         [1023:0] record;
    bit         [  63:0] cuts          [32];
    row_t                row;
    bit                  picked        [int];
    int                  count;
    // a small build has fewer trees than asked for, and the draw below would never end
    count = trees < int'(env.num_trees) ? trees : int'(env.num_trees);
    while (picked.num() < count) begin
      int t = int'(env.rng.below(env.num_trees));
      if (picked.exists(t)) continue;
      picked[t] = 1;
      record = tests.builder.random_tree();
      model.add(2 * t, record[511:0]);
      model.add(2 * t + 1, record[1023:512]);
    end
    row = 0;
    for (int c = 0; c < 4; c++) row[18*c+:18] = 18'(int'(env.rng.below(4000)) - 2000);
    model.add(RowBias, row);
    tests.builder.random_cuts(cuts, 6000);
    for (int r = 0; r < 4; r++) begin
      row = 0;
      for (int a = 0; a < 8; a++) row[64*a+:64] = cuts[8*r+a];
      model.add(RowCutBase + r, row);
    end
    return model;
  endfunction

  // every copy start and every epoch change, as the testbench predicts them
  task watch_copies();
    longint seen_start = -1;
    int     seen_dones = env.commit.dones;
    while (watching) begin
      if (env.commit.copying && env.commit.copy_start != seen_start) begin
        copy_t copy;
        copy.start = env.commit.copy_start;
        copy.last_row = env.commit.last_row;
        copies.push_back(copy);
        seen_start = copy.start;
      end
      if (env.commit.dones != seen_dones) begin
        epoch_changes.push_back(env.commit.epoch_change);
        seen_dones = env.commit.dones;
      end
      env.wait_cycles(1);
    end
  endtask

  function void start_watch();
    copies.delete();
    epoch_changes.delete();
    watching = 1;
    fork
      watch_copies();
    join_none
  endfunction

  // a resync restart in mid-copy aborts it, events after the restart keep the old bank, and the
  // next window completes the commit
  task commit_resync();
    int     orbit_slots = 400;
    longint opens;
    longint pulse;
    longint restart;
    int     events_before;
    int     errored_before;
    int     offset;
    bit     in_copy;
    string  where;
    tests.reset_block(0);
    tests.timing(orbit_slots, 100, 80, 0, LinkEnAll);
    env.write(RegResyncDelay, ResyncDelayMin);
    env.load_sine();
    tests.decision_setup(1);
    env.load_model(tests.case_model(TbBuild == BuildTower ? "ens_twr_1.hex" : "ens_rand_1.hex"));
    env.lead = '{0, 1, 0, 2};
    env.send_links = 4'hF;
    env.first_slot = 4;
    env.last_slot = 64 * orbit_slots;
    env.start_run(0, 1);
    wait_commits(1);

    // The copy starts as the next window opens and the restart lands 120 cycles into it at 128
    // trees. A copy too short for that gets the restart 2 slots into the window, scheduled before
    // it opens, so that the restart ends the window before the copy can start.
    env.load_model(variant(8));
    opens = window_opens(tests.now_slot() + 16);
    tests.command_at(RegCtrl, CtrlEnable | CtrlCommit, opens - 8, 1);
    offset  = pulse_in_copy(100);
    in_copy = offset > 0;
    if (!in_copy) offset = 8 - env.resync_delay;
    pulse   = env.base + 4 * opens + offset;
    restart = resync_at(pulse);
    where   = in_copy ? "in mid-copy" : "before the copy can start";
    $display("cycle %0d: restart planned at slot %0d, %0d slots into the window, %s", env.cycle,
             restart, restart - opens, where);
    env.check(restart == opens + (offset + env.resync_delay + 3) / 4, $sformatf(
              "restart at slot %0d, window opened at %0d", restart, opens));
    wait (env.cycle >= pulse + 6 && env.cycle > env.base + 4 * opens);
    if (in_copy)
      env.check(env.commit.copying && env.restart_slot == restart,
                "the copy is not running with the restart scheduled");
    else
      env.check(env.commit.pending && !env.commit.copying && env.restart_slot == restart,
                "the commit is not waiting with the restart scheduled");
    env.check_status();
    wait (env.cycle >= env.base + 4 * restart - 1);
    events_before  = env.events_read;
    errored_before = env.errored_read;
    wait (env.cycle >= env.base + 4 * restart + 1);
    env.check(env.commit.aborts == 1 && env.commit.pending && !env.commit.copying,
              "the restart did not abort the copy");
    env.check_status();
    env.read_check(RegAbortCount, 1, 32'hFFFF, "ABORT_COUNT after the restart");
    env.read_check(RegIntCause, 32'h2, 32'h2, "COMMIT_ABORT after the restart");
    env.read_check(RegEpoch, 1, 32'hFF, "EPOCH after the aborted copy");

    // crossings 0 to 99 of the new numbering, read with the old bank
    wait (env.cycle >= env.base + 4 * (restart + 100) + 1);
    env.check(env.events_read - events_before == 100 && env.errored_read == errored_before,
              $sformatf(
              "%0d events, %0d errored, between the restart and the next window",
              env.events_read - events_before,
              env.errored_read - errored_before
              ));
    env.check(nbm_epoch() == 1, "epoch changed before the retry");

    wait_commits(2);
    env.check(env.cycle < env.base + 4 * (restart + 180),
              "the retry did not complete in the next window");
    env.last_slot = restart + 300;
    env.stop_run();
    env.drain();
    tests.print_summary();
    env.check(env.commit.aborts == 1 && env.commit.dones == 2, $sformatf(
              "%0d aborts and %0d commits", env.commit.aborts, env.commit.dones));
    env.read_check(RegIntCause, 32'h3, 32'h3, "INT_CAUSE after the retry");
    env.check_status();
    tests.check_latency();
    tests.counters_check();
  endtask

  // traffic through every window slot while copies run and the bank flips in each slot phase
  task commit_traffic();
    int        orbit_slots = 500;
    int        window_start = 200;
    int        window_len = 150;
    int        phases_seen        [int];
    int        during_copy;
    bit [31:0] value;
    tests.reset_block(0);
    tests.timing(orbit_slots, window_start, window_len, 0, LinkEnAll);
    env.load_sine();
    tests.decision_setup(1);
    env.load_model(tests.case_model("ens_rand_2.hex"));
    env.lead = '{2, 0, 1, 3};
    env.send_links = 4'hF;
    env.first_slot = 4;
    env.last_slot = 4 * orbit_slots + 100;
    for (int orbit = 0; orbit < 5; orbit++)
      for (int k = 0; k < window_len; k++) env.intrude[orbit*orbit_slots+window_start+k] = 1;
    env.board.keep = 1;
    start_watch();
    env.start_run(0, 1);

    for (int orbit = 0; orbit < 4; orbit++) begin
      int done_count = env.commit.dones;
      if (orbit == 0) wait_commits(1);
      else begin
        // the request completes in phase orbit - 1 of window slot 5, the epoch changes in it
        env.load_model(variant(8));
        tests.command_at(RegCtrl, CtrlEnable | CtrlCommit, orbit * orbit_slots + window_start + 5,
                         orbit - 1);
        wait_commits(done_count + 1);
      end
      if (orbit == 3) continue;

      // one bias word changes and the next copy waits for the in-flight rule
      env.post(RegModelAddr, RowBias << 4);
      env.post(RegModelData, env.rng.word());
      env.post(RegCtrl, CtrlEnable | CtrlCommit);
      env.wait_apb_idle();
      env.check(env.commit.pending_from < env.commit.epoch_change + LatencySpec - 2,
                "request came after the in-flight rule allowed the copy");
      while (!env.commit.copying) env.wait_cycles(1);
      env.check(env.commit.copy_start == env.commit.epoch_change + LatencySpec - 2, $sformatf(
                "back-to-back copy starts at cycle %0d, epoch changed at %0d",
                env.commit.copy_start,
                env.commit.epoch_change
                ));
      wait_commits(env.commit.dones + 1);
    end
    env.stop_run();
    env.drain();
    watching = 0;
    tests.print_summary();

    // epoch changes in every phase, and events read during a copy use the old bank unerrored
    env.check(env.commit.dones == 7 && env.commit.aborts == 0, $sformatf(
              "%0d commits and %0d aborts", env.commit.dones, env.commit.aborts));
    env.check(epoch_changes.size() == 7 && copies.size() == 7, $sformatf(
              "%0d copies and %0d epoch changes seen", copies.size(), epoch_changes.size()));
    foreach (epoch_changes[i]) phases_seen[int'((epoch_changes[i]-env.base)%4)] = 1;
    env.check(phases_seen.num() == 4, $sformatf(
              "epoch changed in %0d slot phases", phases_seen.num()));
    foreach (env.board.kept[slot]) begin
      longint    read = env.base + 4 * slot;
      int        epoch = 0;
      observed_t seen = env.board.kept[slot];
      foreach (epoch_changes[i]) if (epoch_changes[i] < read) epoch = i + 1;
      env.check(
          seen.epoch == 8'(epoch), $sformatf(
          "slot %0d read at cycle %0d has epoch %0d, %0d expected", slot, read, seen.epoch, epoch));
      for (int i = 1; i < copies.size(); i++) begin
        if (read >= copies[i].start && read <= copies[i].last_row + 1) begin
          during_copy++;
          env.check(seen.error === 1'b0, $sformatf(
                    "slot %0d read during copy %0d is errored", slot, i));
        end
      end
    end
    $display("%0d events read during the copies after the first", during_copy);
    // every window slot carries an event, and a copy spans num_rows + 3 cycles up to its epoch change
    env.check(during_copy == 6 * ((int'(env.num_rows) + 3) / 4), $sformatf(
              "%0d events read during copies", during_copy));
    tests.check_latency();
    tests.counters_check();
    env.check_status();
  endtask

  // use case 2 with resyncs: a restart in mid-copy, one before the copy could start, one while a
  // model loads, and one in a window too short for the copy
  task uc2_resync();
    int     orbit_slots = 1000;
    longint opens;
    longint pulse;
    longint restart;
    int     aborts;
    int     offset;
    int     short_len;
    int     pulse_slot;
    tests.reset_block(0);
    tests.timing(orbit_slots, 0, 90, 5, LinkEnAll);
    env.load_sine();
    tests.menu_models = '{tests.case_model("ens_rand_6.hex"), tests.case_model("ens_rand_4.hex")};
    tests.decision_setup(1);
    env.load_model(tests.menu_models[0]);
    env.lead = '{0, 0, 1, 0};
    env.send_links = 4'hF;
    env.first_slot = 90;
    env.last_slot = 64 * orbit_slots;
    env.start_run(0, 1);
    wait_commits(1);

    // Restart 80 cycles into the copy, the new numbering opens a window at once and the copy
    // starts again there. A copy too short for a restart in it gets the restart 2 slots into the
    // window instead, scheduled before the window opens.
    env.load_model(variant(12));
    opens = window_opens(tests.now_slot() + 16);
    tests.command_at(RegCtrl, CtrlEnable | CtrlCommit, opens - 10, 1);
    aborts = env.commit.aborts;
    offset = pulse_in_copy(81);
    if (offset < 0) offset = 8 - env.resync_delay;
    restart = resync_at(env.base + 4 * opens + offset);
    wait_commits(2);
    env.check(env.commit.aborts == aborts + 1, "a restart in mid-copy did not abort");
    env.check(env.commit.copy_start >= env.base + 4 * restart,
              "the commit completed without a retry");
    env.check_status();

    // a restart 3 slots into a window keeps the copy from starting and ends the window
    env.load_model(variant(12));
    opens = window_opens(tests.now_slot() + 16);
    tests.command_at(RegCtrl, CtrlEnable | CtrlCommit, opens - 10, 1);
    aborts  = env.commit.aborts;
    restart = resync_at(env.base + 4 * (opens - 3) + 2);
    env.check(restart == opens + 3, $sformatf(
              "restart at slot %0d, window opens at %0d", restart, opens));
    wait (env.cycle >= env.base + 4 * (opens + 1) + 1);
    env.check(env.commit.pending && !env.commit.copying, "copy started with a restart scheduled");
    env.check_status();
    wait_commits(3);
    env.check(env.commit.aborts == aborts + 1, "a window ended by a restart did not abort");

    // a restart in mid-orbit with traffic while the next model loads, which takes about 4 slots
    // per row
    restart = resync_at(
        env.base + 4 * (tests.now_slot() + (env.num_rows < 150 ? 2 * env.num_rows : 300)));
    env.load_model(tests.case_model("ens_rand_4.hex"));
    env.write(RegCtrl, CtrlEnable | CtrlCommit);
    wait_commits(4);
    env.check(env.commit.copy_start > env.base + 4 * restart,
              "the commit did not wait for a window of the new numbering");
    env.last_slot = window_opens(tests.now_slot() + 16) - 200;
    env.stop_run();
    env.drain();
    tests.counters_check();
    env.upstream_restarts.delete();

    // windows too short for the copy: the first closes, a restart ends the second, and the window
    // that the restart opens closes too
    short_len = tests.short_window();
    env.write(RegQuietLen, short_len);
    env.write(RegIntCause, 32'h1F);
    env.cause_seen = 0;
    env.load_model(variant(12));
    env.first_slot = short_len;
    env.last_slot = 64 * orbit_slots;
    aborts = env.commit.aborts;
    env.start_run(2, 1);
    pulse_slot = short_len / 2 - 6 < 20 ? short_len / 2 - 6 : 20;
    restart = resync_at(env.base + 4 * (orbit_slots + pulse_slot) + 1);
    env.check(restart > orbit_slots && restart < orbit_slots + short_len, $sformatf(
              "restart at slot %0d, outside the window of slot %0d", restart, orbit_slots));
    wait (env.cycle >= env.base + 4 * (restart + short_len + 1));
    env.check(env.commit.aborts == aborts + 3, $sformatf(
              "%0d aborts in short windows", env.commit.aborts - aborts));
    env.read_check(RegAbortCount, nbm_abort_count(), 32'hFFFF, "ABORT_COUNT in short windows");
    env.read_check(RegIntCause, 32'h2, 32'h3, "INT_CAUSE after short windows");
    env.last_slot = restart + 200;
    env.stop_run();
    env.drain();
    env.upstream_restarts.delete();

    // the pending commit completes in a long window
    env.write(RegQuietLen, 90);
    env.first_slot = 90;
    env.last_slot  = orbit_slots + 100;
    env.start_run(3, 0);
    env.stop_run();
    env.drain();
    tests.print_summary();
    env.check(env.commit.dones == 5, $sformatf("%0d commits", env.commit.dones));
    env.check(env.total_events == env.sent_events, $sformatf(
              "%0d events read, %0d sent", env.total_events, env.sent_events));
    env.read_check(RegIntCause, 32'h3, 32'h3, "INT_CAUSE after the retry");
    tests.check_latency();
    tests.check_accepts();
    tests.counters_check();
  endtask

  // playback after a commit uses the model of the current epoch, without one it repeats the
  // originals, and a playback started during a copy lets the copy finish
  task spy_commit();
    int     orbit_slots = 400;
    int     changed;
    int     aborts;
    longint orbit;
    longint opens;
    int     play_offset;
    tests.reset_block(0);
    tests.spy_status_check(4'h0, "SPY_STATUS after reset");
    tests.timing(orbit_slots, 0, 80, 7, LinkEnAll);
    env.load_sine();
    tests.decision_setup(1);
    env.write(RegIntEnable, 32'hFF);
    env.load_model(tests.case_model("ens_rand_3.hex"));
    env.lead = '{1, 0, 2, 0};
    env.send_links = 4'hF;
    env.first_slot = 80;
    env.last_slot = 64 * orbit_slots;
    env.start_run(0, 1);
    wait_commits(1);
    tests.spy_status_check(4'h0, "SPY_STATUS committed after the first commit");

    // capture 200 events, commit a new model, then replay them under it
    tests.command_at(RegSpyCtrl, SpyArm, orbit_slots + 100, 2);
    tests.spy_status_check(4'h1, "SPY_STATUS with committed cleared by the arm");
    tests.command_at(RegSpyCtrl, SpyStop, orbit_slots + 300, 2);
    tests.spy_stopped_wait(400, "capture stop");
    env.load_model(variant(32));
    env.write(RegCtrl, CtrlEnable | CtrlCommit);
    wait_commits(2);
    tests.spy_status_check(4'h2, "SPY_STATUS committed after a commit");
    env.write(RegSpyStart, 20);
    env.write(RegSpyLen, 150);
    changed = env.replay_changed;
    tests.command_at(RegSpyCtrl, SpyPlay, tests.now_slot() + 8, 2);
    while (env.play_active) env.wait_cycles(1);
    tests.poll(RegSpyStatus, 3, 0, 100, "playback end");
    $display("%0d of 150 replayed decisions differ from their capture",
             env.replay_changed - changed);
    env.check(env.replay_changed > changed, "no replayed decision changed with the new model");

    // no commit since the arm: every replay equals its original
    orbit = tests.now_slot() / orbit_slots + 1;
    tests.command_at(RegSpyCtrl, SpyArm, orbit * orbit_slots + 100, 2);
    tests.command_at(RegSpyCtrl, SpyStop, orbit * orbit_slots + 250, 2);
    tests.spy_stopped_wait(400, "second capture stop");
    tests.spy_status_check(4'h2, "SPY_STATUS with no commit since the arm");
    env.write(RegSpyStart, 0);
    env.write(RegSpyLen, 100);
    changed = env.replay_changed;
    tests.command_at(RegSpyCtrl, SpyPlay, tests.now_slot() + 8, 2);
    while (env.play_active) env.wait_cycles(1);
    tests.poll(RegSpyStatus, 3, 0, 100, "second playback end");
    env.check(env.replay_changed == changed, "a replay differs from its capture with no commit");

    // playback requested in a running copy, 5 slots into it when the copy is long enough
    env.load_model(variant(32));
    opens = window_opens(tests.now_slot() + 16);
    tests.command_at(RegCtrl, CtrlEnable | CtrlCommit, opens - 8, 1);
    aborts = env.commit.aborts;
    play_offset = (int'(env.num_rows) + 2) / 4 - 1;
    if (play_offset > 5) play_offset = 5;
    tests.command_at(RegSpyCtrl, SpyPlay, opens + play_offset, 2);
    env.check(env.commit.copying && env.play_active, "playback did not start during the copy");
    wait_commits(3);
    env.check(env.play_active && env.commit.aborts == aborts,
              "the copy did not finish beside the playback");
    while (env.play_active) env.wait_cycles(1);
    tests.poll(RegSpyStatus, 3, 0, 100, "third playback end");
    tests.spy_status_check(4'h2, "SPY_STATUS committed after the copy beside the playback");

    env.last_slot = (tests.now_slot() / orbit_slots + 1) * orbit_slots + 100;
    env.stop_run();
    env.drain();
    tests.print_summary();
    env.check(env.board.replayed == 350, $sformatf("%0d replayed decisions", env.board.replayed));
    tests.check_latency();
    tests.counters_check();
  endtask

  // writes, beats and a resync held on the ports in reset, the first cycles after it, and a reset
  // in mid-copy with decisions in flight
  task reset_ready();
    longint copy_start;
    fork
      begin
        env.wait_cycles(2);
        for (int c = 1; c <= 6; c++) begin
          foreach (env.links[l]) begin
            beat_t beat;
            beat.valid = 1;
            beat.data = '1;
            beat.beat = 2'(c % 4);
            beat.crossing = 12'd9;
            beat.last = c % 4 == 3;
            void'(env.links[l].place(env.cycle + c, beat));
          end
        end
        env.resync.pulses.push_back(env.cycle + 2);
      end
    join_none
    env.reset_probe = 1;
    tests.reset_block(1);
    env.reset_probe = 0;
    env.read_check(RegMask, 0, 32'hFFFFFFFF, "MASK after writes in reset");
    env.read_check(RegCtrl, 0, 32'hFFFFFFFF, "CTRL after writes in reset");
    env.read_check(RegIntCause, 0, 32'hFFFFFFFF, "INT_CAUSE after reset");

    // a run, then a reset 100 cycles into the second copy
    tests.timing(400, 0, 80, 3, LinkEnAll);
    env.load_sine();
    tests.decision_setup(1);
    env.load_model(tests.case_model("ens_rand_4.hex"));
    env.lead = '{0, 1, 0, 2};
    env.send_links = 4'hF;
    env.first_slot = 80;
    env.last_slot = 16 * 400;
    env.start_run(0, 1);
    wait_commits(1);
    env.load_model(variant(8));
    env.write(RegCtrl, CtrlEnable | CtrlCommit);
    while (!env.commit.copying) env.wait_cycles(1);
    copy_start = env.commit.copy_start;
    wait (env.cycle >= copy_start + (env.num_rows < 200 ? env.num_rows / 2 : 100));
    tests.reset_block(3);
    env.read_check(RegEpoch, 0, 32'hFF, "EPOCH after a reset in mid-copy");
    env.read_check(RegAbortCount, 0, 32'hFFFF, "ABORT_COUNT after reset");
    env.read_check(RegIntCause, 0, 32'hFF, "INT_CAUSE after a reset in mid-copy");
    env.read_check(RegSpyStatus, 0, 32'h03FF_001F, "SPY_STATUS after reset");
    env.read_check(RegEventCount, 0, 32'hFFFFFFFF, "EVENT_COUNT after reset");

    // a new run needs a new commit, events before it carry the model cause
    tests.timing(400, 200, 80, 0, LinkEnAll);
    env.load_sine();
    tests.decision_setup(1);
    env.load_model(tests.case_model("ens_rand_5.hex"));
    env.lead = '{3, 0, 0, 1};
    env.first_slot = 4;
    env.last_slot = 400 + 100;
    env.start_run(2, 1);
    env.stop_run();
    env.drain();
    tests.print_summary();
    env.check(env.cause_count[CauseModel] == 200, $sformatf(
              "%0d events with the model cause", env.cause_count[CauseModel]));
    env.check(env.commit.dones == 1, $sformatf("%0d commits after the reset", env.commit.dones));
    tests.counters_check();
    env.check_status();
  endtask

  // Reset in scan test mode comes from the pin with no synchronizer, so the block leaves reset
  // at the first edge. The block then goes back to functional mode through a reset and runs.
  task scan_reset();
    env.reset_probe = 1;
    tests.reset_block(2, 1);
    env.reset_probe = 0;
    env.read_check(RegMask, 0, 32'hFFFFFFFF, "MASK after writes in a scan reset");
    env.read_check(RegCtrl, 0, 32'hFFFFFFFF, "CTRL after writes in a scan reset");
    env.read_check(RegIntCause, 0, 32'hFFFFFFFF, "INT_CAUSE after a scan reset");
    tests.reset_block(1);
    tests.timing(400, 200, 80, 0, LinkEnAll);
    env.load_sine();
    tests.decision_setup(1);
    env.load_model(tests.case_model("ens_rand_5.hex"));
    env.lead = '{0, 2, 1, 0};
    env.send_links = LinkEnAll;
    env.first_slot = 4;
    env.last_slot = 400 + 100;
    env.start_run(3, 1);
    env.stop_run();
    env.drain();
    tests.print_summary();
    env.check(env.commit.dones == 1, $sformatf("%0d commits after the reset", env.commit.dones));
    tests.counters_check();
    env.check_status();
  endtask

  // RESYNC_DELAY at its minimum with a lead-3 link, and resyncs in each slot phase
  task lead3_resync();
    int     orbit_slots = 1000;
    int     phases                        [4] = '{3, 0, 1, 2};
    longint restart;
    int     resync_delay = ResyncDelayMin;
    int     start_phase = 1;
    void'($value$plusargs("resync_delay=%d", resync_delay));
    void'($value$plusargs("start_phase=%d", start_phase));
    tests.reset_block(0);
    tests.timing(orbit_slots, 500, 80, 0, LinkEnAll);
    env.refused(1, RegResyncDelay, 16);
    env.refused(1, RegResyncDelay, 0);
    env.refused(1, RegResyncDelay, 32'h0000_0F10);
    env.read_check(RegResyncDelay, ResyncDelayDefault, 32'hFFFFFFFF, "RESYNC_DELAY after refusals");
    env.write(RegResyncDelay, resync_delay);
    env.read_check(RegResyncDelay, resync_delay, 32'hFFFFFFFF, "RESYNC_DELAY at its minimum");
    env.load_sine();
    tests.decision_setup(1);
    env.load_model(tests.case_model("ens_rand_5.hex"));
    env.lead = '{3, 0, 3, 1};
    env.send_links = 4'hF;
    env.first_slot = 4;
    env.last_slot = 64 * orbit_slots;
    env.start_run(start_phase, 1);
    wait_commits(1);

    // with t + 17 on a read cycle the crossing-0 record of a lead-3 link starts in cycle t
    foreach (phases[k]) begin
      int errored = env.errored_read;
      int flagged = env.cause_count[CauseResync];
      restart = resync_at(env.base + 4 * (tests.now_slot() + 40) + phases[k]);
      wait (env.cycle >= env.base + 4 * (restart + 30));
      env.check(env.crossing_at(restart) == 0 && env.restart_slot < 0, "restart did not happen");
      if (phases[k] == 3) begin
        env.check(env.errored_read == errored, $sformatf(
                  "%0d events errored by a resync between records", env.errored_read - errored));
        for (int l = 0; l < 4; l++) begin
          env.check((env.link_status(l) & 32'h3710) == (32'h600 | 32'(env.lead[l]) << 12),
                    $sformatf("alignment model has link %0d at 0x%08h", l, env.link_status(l)));
          env.read_check(RegLinkStatus + 12'(4 * l), env.link_status(l), 32'h371F, $sformatf(
                         "LINK_STATUS %0d after a resync between records", l));
        end
      end else
        env.check(env.cause_count[CauseResync] > flagged, $sformatf(
                  "no record flagged by a resync in phase %0d", phases[k]));
    end
    env.last_slot = tests.now_slot() + 20;
    env.stop_run();
    env.drain();
    tests.print_summary();
    tests.check_latency();
    tests.counters_check();
  endtask

  // an access that completes in the given cycle
  task access_at(bit write, bit [11:0] addr, bit [31:0] data, longint target,
                 output nb_apb_txn txn);
    int waits;
    waits = !write && addr == RegModelData ? 1 : 0;
    env.check(env.cycle < target - 12, $sformatf(
              "access to 0x%03h for cycle %0d planned too late", addr, target));
    wait (env.cycle >= target - 12);
    env.wait_apb_idle();
    wait (env.cycle >= target - 2 - waits);
    txn = new();
    txn.write = write;
    txn.addr = addr;
    txn.data = data;
    txn.strb = 4'hF;
    env.apb.push(txn);
    wait (txn.done);
    env.check(txn.done_cycle == target, $sformatf(
              "access to 0x%03h completed in cycle %0d, planned %0d", addr, txn.done_cycle, target
              ));
  endtask

  // A request in phase 0 of a window slot starts the copy in phase 1, so the epoch changes in a
  // read cycle. Returns that cycle.
  task commit_on_read(longint slot);
    tests.command_at(RegCtrl, CtrlEnable | CtrlCommit, slot, 0);
    env.wait_cycles(2);
    env.check(env.commit.copying && env.commit.copy_start == env.cycle - 1,
              "the copy did not start in the cycle after the request");
  endtask

  // an epoch change in a read cycle, checked once its decisions are out
  function void meeting(longint change, string what);
    env.check((change - env.base) % 4 == 0 && env.commit.epoch_change == change, $sformatf(
              "%s: the epoch changed in cycle %0d, not in the read cycle %0d",
              what,
              env.commit.epoch_change,
              change
              ));
    meeting_cycles.push_back(change);
    meeting_epochs.push_back(env.commit.dones - 1);
    meeting_names.push_back(what);
  endfunction

  // the event read in the cycle of the epoch change keeps the old epoch, the next one has the new
  function void check_meetings();
    foreach (meeting_cycles[i]) begin
      longint    slot;
      int        old_epoch;
      observed_t earlier;
      observed_t later;
      slot = (meeting_cycles[i] - env.base) / 4;
      old_epoch = meeting_epochs[i];
      if (!env.board.kept.exists(slot) || !env.board.kept.exists(slot + 1)) begin
        env.fail($sformatf(
                 "%s: no decisions kept for slots %0d and %0d", meeting_names[i], slot, slot + 1));
        continue;
      end
      earlier = env.board.kept[slot];
      later   = env.board.kept[slot+1];
      env.check(earlier.epoch == 8'(old_epoch) && later.epoch == 8'(old_epoch + 1), $sformatf(
                "%s: slots %0d and %0d have epochs %0d and %0d, expected %0d and %0d",
                meeting_names[i],
                slot,
                slot + 1,
                earlier.epoch,
                later.epoch,
                old_epoch,
                old_epoch + 1
                ));
      if (old_epoch == 0)
        env.check(earlier.error === 1'b1 && later.error === 1'b0, $sformatf(
                  "%s: error bits %0d and %0d around the first epoch change",
                  meeting_names[i],
                  earlier.error,
                  later.error
                  ));
    end
  endfunction

  // CTRL, MODEL_DATA and SPY_CTRL accesses in the cycle in which the epoch changes and an event
  // is read
  task commit_meet();
    int               orbit_slots = 500;
    int               window_start = 200;
    int               window_len = 160;
    longint           change;
    longint           window;
    nb_apb_txn        txn;
    int               value;
    int               entries;
    int               epoch;
    bit        [31:0] bias_word;
    longint           play_slot;
    int               play_length;
    tests.reset_block(0);
    tests.timing(orbit_slots, window_start, window_len, 0, LinkEnAll);
    env.load_sine();
    tests.decision_setup(1);
    env.write(RegIntEnable, 32'hFF);
    env.load_model(tests.case_model(TbBuild == BuildTower ? "ens_twr_1.hex" : "ens_rand_2.hex"));
    env.lead = '{2, 0, 1, 3};
    env.send_links = 4'hF;
    env.first_slot = 4;
    env.last_slot = 7 * orbit_slots + 100;
    for (int orbit = 0; orbit < 8; orbit++)
      for (int k = 0; k < window_len; k++) env.intrude[orbit*orbit_slots+window_start+k] = 1;
    env.board.keep = 1;
    env.start_run(0, 0);

    // CTRL.COMMIT at the first epoch change: the event read then still has the model cause,
    // and the request makes a new commit pending that waits for the in-flight rule
    commit_on_read(window_start + 5);
    change = env.commit.last_row + 1;
    access_at(1, RegCtrl, CtrlEnable | CtrlCommit, change, txn);
    meeting(change, "CTRL.COMMIT");
    env.check(env.commit.pending && !env.commit.copying && env.commit.pending_from == change + 1,
              "CTRL.COMMIT in the cycle of the epoch change did not make a commit pending");
    env.check_status();
    wait_commits(2);
    env.check(env.commit.copy_start == change + LatencySpec - 2, $sformatf(
              "the second copy started in cycle %0d, the epoch changed in %0d",
              env.commit.copy_start,
              change
              ));

    // a MODEL_DATA write is taken into the shadow and reaches the bank with the next commit
    env.load_model(variant(8));
    env.write(RegModelAddr, RowBias << 4);
    window = orbit_slots + window_start;
    commit_on_read(window + 5);
    change = env.commit.last_row + 1;
    epoch = env.commit.dones;
    bias_word = env.rng.word();
    access_at(1, RegModelData, bias_word, change, txn);
    meeting(change, "MODEL_DATA write");
    env.check(!txn.err, "MODEL_DATA write in the cycle of the epoch change refused");
    env.write(RegCtrl, CtrlEnable | CtrlCommit);
    wait_commits(epoch + 2);
    env.write(RegModelAddr, RowBias << 4);
    env.read_check(RegModelData, bias_word, 32'hFFFFFFFF, "MODEL_DATA written at the epoch change");

    // a MODEL_DATA read whose first access cycle writes the last row is refused
    env.load_model(variant(8));
    env.write(RegModelAddr, RowBias << 4 | 1);
    window = 2 * orbit_slots + window_start;
    commit_on_read(window + 5);
    change = env.commit.last_row + 1;
    access_at(0, RegModelData, 0, change, txn);
    meeting(change, "MODEL_DATA read");
    env.check(txn.err && txn.rdata == 0, $sformatf(
              "MODEL_DATA read during the last row: 0x%08h error %0d", txn.rdata, txn.err));
    env.read_check(RegModelAddr, RowBias << 4 | 1, 32'h1FFF, "MODEL_ADDR after the refused read");

    // one that starts its access in the cycle of the epoch change is answered
    env.load_model(variant(8));
    env.write(RegModelAddr, RowBias << 4 | 1);
    window = 3 * orbit_slots + window_start;
    commit_on_read(window + 5);
    change = env.commit.last_row + 1;
    access_at(0, RegModelData, 0, change + 1, txn);
    meeting(change, "MODEL_DATA read after the last row");
    value = int'(txn.model_value);
    env.check(!txn.err && txn.rdata == 32'(value), $sformatf(
              "MODEL_DATA read after the last row: 0x%08h error %0d, model 0x%08h",
              txn.rdata,
              txn.err,
              value
              ));
    env.read_check(RegModelAddr, RowBias << 4 | 2, 32'h1FFF, "MODEL_ADDR after the read");

    // SPY_CTRL.ARM: the event read in the same cycle is not captured and committed is cleared
    env.load_model(variant(8));
    window = 4 * orbit_slots + window_start;
    commit_on_read(window + 5);
    change = env.commit.last_row + 1;
    access_at(1, RegSpyCtrl, SpyArm, change, txn);
    meeting(change, "SPY_CTRL.ARM");
    env.check(nbm_spy_committed() == 0, "the model keeps committed set after the arm");
    tests.command_at(RegSpyCtrl, SpyStop, (change - env.base) / 4 + 30, 2);
    tests.spy_stopped_wait(400, "capture stop after the arm");
    tests.spy_status_check(4'h2, "SPY_STATUS after an arm at the epoch change");
    entries = env.spy_ring.size();
    env.check(entries == 30 && env.spy_ring[0].slot == (change - env.base) / 4 + 1, $sformatf(
              "%0d entries, the first from slot %0d", entries, env.spy_ring[0].slot));
    tests.spy_readout(0, entries, 100);

    // SPY_CTRL.STOP: the event read in the same cycle is the last one captured
    env.load_model(variant(8));
    window = 5 * orbit_slots + window_start;
    tests.command_at(RegSpyCtrl, SpyArm, window + 1, 2);
    commit_on_read(window + 5);
    change = env.commit.last_row + 1;
    epoch  = env.commit.dones;
    access_at(1, RegSpyCtrl, SpyStop, change, txn);
    meeting(change, "SPY_CTRL.STOP");
    tests.spy_stopped_wait(400, "capture stop at the epoch change");
    tests.spy_status_check(4'h2, "SPY_STATUS after a stop at the epoch change");
    entries = env.spy_ring.size();
    env.check(
        entries != 0 && env.spy_ring[entries-1].slot == (change - env.base) / 4 &&
              env.spy_ring[entries-1].epoch == 8'(epoch),
        $sformatf(
        "%0d entries, the last from slot %0d with epoch %0d",
        entries,
        env.spy_ring[entries-1].slot,
        env.spy_ring[entries-1].epoch
        ));
    tests.spy_readout(0, entries, 100);

    // SPY_CTRL.PLAY in a read cycle: that event is live, the next slot is dropped. A short copy
    // leaves fewer entries and the readout ends inside the window.
    play_length = entries < 20 ? entries : 20;
    env.write(RegSpyStart, 0);
    env.write(RegSpyLen, play_length);
    play_slot = tests.now_slot() + 8;
    while (env.window_open(play_slot) || env.window_open(play_slot + 30)) play_slot++;
    env.check(!env.window_open(play_slot) && !env.window_open(play_slot + 30),
              "the playback runs into a quiet window");
    tests.command_at(RegSpyCtrl, SpyPlay, play_slot, 0);
    env.check(env.play_active && env.play_first_slot == play_slot + 2,
              "PLAY in a read cycle was refused or misplaced");
    while (env.play_active) env.wait_cycles(1);
    tests.poll(RegSpyStatus, 3, 0, 100, "playback end");

    env.stop_run();
    env.drain();
    tests.print_summary();
    check_meetings();
    env.check(env.board.replayed == play_length, $sformatf(
              "%0d replayed decisions", env.board.replayed));
    env.check(env.board.kept.exists(play_slot
              ) && env.board.kept[play_slot].playback === 1'b0 && !env.board.kept.exists(
              play_slot + 1) && env.board.kept.exists(play_slot + 2
              ) && env.board.kept[play_slot+2].playback === 1'b1, $sformatf(
              "decisions around the PLAY in slot %0d", play_slot));
    env.check(meeting_cycles.size() == 6, $sformatf(
              "%0d accesses met an epoch change", meeting_cycles.size()));
    env.check(env.commit.dones == 8 && env.commit.aborts == 0, $sformatf(
              "%0d commits and %0d aborts", env.commit.dones, env.commit.aborts));
    tests.check_latency();
    tests.counters_check();
    env.check_status();
  endtask

  // SPY_CTRL.ARM, STOP and PLAY completing in slot phase 3, the cycle before a read
  task spy_phase3();
    int     orbit_slots = 400;
    longint arm_slot;
    longint stop_slot;
    longint play_slot;
    int     entries;
    tests.reset_block(0);
    tests.timing(orbit_slots, 0, 80, 5, LinkEnAll);
    env.load_sine();
    tests.decision_setup(1);
    env.write(RegIntEnable, 32'hFF);
    env.load_model(tests.case_model(TbBuild == BuildTower ? "ens_twr_2.hex" : "ens_rand_4.hex"));
    env.lead = '{1, 0, 2, 0};
    env.send_links = 4'hF;
    env.first_slot = 80;
    env.last_slot = 3 * orbit_slots;
    env.board.keep = 1;
    env.start_run(0, 1);
    wait_commits(1);

    // the event read in the cycle after an ARM is the first captured, the one after a STOP is not
    arm_slot  = orbit_slots + 100;
    stop_slot = orbit_slots + 140;
    tests.command_at(RegSpyCtrl, SpyArm, arm_slot, 3);
    tests.command_at(RegSpyCtrl, SpyStop, stop_slot, 3);
    tests.spy_stopped_wait(400, "capture stop in phase 3");
    entries = env.spy_ring.size();
    env.check(
        entries == stop_slot - arm_slot && env.spy_ring[0].slot == arm_slot + 1 &&
              env.spy_ring[entries-1].slot == stop_slot,
        $sformatf(
        "%0d entries from slot %0d to %0d, expected slots %0d to %0d",
        entries,
        env.spy_ring[0].slot,
        env.spy_ring[entries-1].slot,
        arm_slot + 1,
        stop_slot
        ));
    tests.spy_status_check(4'h2, "SPY_STATUS after a capture armed and stopped in phase 3");
    tests.spy_readout(0, entries, 100);

    // the slot read in the cycle after a PLAY is dropped and the next one replays the first entry
    env.write(RegSpyStart, 0);
    env.write(RegSpyLen, 10);
    play_slot = tests.now_slot() + 8;
    env.check(!env.window_open(play_slot) && !env.window_open(play_slot + 20),
              "the playback runs into a quiet window");
    tests.command_at(RegSpyCtrl, SpyPlay, play_slot, 3);
    env.check(env.play_active && env.play_first_slot == play_slot + 2,
              "PLAY in phase 3 was refused or misplaced");
    while (env.play_active) env.wait_cycles(1);
    tests.poll(RegSpyStatus, 3, 0, 100, "playback end");

    env.last_slot = tests.now_slot() + 20;
    env.stop_run();
    env.drain();
    tests.print_summary();
    env.check(env.board.replayed == 10, $sformatf("%0d replayed decisions", env.board.replayed));
    env.check(env.board.kept.exists(play_slot
              ) && env.board.kept[play_slot].playback === 1'b0 && !env.board.kept.exists(
              play_slot + 1) && env.board.kept.exists(play_slot + 2
              ) && env.board.kept[play_slot+2].playback === 1'b1, $sformatf(
              "decisions around the PLAY in phase 3 of slot %0d", play_slot));
    tests.check_latency();
    tests.counters_check();
    env.check_status();
  endtask

  // CTRL.ENABLE cleared by a write that completes in a read cycle, then a new run
  task disable_read();
    int     orbit_slots = 400;
    longint stop_slot;
    int     sent;
    tests.reset_block(0);
    tests.timing(orbit_slots, 0, 80, 9, LinkEnAll);
    env.load_sine();
    tests.decision_setup(1);
    env.write(RegIntEnable, 32'hFF);
    env.load_model(tests.case_model(TbBuild == BuildTower ? "ens_twr_1.hex" : "ens_rand_3.hex"));
    env.lead = '{0, 2, 1, 3};
    env.send_links = 4'hF;
    env.first_slot = 80;
    env.last_slot = orbit_slots + 200;
    env.board.keep = 1;
    env.start_run(1, 1);
    wait_commits(1);

    // the upstream goes on sending after the disable
    stop_slot = orbit_slots + 150;
    tests.command_at(RegCtrl, 0, stop_slot, 0);
    env.check(!env.running && !env.enabled, "the disable was not taken");
    env.drain();
    env.check(env.board.kept.exists(stop_slot) && !env.board.kept.exists(stop_slot + 1), $sformatf(
              "decisions around the disable in the read cycle of slot %0d", stop_slot));
    env.check_status();
    tests.counters_check();

    // a new run needs a new run-start resync and keeps the model
    env.board.kept.delete();
    env.first_slot = 80;
    env.last_slot  = orbit_slots + 100;
    env.start_run(2, 0);
    env.stop_run();
    env.drain();
    tests.print_summary();
    for (longint slot = env.first_slot; slot <= env.last_slot; slot++)
      if (!env.window_open(slot)) sent++;
    env.check(env.board.kept.size() == sent, $sformatf(
              "%0d decisions in the second run, %0d sent", env.board.kept.size(), sent));
    env.check(env.errored_read == 0, "errored events in a clean run");
    tests.check_latency();
    tests.counters_check();
    env.check_status();
  endtask

  // the tower build has no HT_THRESHOLD, DR2_SHIFT or SINE
  task unmapped();
    bit [11:0] addrs[$];
    addrs = '{
        RegHtThreshold,
        RegDr2Shift,
        RegSine,
        RegSine + 12'h004,
        RegSine + 12'h200,
        RegSine + 12'h3FC
    };
    tests.reset_block(0);
    foreach (addrs[i]) begin
      env.refused(1, addrs[i], 32'hFFFF_FFFF);
      env.refused(0, addrs[i], 0);
    end
    tests.timing(200, 0, 40, 0, LinkEnAll);
    tests.decision_setup(1);
    env.lead = '{1, 0, 0, 0};
    env.send_links = 4'hF;
    env.first_slot = 40;
    env.last_slot = 190;
    env.start_run(0, 0);
    foreach (addrs[i]) begin
      env.refused(1, addrs[i], 32'h0000_0003);
      env.refused(0, addrs[i], 0);
    end
    env.stop_run();
    env.drain();
    tests.print_summary();
    env.check(env.cause_count[CauseModel] == env.total_events,
              "events without a model were not all errored");
    tests.counters_check();
  endtask

  // ranks and deltaR squared codes of the top four, as stimulus for the probe trees
  function void dr2_codes(bit [1023:0] payload, int shift, output int codes[6]);
    int pair_i[6] = '{0, 0, 0, 1, 1, 2};
    int pair_j[6] = '{1, 2, 3, 2, 3, 3};
    int top[4];
    for (int i = 0; i < 16; i++) begin
      int rank = 0;
      for (int j = 0; j < 16; j++) begin
        if (payload[64*j+:16] > payload[64*i+:16] ||
            (payload[64*j+:16] == payload[64*i+:16] && j < i))
          rank++;
      end
      if (rank < 4) top[rank] = i;
    end
    for (int k = 0; k < 6; k++) begin
      bit [11:0] eta_i = payload[64*top[pair_i[k]]+16+:12];
      bit [11:0] eta_j = payload[64*top[pair_j[k]]+16+:12];
      bit [11:0] phi_i = payload[64*top[pair_i[k]]+28+:12];
      bit [11:0] phi_j = payload[64*top[pair_j[k]]+28+:12];
      bit [11:0] dphi_code = phi_i - phi_j;
      longint deta = longint'($signed(eta_i)) - longint'($signed(eta_j));
      longint dphi = longint'($signed(dphi_code));
      longint sum = (deta * deta + dphi * dphi) >> shift;
      codes[k] = sum > 65535 ? 65535 : int'(sum);
    end
  endfunction

  // four leading objects within radius codes of a random centre, in random object slots
  function bit [1023:0] cluster_event(int radius);
    bit [1023:0] payload;
    int          slot_of [16];
    int          eta0;
    int          phi0;
    foreach (slot_of[i]) slot_of[i] = i;
    for (int i = 15; i > 0; i--) begin
      int j = int'(env.rng.below(i + 1));
      int keep = slot_of[i];
      slot_of[i] = slot_of[j];
      slot_of[j] = keep;
    end
    eta0 = int'(env.rng.below(4096 - 2 * radius)) - 2048 + radius;
    phi0 = int'(env.rng.below(4096));
    payload = 0;
    for (int i = 0; i < 16; i++) begin
      bit [63:0] object = {env.rng.word(), env.rng.word()};
      if (i < 4) begin
        object[15:0]  = 16'(60000 - 10000 * i - int'(env.rng.below(1000)));
        object[27:16] = 12'(eta0 + int'(env.rng.below(2 * radius + 1)) - radius);
        object[39:28] = 12'(phi0 + int'(env.rng.below(2 * radius + 1)) - radius);
      end else object[15:0] = 16'(env.rng.below(5000));
      payload[64*slot_of[i]+:64] = object;
    end
    return payload;
  endfunction

  // DR2_SHIFT at 0, 4, 9 and 15, each tree sitting on the deltaR codes of one target event
  task dr2_shift();
    int          orbit_slots = 600;
    int          shifts            [ 4] = '{0, 4, 9, 15};
    int          radius            [ 4] = '{90, 360, 2036, 2047};
    bit [1023:0] targets           [ 4]                          [$];
    bit [1023:0] trees             [];
    int          bias              [ 4];
    bit [  63:0] cuts              [32];
    int          probed;
    int          separated;
    tests.reset_block(0);
    env.read_check(RegDr2Shift, 0, 32'hFFFFFFFF, "DR2_SHIFT after reset");
    tests.timing(orbit_slots, 0, 80, 0, LinkEnAll);
    env.load_sine();
    tests.decision_setup(1);

    trees = new[env.num_trees];
    for (int t = 0; t < int'(env.num_trees); t++) begin
      int          segment = t * 4 / int'(env.num_trees);
      int          codes                                   [6];
      int          node = 0;
      bit [1023:0] record;
      bit [1023:0] target = cluster_event(radius[segment]);
      targets[segment].push_back(target);
      dr2_codes(target, shifts[segment], codes);
      record = tests.builder.random_tree();
      for (int g = 0; g < 6; g++) record[6*g+:6] = 6'(FeatDr2Base + g);
      record[6*6+:6] = 6'(FeatDphiBase + env.rng.below(6));
      for (int n = 0; n < 31; n++) record[48+3*n+:3] = 3'(env.rng.below(6));
      for (int level = 0; level < 5; level++) begin
        int slot = (level + t) % 6;
        bit left = env.rng.chance(50) || codes[slot] == 0;
        record[48+3*node+:3] = 3'(slot);
        record[141+16*node+:16] = 16'(left ? codes[slot] : codes[slot] - 1);
        node = left ? 2 * node + 1 : 2 * node + 2;
      end
      record[1022:1021] = 2'(t % 4);
      trees[t] = record;
    end
    foreach (bias[c]) bias[c] = int'(env.rng.below(2000)) - 1000;
    tests.builder.random_cuts(cuts, 6000);
    env.load_model(tests.builder.assemble(trees, bias, cuts));

    // the codes above agree with the model, and a target's leaf changes with a neighbouring
    // shift; the model's shift is moved here only while the block is disabled and put back
    for (int t = 0; t < int'(env.num_trees); t++) begin
      int          segment = t * 4 / int'(env.num_trees);
      bit [1023:0] target = targets[segment][t%targets[segment].size()];
      bit [1023:0] features;
      int          codes                                                [6];
      int          leaf;
      dr2_codes(target, shifts[segment], codes);
      nbm_reg_write(int'(RegDr2Shift), shifts[segment]);
      nbm_features(target, features);
      for (int k = 0; k < 6; k++) begin
        env.check(int'(features[16*(FeatDr2Base+k)+:16]) == codes[k], $sformatf(
                  "target of tree %0d: deltaR code %0d of pair %0d, model %0d",
                  t,
                  codes[k],
                  k,
                  features[16*(FeatDr2Base+k)+:16]
                  ));
      end
      leaf = nbm_tree_leaf(trees[t], features);
      for (int step = -1; step <= 1; step += 2) begin
        if (shifts[segment] + step < 0 || shifts[segment] + step > 15) continue;
        nbm_reg_write(int'(RegDr2Shift), shifts[segment] + step);
        nbm_features(target, features);
        probed++;
        if (nbm_tree_leaf(trees[t], features) != leaf) separated++;
      end
    end
    nbm_reg_write(int'(RegDr2Shift), 0);
    $display("%0d of %0d neighbouring shifts change the leaf of the target's tree", separated,
             probed);
    env.check(separated * 5 >= probed * 4, "the probe trees do not separate neighbouring shifts");

    // orbit k runs shift k: targets on even slots, clustered or random events between them
    env.lead = '{1, 0, 2, 0};
    env.send_links = 4'hF;
    env.first_slot = 80;
    env.last_slot = 4 * orbit_slots - 1;
    for (int k = 0; k < 4; k++)
      for (int s = 80; s < orbit_slots; s++) begin
        longint slot = k * orbit_slots + s;
        if (s % 2 == 0) env.crafted[slot] = targets[k][(s/2)%targets[k].size()];
        else if (s % 8 != 1) env.crafted[slot] = cluster_event(radius[k]);
      end
    env.write(RegDr2Shift, 32'hABCD_0010 | shifts[0]);
    env.read_check(RegDr2Shift, shifts[0], 32'hFFFFFFFF, "DR2_SHIFT reserved bits");
    env.start_run(0, 1);
    for (int k = 1; k < 4; k++) begin
      // written inside the window, more than 32 cycles before the next event
      tests.command_at(RegDr2Shift, 32'hFFFF_FFF0 | shifts[k], k * orbit_slots + 20, 1);
      env.read_check(RegDr2Shift, shifts[k], 32'hFFFFFFFF, "DR2_SHIFT");
    end
    env.stop_run();
    env.drain();
    tests.print_summary();
    env.check(env.errored_read == 0, "errored events in a clean run");
    env.check(env.board.decisions == 4 * (orbit_slots - 80), $sformatf(
              "%0d decisions", env.board.decisions));
    tests.check_latency();
    tests.counters_check();
  endtask
endclass
