// accesses in the read cycle of an epoch change, and models with words never written
class nb_epoch_tests extends nb_tests;
  localparam int OrbitSlots = 400;
  localparam int WindowStart = 150;
  localparam int WindowLen = 160;

  function new(nb_env env);
    super.new(env);
  endfunction

  task run_epoch(string name);
    case (name)
      "epoch_meet": epoch_meet();
      "partial_model", "partial_model_xinit": partial_model();
      default: begin
        $display("TEST FAILED: unknown epoch test %s", name);
        $fatal(1, "unknown test");
      end
    endcase
  endtask

  function longint slot_of(longint at);
    return (at - env.base) / 4;
  endfunction

  // A request in phase 0 of the sixth slot of the next window starts the copy in phase 1, so the
  // epoch changes in the read cycle returned. Slots from the request to the change carry traffic
  // in the window, and so do the slots after it up to the one given.
  function void meet_plan(int traffic_after, output longint slot, output longint change);
    longint opens;
    opens  = model_tests.window_opens(now_slot() + 12);
    slot   = opens + 5;
    change = env.base + 4 * slot + env.num_rows + 3;
    for (longint s = slot - 1; s <= slot_of(change) + traffic_after; s++) env.intrude[s] = 1;
    env.check(env.window_open(slot_of(change)), "the epoch change falls outside the window");
  endfunction

  // the access completes in the cycle of the epoch change, the reads are set up in the odd cycles
  // after it
  task meet(bit write, bit [11:0] addr, bit [31:0] data, longint slot, longint change,
            bit [11:0] reads[$], output nb_apb_txn txn, output nb_apb_txn answers[$]);
    env.write(RegIntCause, 32'h3);
    model_tests.commit_on_read(slot);
    env.check(env.commit.last_row + 1 == change, $sformatf(
              "the copy ends in cycle %0d, the epoch change was planned for %0d",
              env.commit.last_row + 1,
              change
              ));
    model_tests.access_at(write, addr, data, change, txn);
    answers.delete();
    foreach (reads[i]) begin
      nb_apb_txn read = new();
      read.addr = reads[i];
      env.apb.push(read);
      answers.push_back(read);
    end
    wait (answers[answers.size()-1].done);
    foreach (answers[i])
      env.check(answers[i].start_cycle == change + 1 + 2 * i, $sformatf(
                "read of 0x%03h set up in cycle %0d, planned %0d",
                answers[i].addr,
                answers[i].start_cycle,
                change + 1 + 2 * i
                ));
  endtask

  // STATUS as the testbench has it in the setup cycle, with bits forced by a rule of their own
  function void status_check(nb_apb_txn read, bit [31:0] forced, string what);
    bit [31:0] expected;
    if (!env.status_at(read.start_cycle, expected)) begin
      env.fail($sformatf("%s: no STATUS kept for cycle %0d", what, read.start_cycle));
      return;
    end
    expected |= forced;
    env.check(read.addr == RegStatus && (read.rdata & 32'hFF1F) == (expected & 32'hFF1F), $sformatf(
              "%s: STATUS 0x%08h set up in cycle %0d, expected 0x%08h",
              what,
              read.rdata,
              read.start_cycle,
              expected & 32'hFF1F
              ));
  endfunction

  function void epoch_check(nb_apb_txn read, string what);
    bit [31:0] expected;
    void'(env.status_at(read.start_cycle, expected));
    env.check(read.addr == RegEpoch && read.rdata == 32'(expected[15:8]), $sformatf(
              "%s: EPOCH %0d set up in cycle %0d, expected %0d",
              what,
              read.rdata,
              read.start_cycle,
              expected[15:8]
              ));
  endfunction

  // COMMIT_DONE set by the change and not cleared since, and no abort
  function void done_check(nb_apb_txn read, string what);
    env.check(read.addr == RegIntCause && read.rdata[1:0] == 2'b01, $sformatf(
              "%s: INT_CAUSE 0x%02h after the epoch change, commit bits expected 01",
              what,
              read.rdata[7:0]
              ));
  endfunction

  // the flags and the count are compared by the spy model, the committed bit and the count here
  function void spy_check(nb_apb_txn read, bit committed, int entries, string what);
    env.check(
        read.addr == RegSpyStatus && read.rdata[4] == committed &&
        int'(read.rdata[25:16]) == entries,
        $sformatf(
        "%s: SPY_STATUS 0x%08h, expected committed %0d and %0d entries",
        what,
        read.rdata,
        committed,
        entries
        ));
  endfunction

  task clear_causes();
    env.write(RegIntCause, 32'h3);
  endtask

  // Each access completes in the read cycle in which EPOCH increments, with an event read in it:
  // CTRL with ENABLE alone, COMMIT, RESYNC and an ENABLE clear, a MODEL_DATA write and read, and
  // SPY_CTRL ARM, STOP, READ and PLAY. Registers are read from the next cycle on.
  task epoch_meet();
    nb_apb_txn        txn;
    nb_apb_txn        reads         [$];
    longint           slot;
    longint           change;
    longint           restart;
    longint           play_from;
    int               epoch;
    int               entries;
    int               value;
    int               replay_length;
    bit        [31:0] bias_word;
    bit        [31:0] address;
    reset_block(0);
    timing(OrbitSlots, WindowStart, WindowLen, 0, LinkEnAll);
    env.load_sine();
    decision_setup(1);
    env.write(RegIntEnable, 32'hFF);
    env.load_model(case_model(TbBuild == BuildTower ? "ens_twr_2.hex" : "ens_rand_3.hex"));
    env.lead = '{2, 0, 1, 3};
    env.send_links = LinkEnAll;
    env.first_slot = 4;
    env.last_slot = 20 * OrbitSlots;
    env.board.keep = 1;
    env.start_run(0, 0);

    // CTRL with ENABLE alone at the first change: the event keeps the model cause
    meet_plan(3, slot, change);
    meet(1, RegCtrl, CtrlEnable, slot, change, '{RegStatus, RegEpoch, RegIntCause}, txn, reads);
    model_tests.meeting(change, "CTRL.ENABLE");
    env.check(!txn.err && env.enabled, "CTRL.ENABLE at the epoch change refused or disabled");
    status_check(reads[0], 0, "CTRL.ENABLE");
    epoch_check(reads[1], "CTRL.ENABLE");
    done_check(reads[2], "CTRL.ENABLE");

    // CTRL.COMMIT: a new commit is pending from the next cycle and waits for the in-flight rule
    env.load_model(model_tests.variant(8));
    meet_plan(3, slot, change);
    meet(1, RegCtrl, CtrlEnable | CtrlCommit, slot, change, '{RegStatus, RegEpoch, RegIntCause},
         txn, reads);
    model_tests.meeting(change, "CTRL.COMMIT");
    env.check(env.commit.pending && env.commit.pending_from == change + 1,
              "CTRL.COMMIT at the epoch change did not make a commit pending");
    status_check(reads[0], 0, "CTRL.COMMIT");
    env.check(reads[0].rdata[1] == 1'b1, "STATUS shows no commit pending after CTRL.COMMIT");
    epoch_check(reads[1], "CTRL.COMMIT");
    done_check(reads[2], "CTRL.COMMIT");
    model_tests.wait_commits(env.commit.dones + 1);
    env.check(env.commit.copy_start == change + LatencySpec - 2, $sformatf(
              "the second copy started in cycle %0d after the change in %0d",
              env.commit.copy_start,
              change
              ));

    // MODEL_DATA write: accepted into the shadow only
    env.load_model(model_tests.variant(8));
    env.write(RegModelAddr, RowBias << 4);
    bias_word = env.rng.word();
    meet_plan(3, slot, change);
    meet(1, RegModelData, bias_word, slot, change,
         '{RegStatus, RegEpoch, RegIntCause, RegModelAddr}, txn, reads);
    model_tests.meeting(change, "MODEL_DATA write");
    env.check(!txn.err, "MODEL_DATA write at the epoch change refused");
    status_check(reads[0], 0, "MODEL_DATA write");
    epoch_check(reads[1], "MODEL_DATA write");
    done_check(reads[2], "MODEL_DATA write");
    env.check(reads[3].rdata[12:0] == 13'(RowBias << 4 | 1), $sformatf(
              "MODEL_ADDR 0x%03h after the write", reads[3].rdata));
    env.write(RegModelAddr, RowBias << 4);
    env.read_check(RegModelData, bias_word, 32'hFFFF_FFFF, "MODEL_DATA written at the change");

    // MODEL_DATA read: its first access cycle wrote the last row, so it is refused
    env.load_model(model_tests.variant(8));
    env.write(RegModelAddr, RowBias << 4 | 2);
    meet_plan(3, slot, change);
    meet(0, RegModelData, 0, slot, change, '{RegStatus, RegEpoch, RegIntCause, RegModelAddr}, txn,
         reads);
    model_tests.meeting(change, "MODEL_DATA read");
    env.check(txn.err && txn.rdata == 0, $sformatf(
              "MODEL_DATA read ending at the change: 0x%08h error %0d", txn.rdata, txn.err));
    status_check(reads[0], 0, "MODEL_DATA read");
    epoch_check(reads[1], "MODEL_DATA read");
    done_check(reads[2], "MODEL_DATA read");
    env.check(reads[3].rdata[12:0] == 13'(RowBias << 4 | 2), $sformatf(
              "MODEL_ADDR 0x%03h after the refused read", reads[3].rdata));
    void'(nbm_reg_read(int'(RegModelData), value));
    env.read_check(RegModelData, value, 32'hFFFF_FFFF, "MODEL_DATA after the refused read");

    // CTRL.RESYNC: the restart is scheduled from the change and the upstream follows it
    env.load_model(model_tests.variant(8));
    meet_plan(3, slot, change);
    restart = (change + env.resync_delay - env.base + 3) / 4;
    env.upstream_restarts.push_back(restart);
    meet(1, RegCtrl, CtrlEnable | CtrlResync, slot, change,
         '{RegStatus, RegEpoch, RegIntCause, RegStatus}, txn, reads);
    model_tests.meeting(change, "CTRL.RESYNC");
    env.check(
        !txn.err && env.restart_slot == restart, $sformatf(
        "CTRL.RESYNC at the change scheduled slot %0d, expected %0d", env.restart_slot, restart));
    status_check(reads[0], 0, "CTRL.RESYNC");
    env.check(reads[0].rdata[4] == 1'b1, "STATUS shows no restart after CTRL.RESYNC");
    epoch_check(reads[1], "CTRL.RESYNC");
    done_check(reads[2], "CTRL.RESYNC");
    status_check(reads[3], 0, "CTRL.RESYNC, later");
    wait (env.cycle >= env.base + 4 * restart + 8);
    env.check(env.crossing_at(restart) == 0 && env.restart_slot < 0, $sformatf(
              "slot %0d has crossing %0d after the restart", restart, env.crossing_at(restart)));

    // SPY_CTRL.ARM: the event of the change is not captured and committed is cleared
    env.load_model(model_tests.variant(8));
    meet_plan(3, slot, change);
    meet(1, RegSpyCtrl, SpyArm, slot, change, '{RegSpyStatus, RegStatus, RegEpoch, RegIntCause},
         txn, reads);
    model_tests.meeting(change, "SPY_CTRL.ARM");
    env.check(!txn.err && env.spy_capturing, "SPY_CTRL.ARM at the change refused");
    spy_check(reads[0], 0, 0, "SPY_CTRL.ARM");
    status_check(reads[1], 0, "SPY_CTRL.ARM");
    epoch_check(reads[2], "SPY_CTRL.ARM");
    done_check(reads[3], "SPY_CTRL.ARM");
    wait (env.cycle >= change + 12);
    env.check(env.spy_ring.size() != 0 && env.spy_ring[0].slot == slot_of(change) + 1, $sformatf(
              "the first entry after the ARM is from slot %0d, the change was in slot %0d",
              env.spy_ring.size() != 0 ? env.spy_ring[0].slot : -1,
              slot_of(
                  change
              )
              ));

    // SPY_CTRL.STOP: the event of the change is the last one captured, with the old epoch
    env.load_model(model_tests.variant(8));
    meet_plan(3, slot, change);
    epoch = env.commit.dones;
    meet(1, RegSpyCtrl, SpyStop, slot, change, '{RegSpyStatus, RegStatus, RegEpoch, RegIntCause},
         txn, reads);
    model_tests.meeting(change, "SPY_CTRL.STOP");
    entries = env.spy_ring.size();
    env.check(!txn.err && !env.spy_capturing, "SPY_CTRL.STOP at the change refused");
    // the read set up in the cycle after the change does not count its event yet
    spy_check(reads[0], 1, entries - 1, "SPY_CTRL.STOP");
    status_check(reads[1], 0, "SPY_CTRL.STOP");
    epoch_check(reads[2], "SPY_CTRL.STOP");
    done_check(reads[3], "SPY_CTRL.STOP");
    spy_stopped_wait(400, "capture stopped at the change");
    spy_status_check(4'h2, "SPY_STATUS after the stop at the change");
    env.check(entries != 0 && env.spy_ring[entries-1].slot == slot_of(change
              ) && env.spy_ring[entries-1].epoch == 8'(epoch), $sformatf(
              "%0d entries, the last from slot %0d with epoch %0d, the change in slot %0d",
              entries,
              entries != 0 ? env.spy_ring[entries-1].slot : -1,
              entries != 0 ? env.spy_ring[entries-1].epoch : 0,
              slot_of(
                  change
              )
              ));

    // SPY_CTRL.READ: the readout starts, and the entries are those captured
    env.load_model(model_tests.variant(8));
    env.write(RegSpyStart, 0);
    env.write(RegSpyLen, entries < 24 ? entries : 24);
    meet_plan(3, slot, change);
    meet(1, RegSpyCtrl, SpyRead, slot, change, '{RegSpyStatus, RegStatus, RegEpoch, RegIntCause},
         txn, reads);
    model_tests.meeting(change, "SPY_CTRL.READ");
    env.check(!txn.err && env.spy_reading, "SPY_CTRL.READ at the change refused");
    spy_check(reads[0], 1, entries, "SPY_CTRL.READ");
    status_check(reads[1], 0, "SPY_CTRL.READ");
    epoch_check(reads[2], "SPY_CTRL.READ");
    done_check(reads[3], "SPY_CTRL.READ");
    while (env.spy_beats.size() != 0 && env.cycle < change + 40 * SpyBeats * 24) env.wait_cycles(1);
    env.check(env.spy_beats.size() == 0, $sformatf("%0d readout beats missing", env.spy_beats.size()
              ));
    poll(RegSpyStatus, 2, 0, 100, "readout end");

    // SPY_CTRL.PLAY: the event of the change is live, and the replay waits for the window end
    env.load_model(model_tests.variant(8));
    replay_length = entries < 20 ? entries : 20;
    env.write(RegSpyLen, replay_length);
    meet_plan(0, slot, change);
    epoch = env.commit.dones;
    meet(1, RegSpyCtrl, SpyPlay, slot, change, '{RegSpyStatus, RegStatus, RegEpoch, RegIntCause},
         txn, reads);
    env.check(!txn.err && env.play_active && env.play_first_slot == slot_of(change) + 2,
              "SPY_CTRL.PLAY at the change refused or misplaced");
    spy_check(reads[0], 1, entries, "SPY_CTRL.PLAY");
    status_check(reads[1], 0, "SPY_CTRL.PLAY");
    epoch_check(reads[2], "SPY_CTRL.PLAY");
    done_check(reads[3], "SPY_CTRL.PLAY");
    play_from = slot_of(change) + 2;
    while (env.window_open(play_from)) play_from++;
    while (env.play_active) env.wait_cycles(1);
    poll(RegSpyStatus, 3, 0, 100, "playback end");
    env.wait_cycles(LatencySpec + 8);
    env.check(env.board.kept.exists(slot_of(change)) && env.board.kept[slot_of(change
              )].epoch == 8'(epoch) && env.board.kept[slot_of(change
              )].playback === 1'b0 && env.board.kept.exists(play_from
              ) && env.board.kept[play_from].playback === 1'b1 &&
                  env.board.kept[play_from].epoch == 8'(epoch + 1),
              $sformatf(
              "PLAY at the change in slot %0d: the live event or the first replay in slot %0d is wrong",
              slot_of(
                  change
              ),
              play_from
              ));
    for (longint s = slot_of(change) + 1; s < play_from; s++)
      env.check(!env.board.kept.exists(s), $sformatf("decision for the window slot %0d", s));

    // CTRL.ENABLE cleared: the event of the change is the last one, and the model keeps
    // STATUS.running at 1 in the setup cycle after the write
    env.load_model(model_tests.variant(8));
    meet_plan(0, slot, change);
    env.last_slot = slot_of(change);
    epoch = env.commit.dones;
    meet(1, RegCtrl, 0, slot, change, '{RegStatus, RegEpoch, RegIntCause, RegEventCount}, txn,
         reads);
    env.check(!txn.err && !env.enabled, "CTRL.ENABLE clear at the change refused");
    status_check(reads[0], 0, "CTRL.ENABLE cleared");
    env.check(reads[0].rdata[0] == 1'b1, "STATUS.running reads 0 in the cycle after the disable");
    epoch_check(reads[1], "CTRL.ENABLE cleared");
    done_check(reads[2], "CTRL.ENABLE cleared");
    env.check(reads[3].rdata == 32'(env.events_read), $sformatf(
              "EVENT_COUNT %0d after the disable, expected %0d", reads[3].rdata, env.events_read));
    env.check_status();
    env.drain();
    env.check(env.board.kept.exists(slot_of(change)) && env.board.kept[slot_of(change
              )].epoch == 8'(epoch) && !env.board.kept.exists(slot_of(change) + 1), $sformatf(
              "CTRL.ENABLE clear at the change in slot %0d: decisions around it are wrong",
              slot_of(
                  change
              )
              ));

    print_summary();
    model_tests.check_meetings();
    env.check(
        model_tests.meeting_cycles.size() == 8, $sformatf(
        "%0d accesses met an epoch change with the meeting check", model_tests.meeting_cycles.size()
        ));
    env.check(env.board.replayed == replay_length, $sformatf(
              "%0d replayed decisions, expected %0d", env.board.replayed, replay_length));
    env.check(env.commit.dones == 11 && env.commit.aborts == 0, $sformatf(
              "%0d commits and %0d aborts", env.commit.dones, env.commit.aborts));
    check_latency();
    counters_check();
    env.check_status();
  endtask

  // write the rows of a model, leaving out the words marked
  task load_partial(nb_ensemble model, bit [15:0] skip[int]);
    foreach (model.rows[i]) begin
      int row;
      row = model.rows[i];
      for (int w = 0; w < 16; w++) begin
        if (skip.exists(row) && skip[row][w]) continue;
        env.post(RegModelAddr, 32'(row << 4 | w));
        env.post(RegModelData, model.data[i][32*w+:32]);
      end
    end
    env.wait_apb_idle();
  endtask

  // A model with words never written since reset is committed on purpose. Every event keeps its
  // cycle, crossing, epoch, error and playback bits, and errored events their default decision,
  // while the word, accept and scores of the others are not compared. Filling the shadow and
  // committing again gives a defined bank, and a new run clears the prescale counters.
  task partial_model();
    nb_ensemble        model;
    bit         [15:0] skip               [int];
    bit         [31:0] never_written;
    longint            fault_slots        [$];
    int                expected_unwritten;
    int                unknown_before;
    int                decisions_before;
    int                entries;
    reset_block(0);
    timing(OrbitSlots, WindowStart, WindowLen, 0, LinkEnAll);
    env.load_sine();
    decision_setup(1);
    env.write(RegIntEnable, 32'hFF);
    model = case_model(TbBuild == BuildTower ? "ens_twr_1.hex" : "ens_rand_4.hex");

    // two whole tree rows, words of a third, one bias word and one cut word
    skip[2] = 16'hFFFF;
    skip[3] = 16'hFFFF;
    skip[2*(int'(env.num_trees)-1)] = 16'h8421;
    skip[RowBias] = 16'h0001;
    skip[RowCutBase+1] = 16'h0100;
    expected_unwritten = 0;
    foreach (skip[row]) expected_unwritten += $countones(skip[row]);
    load_partial(model, skip);
    env.check(
        env.unwritten_words() == expected_unwritten, $sformatf(
        "%0d words unwritten, the test left out %0d", env.unwritten_words(), expected_unwritten));

    // a read of a word never written is answered, with whatever the SRAM holds
    env.write(RegModelAddr, RowBias << 4);
    env.read(RegModelData, never_written);
    $display("MODEL_DATA of bias word 0, never written: 0x%08h", never_written);

    // the testbench fails this commit unless the test asks for it
    env.commit_unwritten_ok = !$test$plusargs("unflagged_commit");
    env.lead = '{1, 0, 2, 3};
    env.send_links = LinkEnAll;
    env.first_slot = 4;
    env.last_slot = 2 * OrbitSlots + WindowStart + WindowLen + 20;
    fault_slots = '{
        WindowStart + WindowLen + 10,
        WindowStart + WindowLen + 25,
        WindowStart + WindowLen + 40,
        OrbitSlots + 30
    };
    fault_at(fault_slots[0], 0, FaultAbsent);
    fault_at(fault_slots[1], 1, FaultMisalign);
    fault_at(fault_slots[2], 2, FaultSkipBeat);
    fault_at(fault_slots[3], 3, FaultBeatId);
    env.board.keep = 1;
    env.start_run(0, 1);
    model_tests.wait_commits(1);
    env.commit_unwritten_ok = 0;
    env.check(env.bank_unknown, "the testbench keeps the partly written bank as defined");
    env.check_status();

    // capture and replay under the partly written model
    command_at(RegSpyCtrl, SpyArm, WindowStart + WindowLen + 5, 1);
    command_at(RegSpyCtrl, SpyStop, WindowStart + WindowLen + 45, 2);
    spy_stopped_wait(400, "capture under the partly written model");
    entries = env.spy_ring.size();
    env.check(entries == 40, $sformatf("%0d entries captured, expected 40", entries));
    env.write(RegSpyStart, 0);
    env.write(RegSpyLen, 24);
    command_at(RegSpyCtrl, SpyPlay, WindowStart + WindowLen + 60, 0);
    env.check(env.play_active, "PLAY under the partly written model refused");
    while (env.play_active) env.wait_cycles(1);
    poll(RegSpyStatus, 3, 0, 100, "playback end");

    // fill the shadow and commit it in the next window
    foreach (model.rows[i]) begin
      int row;
      row = model.rows[i];
      if (!skip.exists(row)) continue;
      for (int w = 0; w < 16; w++) begin
        if (!skip[row][w]) continue;
        env.post(RegModelAddr, 32'(row << 4 | w));
        env.post(RegModelData, model.data[i][32*w+:32]);
      end
    end
    env.wait_apb_idle();
    env.check(env.unwritten_words() == 0, "words still unwritten after the fill");
    env.write(RegCtrl, CtrlEnable | CtrlCommit);
    model_tests.wait_commits(2);
    env.check(!env.bank_unknown, "the filled bank is kept as undefined");
    env.stop_run();
    env.drain();
    env.check_status();
    foreach (fault_slots[i])
      env.check(env.errored_slots.exists(fault_slots[i]) && env.board.kept.exists(fault_slots[i]
                ) && env.board.kept[fault_slots[i]].error === 1'b1, $sformatf(
                "the fault in slot %0d gave no errored decision", fault_slots[i]));

    // a new run clears the prescale counters, so every word is compared again
    unknown_before = env.board.unknown_words;
    decisions_before = env.board.decisions;
    env.first_slot = 4;
    env.last_slot = WindowStart - 10;
    env.start_run(1, 0);
    env.check(env.counter_unknown == 0, "the enable left prescale counters unknown");
    env.stop_run();
    env.drain();

    print_summary();
    $display("decisions with the word and scores not compared: %0d, replayed %0d",
             env.board.unknown_words, env.board.replayed);
    env.check(unknown_before != 0 && env.board.unknown_words == unknown_before, $sformatf(
              "%0d words not compared before the new run and %0d after it",
              unknown_before,
              env.board.unknown_words
              ));
    env.check(env.board.decisions > decisions_before + 100, $sformatf(
              "%0d decisions in the new run", env.board.decisions - decisions_before));
    env.check(env.board.replayed == 24, $sformatf(
              "%0d replayed decisions, expected 24", env.board.replayed));
    env.check(env.commit.dones == 2 && env.commit.aborts == 0, $sformatf(
              "%0d commits and %0d aborts", env.commit.dones, env.commit.aborts));
    check_latency();
    counters_check();
    env.check_status();
  endtask
endclass
