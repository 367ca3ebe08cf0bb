task automatic check_ring(int count, int first);
  expect_read(AddrStatus, 2 | (count << 16));
  expect_read(AddrFirst, first);
endtask

task automatic test_capture_short();
  start_run();
  error_percent = 10;
  expect_read(AddrCtrl, CtrlStopOnError);
  capture(300);
  check_ring(300, 0);

  // whole ring at full rate, one beat every cycle
  read_range(0, 300, 100);
  check_eq("beats", beats_seen, 300 * BeatsPerEntry);
  check_eq("bubbles at full rate", bubbles, 0);

  // a range with random backpressure
  read_range(37, 100, 40);
  check_eq("beats", beats_seen, 400 * BeatsPerEntry);
  check_eq("done pulses", dones_seen, 2);
  check_eq("stopped pulses", stops_seen, 1);
endtask

task automatic test_capture_wrap();
  start_run();
  error_percent = 10;
  capture(700);
  check_ring(Entries, 700 % Entries);
  read_range(0, Entries, 60);
  check_eq("beats", beats_seen, Entries * BeatsPerEntry);
  check_eq("done pulses", dones_seen, 1);
endtask

task automatic test_readout_wrap();
  start_run();
  capture(600);
  check_ring(Entries, 600 % Entries);
  // across the end of the ring storage
  read_range(400, 60, 70);
  // past the newest entry, back to the oldest
  read_range(500, 30, 70);
  // the whole ring from the middle
  read_range(256, Entries, 90);
  check_eq("beats", beats_seen, (60 + 30 + Entries) * BeatsPerEntry);
  check_eq("done pulses", dones_seen, 3);
endtask

task automatic test_stop_error();
  start_run();
  // the 50th event is the first errored one, later events are errored too
  capture_until_error();
  check_ring(50, 0);
  check_eq("last entry errored", mdl.ring[49].cause != 0, 1);
  read_range(45, 5, 50);
  // a second capture with the stop disabled keeps errored events
  error_percent = 30;
  error_at = -1;
  capture(80, 0);
  check_ring(80, 0);
  read_range(0, 80, 80);
  check_eq("stopped pulses", stops_seen, 2);
endtask

task automatic capture_until_error();
  access (1'b1, AddrCtrl, CtrlArm | CtrlStopOnError);
  error_at = live_events + 49;
  while (mdl.state == ModelRun) step();
  error_percent = 50;
  run(2);
  // decisions in flight: the readout is refused and the ring is not stopped yet
  expect_read(AddrStatus, 50 << 16);
  expect_refused(AddrCtrl, CtrlRead);
  wait_stopped();
  run_events(10);
  check_ring(50, 0);
endtask

task automatic test_stop_command();
  start_run();
  access (1'b1, AddrCtrl, CtrlArm);
  run_events(37);
  // stop in the read cycle of the 38th event, which is still captured, with decisions in flight
  run(2);
  access (1'b1, AddrCtrl, CtrlStop);
  check_eq("stop in a read cycle", slot_start, 1);
  check_eq("decisions in flight", mdl.last_decision, cur + DecisionDelay);
  run(2);
  expect_read(AddrStatus, 38 << 16);
  expect_refused(AddrCtrl, CtrlPlay);
  wait_stopped();
  run_events(5);
  check_ring(38, 0);
  read_range(0, 38, 50);
  // a stop with nothing in flight
  access (1'b1, AddrCtrl, CtrlArm);
  live_traffic = 1'b0;
  run(40);
  access (1'b1, AddrCtrl, CtrlStop);
  wait_stopped();
  check_ring(0, 0);

  // an arm in a read cycle, then a stop in the next read cycle: one entry, its decision in flight
  live_traffic = 1'b1;
  while ((cur + 2 - slot_base) % SlotCycles != 0) step();
  access (1'b1, AddrCtrl, CtrlArm);
  run(2);
  access (1'b1, AddrCtrl, CtrlStop);
  wait_stopped();
  check_ring(1, 0);
  read_range(0, 1, 100);
  check_eq("stopped pulses", stops_seen, 3);
endtask

task automatic test_playback();
  start_run();
  quiet_start = 40;
  quiet_len = 10;
  error_percent = 15;
  capture(120);
  check_ring(120, 0);
  access (1'b1, AddrStart, 10);
  access (1'b1, AddrLen, 70);
  access (1'b1, AddrCtrl, CtrlPlay);
  check_eq("play accepted", acc_err, 0);
  expect_read(AddrStatus, 2 | 8 | (120 << 16));
  wait_playback();
  check_eq("entries replayed", pb_entries, 70);
  check_eq("window slots skipped", pb_skipped, 10);
  check_eq("done pulses", dones_seen, 1);
  check_ring(120, 0);

  // a replay of a wrapped ring, then a new capture while replayed decisions are in flight
  capture(600);
  access (1'b1, AddrStart, 500);
  access (1'b1, AddrLen, 20);
  access (1'b1, AddrCtrl, CtrlPlay);
  while (mdl.playing) step();
  access (1'b1, AddrCtrl, CtrlArm);
  run_events(6);
  access (1'b1, AddrCtrl, CtrlStop);
  wait_playback();
  wait_stopped();
  check_ring(6, 0);
  check_eq("entries replayed", pb_entries, 20);
  read_range(0, 6, 100);
  check_eq("done pulses", dones_seen, 3);
endtask

task automatic test_refusals();
  start_run();
  // nothing captured yet
  expect_refused(AddrCtrl, CtrlRead);
  expect_refused(AddrCtrl, CtrlPlay);
  expect_refused(AddrLen, 0);
  expect_refused(AddrLen, 513);
  expect_read(AddrLen, 0);
  access (1'b1, AddrLen, 512);
  check_eq("len 512 accepted", acc_err, 0);
  expect_read(AddrLen, 512);
  // unmapped and read-only addresses
  expect_refused('hA14, 0);
  expect_refused('hBFC, 0);
  expect_refused('hA02, 0);
  access (1'b0, 'hA20);
  check_eq("unmapped read refused", acc_err, 1);
  access (1'b1, AddrStatus, -1);
  check_eq("status write ignored", acc_err, 0);
  access (1'b1, AddrFirst, -1);
  check_eq("first write ignored", acc_err, 0);
  expect_read(AddrStatus, 0);
  expect_read(AddrFirst, 0);

  // while capturing
  access (1'b1, AddrCtrl, CtrlArm);
  run_events(20);
  expect_refused(AddrCtrl, CtrlRead);
  expect_refused(AddrCtrl, CtrlPlay);
  expect_refused(AddrCtrl, CtrlArm | CtrlStop);
  expect_read(AddrStatus, 1 | (mdl.count << 16));
  // arm again restarts with an empty ring
  access (1'b1, AddrCtrl, CtrlArm);
  check_eq("rearm accepted", acc_err, 0);
  run_events(30);
  access (1'b1, AddrCtrl, CtrlStop);
  wait_stopped();
  check_ring(30, 0);

  // while reading
  access (1'b1, AddrStart, 0);
  access (1'b1, AddrLen, 30);
  tready_percent = 20;
  access (1'b1, AddrCtrl, CtrlRead);
  run(10);
  expect_refused(AddrCtrl, CtrlArm);
  expect_refused(AddrCtrl, CtrlRead);
  expect_refused(AddrCtrl, CtrlPlay);
  expect_refused(AddrCtrl, CtrlRead | CtrlPlay);
  expect_read(AddrStatus, 2 | 4 | (30 << 16));
  access (1'b1, AddrCtrl, CtrlStop);
  check_eq("stop while reading accepted", acc_err, 0);
  wait_readout();
  tready_percent = 100;

  // while playing, and play without a run
  access (1'b1, AddrCtrl, CtrlPlay);
  run(12);
  expect_refused(AddrCtrl, CtrlArm);
  expect_refused(AddrCtrl, CtrlRead);
  expect_refused(AddrCtrl, CtrlPlay);
  wait_playback();
  run_plan = 1'b0;
  run(2);
  expect_refused(AddrCtrl, CtrlPlay);
  access (1'b1, AddrCtrl, CtrlRead);
  check_eq("read without a run accepted", acc_err, 0);
  wait_readout();
  check_eq("done pulses", dones_seen, 3);
endtask

// release just after a clock edge, so that the next cycle is the first one out of reset
task automatic release_reset();
  @(posedge clk);
  #1;
  rst_n = 1'b1;
endtask

task automatic test_reset_readout();
  start_run();
  error_percent = 20;
  capture(50);
  access (1'b1, AddrStart, 0);
  access (1'b1, AddrLen, 50);
  tready_percent = 50;
  access (1'b1, AddrCtrl, CtrlRead);
  while (beats_seen < 200) step();
  check_eq("reading before reset", mdl.reading, 1);

  // reset in mid-readout, the pipeline of the bench is reset too
  rst_n = 1'b0;
  run(3);
  mdl.reset();
  at_valid.delete();
  at_decision.delete();
  expect_beats.delete();
  expect_last.delete();
  prev_wait  = 1'b0;
  done_until = -1;
  release_reset();

  // an access in the first cycle after reset
  access (1'b0, AddrStatus);
  check_eq("status after reset", acc_rdata, 0);
  expect_read(AddrCtrl, CtrlStopOnError);
  expect_read(AddrLen, 0);
  run(2);
  check_eq("no beat after reset", tvalid, 0);

  // an arm in the first cycle after a second reset, then a full capture and readout
  rst_n = 1'b0;
  run(2);
  mdl.reset();
  release_reset();
  access (1'b1, AddrCtrl, CtrlArm);
  check_eq("arm after reset accepted", acc_err, 0);
  run_events(25);
  access (1'b1, AddrCtrl, CtrlStop);
  wait_stopped();
  check_ring(25, 0);
  read_range(0, 25, 70);
  check_eq("done pulses", dones_seen, 1);
endtask

// the committed bit of SPY_STATUS, with the whole word checked against the model on every read
task automatic expect_committed(bit value, string what);
  access (1'b0, AddrStatus);
  check_eq($sformatf("committed %s", what), acc_rdata[4], value);
endtask

// a commit completion in the cycle of the next access
task automatic commit_with_access(bit write, int addr, int data = 0);
  commit_at[cur+2] = 1'b1;
  access (write, addr, data);
endtask

task automatic commit_now();
  commit_at[cur+1] = 1'b1;
  step();
endtask

task automatic test_committed();
  start_run();
  error_percent = 10;
  expect_committed(0, "after reset");

  // a commit before any capture
  commit_now();
  expect_committed(1, "after a commit while idle");

  // cleared by the arm, set by a commit during the capture
  access (1'b1, AddrCtrl, CtrlArm);
  expect_committed(0, "after the arm");
  run_events(20);
  expect_committed(0, "while capturing without a commit");
  commit_now();
  run_events(20);
  expect_committed(1, "after a commit during the capture");
  access (1'b1, AddrCtrl, CtrlStop);
  wait_stopped();
  expect_committed(1, "after the stop");
  read_range(0, 40, 100);

  // a status read in the cycle of the completion still shows the old value
  access (1'b1, AddrCtrl, CtrlArm);
  run_events(5);
  commit_with_access(1'b0, AddrStatus);
  check_eq("committed in the completion cycle", acc_rdata[4], 0);
  expect_committed(1, "in the cycle after the completion");

  // a commit after the capture stopped, then during a readout and during a playback
  access (1'b1, AddrCtrl, CtrlArm);
  run_events(30);
  access (1'b1, AddrCtrl, CtrlStop);
  wait_stopped();
  expect_committed(0, "after a capture without a commit");
  commit_now();
  expect_committed(1, "after a commit while stopped");
  access (1'b1, AddrCtrl, CtrlArm);
  run_events(30);
  access (1'b1, AddrCtrl, CtrlStop);
  wait_stopped();
  access (1'b1, AddrStart, 0);
  access (1'b1, AddrLen, 30);
  tready_percent = 30;
  access (1'b1, AddrCtrl, CtrlRead);
  run(20);
  expect_committed(0, "while reading");
  commit_now();
  expect_committed(1, "after a commit during the readout");
  wait_readout();
  tready_percent = 100;
  access (1'b1, AddrCtrl, CtrlArm);
  run_events(25);
  access (1'b1, AddrCtrl, CtrlStop);
  wait_stopped();
  access (1'b1, AddrLen, 25);
  access (1'b1, AddrCtrl, CtrlPlay);
  check_eq("play accepted", acc_err, 0);
  run(30);
  expect_committed(0, "while playing");
  commit_now();
  expect_committed(1, "after a commit during the playback");
  wait_playback();
  expect_committed(1, "after the playback");

  // back-to-back completions, then a reset clears the bit
  access (1'b1, AddrCtrl, CtrlArm);
  commit_now();
  commit_now();
  expect_committed(1, "after two commits");
  rst_n = 1'b0;
  run(3);
  mdl.reset();
  at_valid.delete();
  at_decision.delete();
  release_reset();
  access (1'b0, AddrStatus);
  check_eq("committed in the first cycle after reset", acc_rdata[4], 0);
  check_eq("status in the first cycle after reset", acc_rdata, 0);
  check_eq("done pulses", dones_seen, 3);
endtask

task automatic test_committed_arm();
  start_run();

  // arm and completion in one cycle: the arm wins
  commit_now();
  expect_committed(1, "before the arm");
  commit_with_access(1'b1, AddrCtrl, CtrlArm);
  check_eq("arm accepted", acc_err, 0);
  expect_committed(0, "after an arm in the completion cycle");
  run_events(10);
  expect_committed(0, "while capturing after that arm");

  // a rearm while capturing, in the completion cycle
  commit_now();
  expect_committed(1, "after a commit during the capture");
  commit_with_access(1'b1, AddrCtrl, CtrlArm);
  expect_committed(0, "after a rearm in the completion cycle");

  // completion in the cycle after the arm sets the bit
  access (1'b1, AddrCtrl, CtrlArm);
  commit_now();
  expect_committed(1, "after a completion in the cycle after the arm");

  // completion in the cycle before the arm is cleared by it
  commit_now();
  access (1'b1, AddrCtrl, CtrlArm);
  expect_committed(0, "after a completion in the cycle before the arm");

  // a refused arm in the completion cycle leaves the bit set
  run_events(20);
  access (1'b1, AddrCtrl, CtrlStop);
  wait_stopped();
  access (1'b1, AddrStart, 0);
  access (1'b1, AddrLen, 20);
  tready_percent = 20;
  access (1'b1, AddrCtrl, CtrlRead);
  run(10);
  commit_with_access(1'b1, AddrCtrl, CtrlArm);
  check_eq("arm refused while reading", acc_err, 1);
  expect_committed(1, "after a refused arm in the completion cycle");
  wait_readout();
  tready_percent = 100;

  // an arm together with another command is refused and clears nothing
  commit_with_access(1'b1, AddrCtrl, CtrlArm | CtrlStop);
  check_eq("arm with stop refused", acc_err, 1);
  expect_committed(1, "after a refused arm and stop");
  access (1'b1, AddrCtrl, CtrlArm);
  run_events(8);
  access (1'b1, AddrCtrl, CtrlStop);
  wait_stopped();
  check_ring(8, 0);
  expect_committed(0, "after an accepted arm");
  read_range(0, 8, 100);
  check_eq("done pulses", dones_seen, 2);
endtask

// READ and PLAY in the first cycle that shows the ring stopped, for the newest entries, whose
// decision words reach the ring last
task automatic test_command_at_stop();
  start_run();
  error_percent = 10;
  for (int k = 0; k < 2; k++) begin
    int command = (k == 0) ? CtrlRead : CtrlPlay;
    access (1'b1, AddrCtrl, CtrlArm);
    run_events(20 + k);
    // stop in a read cycle, so the newest decision is still in flight
    while ((cur + 2 - slot_base) % SlotCycles != 0) step();
    access (1'b1, AddrCtrl, CtrlStop);
    access (1'b1, AddrStart, mdl.count - 2 + k);
    access (1'b1, AddrLen, 2 - k);
    check_eq("stopped before the last decision", mdl.state, ModelDrain);
    access_when_accepted(1'b1, AddrCtrl, command);
    check_eq("command judged in the first stopped cycle", acc_cycle, stopped_cycle + 1);
    if (k == 0) wait_readout();
    else wait_playback();
  end
  check_eq("entries replayed", pb_entries, 1);
  check_eq("beats", beats_seen, 2 * BeatsPerEntry);
  check_eq("stopped pulses", stops_seen, 2);
  check_eq("done pulses", dones_seen, 2);
endtask

task automatic expect_range_refused(int start, int len, int command);
  access (1'b1, AddrStart, start);
  access (1'b1, AddrLen, len);
  expect_refused(AddrCtrl, command);
endtask

task automatic start_play(int start, int len);
  access (1'b1, AddrStart, start);
  access (1'b1, AddrLen, len);
  access (1'b1, AddrCtrl, CtrlPlay);
  check_eq("play accepted", acc_err, 0);
endtask

task automatic play_range(int start, int len);
  start_play(start, len);
  wait_playback();
  check_eq("entries replayed", pb_entries, len);
endtask

// ranges against the entries captured, which are where a range wraps
task automatic test_range_edges();
  start_run();
  error_percent = 10;

  // nothing captured
  access (1'b1, AddrCtrl, CtrlArm);
  live_traffic = 1'b0;
  run(20);
  access (1'b1, AddrCtrl, CtrlStop);
  wait_stopped();
  check_ring(0, 0);
  expect_range_refused(0, 1, CtrlRead);
  expect_range_refused(0, 1, CtrlPlay);
  live_traffic = 1'b1;

  // one entry
  capture(1);
  check_ring(1, 0);
  expect_range_refused(0, 30, CtrlRead);
  expect_range_refused(1, 1, CtrlRead);
  expect_range_refused(0, 2, CtrlPlay);
  read_range(0, 1, 100);
  play_range(0, 1);

  // a short capture after a full one, so the storage past the newest entry holds old entries
  capture(600);
  capture(30);
  check_ring(30, 0);
  read_range(0, 30, 80);
  read_range(1, 30, 80);
  read_range(20, 20, 100);
  read_range(29, 1, 100);
  expect_range_refused(30, 1, CtrlRead);
  expect_range_refused(0, 31, CtrlRead);
  expect_range_refused(29, 31, CtrlRead);
  expect_range_refused(30, 1, CtrlPlay);
  expect_range_refused(0, 31, CtrlPlay);
  play_range(25, 12);
  play_range(0, 30);

  // a capture that wrapped holds all 512 entries, from the oldest
  capture(700);
  check_ring(Entries, 700 % Entries);
  read_range(511, Entries, 90);
  read_range(300, 300, 100);
  play_range(500, 20);
  check_eq("beats", beats_seen, (1 + 30 + 30 + 20 + 1 + Entries + 300) * BeatsPerEntry);
  check_eq("done pulses", dones_seen, 11);
endtask

task automatic restart_run();
  run_plan   = 1'b1;
  slot_base  = cur + 2;
  slot_count = 0;
  crossing   = 0;
  run(4);
endtask

// a playback cut short by the end of the run or by SPY_CTRL.STOP
task automatic test_playback_cancel();
  int earlier;
  start_run();
  error_percent = 10;
  capture(60);

  // the run ends
  start_play(0, 50);
  while (pb_entries < 10) step();
  run_plan = 1'b0;
  wait_playback();
  check_eq("entries before the run ended", pb_entries, 10);
  check_eq("cancels", pb_cancels, 1);
  expect_read(AddrStatus, 2 | (60 << 16));
  expect_refused(AddrCtrl, CtrlPlay);
  read_range(0, 60, 100);
  restart_run();

  // a stop in the middle of a slot
  start_play(5, 40);
  while (pb_entries < 8) step();
  run(1);
  access (1'b1, AddrCtrl, CtrlStop);
  check_eq("stop accepted", acc_err, 0);
  wait_playback();
  check_eq("entries before the stop", pb_entries, 8);
  earlier = live_events;
  run(8);
  check_eq("live events after the stop", live_events - earlier, 2);

  // a stop in slot phase 3, with the next entry read and not yet handed over
  start_play(50, 30);
  while (pb_entries < 3) step();
  while ((cur + 3 - slot_base) % SlotCycles != 0) step();
  earlier = live_events;
  access (1'b1, AddrCtrl, CtrlStop);
  check_eq("stop in phase 3", (acc_cycle - slot_base) % SlotCycles, SlotCycles - 1);
  run(2);
  check_eq("live event in the next slot", live_events - earlier, 1);
  wait_playback();
  check_eq("entries before the phase 3 stop", pb_entries, 3);

  // a stop before the first entry, then an arm in the next cycle
  start_play(0, 60);
  access (1'b1, AddrCtrl, CtrlStop);
  access (1'b1, AddrCtrl, CtrlArm);
  check_eq("arm after the cancel accepted", acc_err, 0);
  check_eq("entries of the cancelled playback", pb_entries, 0);
  run_events(10);
  access (1'b1, AddrCtrl, CtrlStop);
  wait_stopped();
  check_ring(10, 0);

  // a stop in the cycle that hands over the last entry ends it once
  start_play(0, 3);
  while (pb_entries < 2) step();
  while (!((cur + 2 - slot_base) % SlotCycles == 0)) step();
  access (1'b1, AddrCtrl, CtrlStop);
  check_eq("stop with the last entry", pb_entries, 3);
  wait_playback();
  play_range(0, 10);
  check_eq("cancels", pb_cancels, 4);
  check_eq("done pulses", dones_seen, 7);
endtask

// command combinations, STOP_ON_ERROR on refusal and SPY_LEN values
task automatic test_register_rules();
  start_run();
  error_percent = 10;
  expect_read(AddrCtrl, CtrlStopOnError);
  for (int c = 0; c < 16; c++) begin
    int data;
    if ($countones(c) < 2) continue;
    data = ((c & 1) ? CtrlArm : 0) | ((c & 2) ? CtrlStop : 0) | ((c & 4) ? CtrlRead : 0)
        | ((c & 8) ? CtrlPlay : 0);
    expect_refused(AddrCtrl, data);
    expect_read(AddrCtrl, CtrlStopOnError);
  end
  expect_refused(AddrCtrl, CtrlRead);
  expect_read(AddrCtrl, CtrlStopOnError);
  access (1'b1, AddrCtrl, 0);
  check_eq("write without a command accepted", acc_err, 0);
  expect_read(AddrCtrl, 0);
  expect_refused(AddrCtrl, CtrlPlay | CtrlStopOnError);
  expect_read(AddrCtrl, 0);
  access (1'b1, AddrCtrl, CtrlStopOnError);
  expect_read(AddrCtrl, CtrlStopOnError);

  // SPY_LEN at its reset value refuses READ and PLAY
  error_percent = 0;
  capture(20, 1);
  check_ring(20, 0);
  expect_read(AddrLen, 0);
  expect_refused(AddrCtrl, CtrlRead);
  expect_refused(AddrCtrl, CtrlPlay);

  // the SPY_LEN check is made on bits 9:0
  expect_refused(AddrLen, 0);
  expect_refused(AddrLen, 513);
  expect_refused(AddrLen, 1023);
  expect_refused(AddrLen, 'h400);
  expect_read(AddrLen, 0);
  access (1'b1, AddrLen, 'hFC01);
  check_eq("len 0xFC01 accepted", acc_err, 0);
  expect_read(AddrLen, 1);
  access (1'b1, AddrLen, 20);
  expect_refused(AddrLen, 0);
  expect_read(AddrLen, 20);
  access (1'b1, AddrStart, 'h3FF);
  expect_read(AddrStart, 'h1FF);
  access (1'b1, AddrStart, 0);
  read_range(0, 20, 100);
  play_range(0, 20);

  // range writes during a readout and a playback change neither
  access (1'b1, AddrStart, 3);
  access (1'b1, AddrLen, 12);
  tready_percent = 20;
  access (1'b1, AddrCtrl, CtrlRead);
  check_eq("read accepted", acc_err, 0);
  run(20);
  access (1'b1, AddrStart, 7);
  access (1'b1, AddrLen, 1);
  wait_readout();
  tready_percent = 100;
  start_play(15, 10);
  run(10);
  access (1'b1, AddrStart, 0);
  access (1'b1, AddrLen, 2);
  wait_playback();
  check_eq("entries replayed", pb_entries, 10);
  check_eq("beats", beats_seen, (20 + 12) * BeatsPerEntry);
  check_eq("done pulses", dones_seen, 4);
endtask

// the cycle in which a capture stop completes, from the read of its last event and the stop
function automatic int stop_due(int stop_access);
  int due = stop_access + 2;
  if (mdl.last_decision >= 0 && mdl.capture_cycle + Latency > due)
    due = mdl.capture_cycle + Latency;
  return due;
endfunction

// the next access has its setup phase in the given cycle
task automatic wait_setup_at(int cycle);
  while (cur + 1 < cycle) step();
endtask

// the next access has its access cycle in the given cycle
task automatic wait_access_at(int cycle);
  while (cur + 2 < cycle) step();
endtask

// SPY_STATUS read in the last cycle of the drain and after stopped is set
task automatic expect_stopped_at(int due, string what);
  wait_setup_at(due - 1);
  check_eq({what, ": draining"}, mdl.state, ModelDrain);
  access (1'b0, AddrStatus);
  check_eq({what, ": read in the last drain cycle"}, acc_setup_cycle, due - 1);
  check_eq({what, ": capturing and stopped before"}, acc_rdata[1:0], 0);
  access (1'b0, AddrStatus);
  check_eq({what, ": stopped set"}, acc_rdata[1:0], 2);
  check_eq({what, ": stopped pulse"}, stopped_cycle, due);
endtask

task automatic wait_setup_in_read_cycle();
  while ((cur + 1 - slot_base) % SlotCycles != 0) step();
endtask

task automatic wait_access_in_read_cycle();
  while ((cur + 2 - slot_base) % SlotCycles != 0) step();
endtask

task automatic test_stop_timing();
  int due;
  int last_read;
  start_run();
  error_percent = 0;

  // a stop in a read cycle, whose event is the last one captured, and a second stop in the drain
  access (1'b1, AddrCtrl, CtrlArm);
  run_events(12);
  wait_access_in_read_cycle();
  access (1'b1, AddrCtrl, CtrlStop);
  check_eq("stop in a read cycle captures", mdl.capture_cycle, acc_cycle);
  due = acc_cycle + Latency;
  check_eq("rule for a stop in a read cycle", stop_due(acc_cycle), due);
  access (1'b1, AddrCtrl, CtrlStop);
  check_eq("second stop accepted", acc_err, 0);
  check_eq("second stop in the drain", mdl.state, ModelDrain);
  expect_stopped_at(due, "stop in a read cycle");
  check_ring(13, 0);

  // a stop in slot phase 2, with READ refused from the last drain cycle and accepted later
  access (1'b1, AddrStart, 14);
  access (1'b1, AddrLen, 1);
  access (1'b1, AddrCtrl, CtrlArm);
  run_events(14);
  wait_access_in_read_cycle();
  last_read = cur + 2;
  run(2);
  access (1'b1, AddrCtrl, CtrlStop);
  check_eq("stop in phase 2", (acc_cycle - slot_base) % SlotCycles, 2);
  due = last_read + Latency;
  check_eq("rule for a stop in phase 2", stop_due(acc_cycle), due);
  wait_setup_at(due - 1);
  expect_refused(AddrCtrl, CtrlRead);
  check_eq("read refused from the last drain cycle", acc_setup_cycle, due - 1);
  check_eq("refused read completes as stopped is set", acc_cycle, due);
  access (1'b1, AddrCtrl, CtrlRead);
  check_eq("read accepted after stopped is set", acc_err, 0);
  check_eq("stopped pulse after a phase 2 stop", stopped_cycle, due);
  wait_readout();

  // nothing in flight: two cycles after the stop
  access (1'b1, AddrCtrl, CtrlArm);
  live_traffic = 1'b0;
  run(Latency + 8);
  access (1'b1, AddrCtrl, CtrlStop);
  due = acc_cycle + 2;
  access (1'b1, AddrCtrl, CtrlStop);
  check_eq("stop as stopped is set accepted", acc_err, 0);
  access (1'b0, AddrStatus);
  check_eq("stopped set two cycles after the stop", acc_rdata[1:0], 2);
  check_eq("stopped pulse with nothing in flight", stopped_cycle, due);

  // a stop one cycle before the last decision leaves, so two cycles after the stop is later
  live_traffic = 1'b1;
  access (1'b1, AddrCtrl, CtrlArm);
  run_events(5);
  live_traffic = 1'b0;
  last_read = mdl.capture_cycle;
  wait_access_at(last_read + Latency - 1);
  access (1'b1, AddrCtrl, CtrlStop);
  due = acc_cycle + 2;
  check_eq("rule for a late stop", stop_due(acc_cycle), last_read + Latency + 1);
  expect_stopped_at(due, "late stop");
  check_ring(5, 0);
  read_range(0, 5, 100);

  // a stop on error, with PLAY refused from the last drain cycle and accepted later
  live_traffic = 1'b1;
  access (1'b1, AddrStart, 9);
  access (1'b1, AddrLen, 1);
  access (1'b1, AddrCtrl, CtrlArm | CtrlStopOnError);
  error_at = live_events + 9;
  while (mdl.state == ModelRun) step();
  error_percent = 50;
  due = mdl.capture_cycle + Latency;
  wait_setup_at(due - 1);
  expect_refused(AddrCtrl, CtrlPlay | CtrlStopOnError);
  check_eq("play refused from the last drain cycle", acc_setup_cycle, due - 1);
  access (1'b1, AddrCtrl, CtrlPlay | CtrlStopOnError);
  check_eq("play accepted after stopped is set", acc_err, 0);
  check_eq("stopped pulse after an errored event", stopped_cycle, due);
  wait_playback();
  check_eq("entries replayed", pb_entries, 1);

  // READ and PLAY whose setup phase is the cycle in which stopped is set
  for (int k = 0; k < 2; k++) begin
    error_percent = 0;
    access (1'b1, AddrStart, 0);
    access (1'b1, AddrLen, 2);
    access (1'b1, AddrCtrl, CtrlArm);
    run_events(6);
    wait_access_in_read_cycle();
    access (1'b1, AddrCtrl, CtrlStop);
    due = acc_cycle + Latency;
    wait_setup_at(due);
    access (1'b1, AddrCtrl, (k == 0) ? CtrlRead : CtrlPlay);
    check_eq("command judged as stopped is set", acc_setup_cycle, stopped_cycle);
    check_eq("command accepted as stopped is set", acc_err, 0);
    if (k == 0) wait_readout();
    else wait_playback();
  end
  check_eq("entries replayed at the end", pb_entries, 2);
  check_eq("stopped pulses", stops_seen, 7);
  check_eq("done pulses", dones_seen, 5);
endtask

// an ARM that completes between a capture stop and stopped abandons the stop
task automatic test_arm_in_drain();
  int due;
  int pulses;
  start_run();
  error_percent = 10;

  // ARM completing in the last drain cycle: no stopped pulse, no decision of the old capture stored
  access (1'b1, AddrCtrl, CtrlArm);
  run_events(40);
  wait_access_in_read_cycle();
  access (1'b1, AddrCtrl, CtrlStop);
  due = acc_cycle + Latency;
  wait_access_at(due - 1);
  access (1'b1, AddrCtrl, CtrlArm);
  check_eq("arm in the drain accepted", acc_err, 0);
  check_eq("arm in the last drain cycle", acc_cycle, due - 1);
  access (1'b0, AddrStatus);
  check_eq("capturing after the arm, ring empty", acc_rdata, 1);
  expect_read(AddrFirst, 0);
  run(2 * Latency);
  check_eq("no stopped pulse for the abandoned capture", stops_seen, 0);
  // a stored decision of the old capture would shift every decision of the new one
  run_events(3);
  access (1'b1, AddrCtrl, CtrlStop);
  wait_stopped();
  check_ring(mdl.count, 0);
  read_range(0, mdl.count, 100);
  check_eq("stopped pulse of the new capture", stops_seen, 1);

  // ARM right after a stop on error
  error_percent = 0;
  access (1'b1, AddrCtrl, CtrlArm | CtrlStopOnError);
  error_at = live_events + 20;
  while (mdl.state == ModelRun) step();
  access (1'b1, AddrCtrl, CtrlArm | CtrlStopOnError);
  check_eq("arm after an error stop accepted", acc_err, 0);
  run_events(30);
  check_eq("no stopped pulse after the error stop", stops_seen, 1);
  access (1'b1, AddrCtrl, CtrlStop);
  wait_stopped();
  check_ring(30, 0);
  read_range(0, 30, 80);

  // ARM completing in the cycle in which stopped is set: the stop completes first
  access (1'b1, AddrCtrl, CtrlArm);
  run_events(10);
  wait_access_in_read_cycle();
  access (1'b1, AddrCtrl, CtrlStop);
  due = acc_cycle + Latency;
  pulses = stops_seen;
  wait_access_at(due);
  access (1'b1, AddrCtrl, CtrlArm);
  check_eq("arm as stopped is set accepted", acc_err, 0);
  check_eq("arm in the cycle stopped is set", acc_cycle, due);
  check_eq("stopped pulse with the arm", stopped_cycle, due);
  check_eq("stopped pulses with the arm", stops_seen, pulses + 1);
  run_events(7);
  access (1'b1, AddrCtrl, CtrlStop);
  wait_stopped();
  check_ring(7, 0);
  read_range(0, 7, 100);
  check_eq("stopped pulses", stops_seen, 4);
endtask

// every ARM starts the ring at index 0
task automatic test_ring_restart();
  int armed;
  start_run();
  error_percent = 10;
  capture(700);
  check_ring(Entries, 188);

  // a rearm while a wrapped capture runs
  access (1'b1, AddrCtrl, CtrlArm);
  run_events(600);
  run(2);
  access (1'b0, AddrFirst);
  check_eq("oldest entry of the running capture", acc_rdata, 600 - Entries);
  access (1'b1, AddrCtrl, CtrlArm);
  armed = live_events;
  expect_read(AddrStatus, 1);
  expect_read(AddrFirst, 0);

  // 520 or so events from index 0 leave the oldest at index 8 or so
  run_events(520);
  access (1'b1, AddrCtrl, CtrlStop);
  armed = live_events - armed;
  wait_stopped();
  check_eq("events captured", armed >= 520, 1);
  check_ring(Entries, armed - Entries);
  read_range(0, 20, 100);
  read_range(500, 20, 100);

  // an arm after a stopped wrapped capture, then fewer events than the ring holds
  capture(100);
  check_ring(100, 0);
  read_range(90, 20, 100);
  check_eq("beats", beats_seen, 60 * BeatsPerEntry);
endtask

// reading and playing clear in the cycle after the last beat and the last hand-over
task automatic test_status_end();
  int total;
  start_run();
  error_percent = 10;
  capture(30);

  for (int k = 0; k < 2; k++) begin
    access (1'b1, AddrStart, 4);
    access (1'b1, AddrLen, 2);
    access (1'b1, AddrCtrl, CtrlRead);
    check_eq("read accepted", acc_err, 0);
    access (1'b0, AddrStatus);
    check_eq("reading in the cycle after the read", acc_rdata[2], 1);
    // hold the last beat back, then let it go in a known cycle
    total = beats_seen + 2 * BeatsPerEntry;
    while (beats_seen < total - 1) step();
    tready_force = 0;
    run(3);
    check_eq("last beat waiting", tvalid, 1);
    tready_force = 1;
    if (k == 0) begin
      expect_refused(AddrCtrl, CtrlArm);
      tready_force = -1;
      check_eq("last beat in the refused cycle", beats_seen, total);
      access (1'b0, AddrStatus);
      check_eq("reading cleared after the last beat", acc_rdata[2], 0);
    end else begin
      access (1'b0, AddrStatus);
      tready_force = -1;
      check_eq("last beat in the read cycle", beats_seen, total);
      check_eq("reading in the cycle of the last beat", acc_rdata[2], 1);
      access (1'b1, AddrCtrl, CtrlRead);
      check_eq("read accepted after the last beat", acc_err, 0);
    end
    wait_readout();
  end

  for (int k = 0; k < 2; k++) begin
    start_play(10, 3);
    access (1'b0, AddrStatus);
    check_eq("playing in the cycle after the play", acc_rdata[3], 1);
    while (pb_entries < 2) step();
    wait_setup_in_read_cycle();
    if (k == 0) begin
      expect_refused(AddrCtrl, CtrlArm);
      check_eq("last entry in the refused cycle", pb_entries, 3);
      access (1'b0, AddrStatus);
      check_eq("playing cleared after the last entry", acc_rdata[3], 0);
    end else begin
      access (1'b0, AddrStatus);
      check_eq("last entry in the read cycle", pb_entries, 3);
      check_eq("playing in the cycle of the last entry", acc_rdata[3], 1);
      access (1'b1, AddrCtrl, CtrlPlay);
      check_eq("play accepted after the last entry", acc_err, 0);
    end
    wait_playback();
  end
  check_eq("beats", beats_seen, 6 * BeatsPerEntry);
  check_eq("entries replayed in the last playback", pb_entries, 3);
  check_eq("done pulses", dones_seen, 6);
endtask

// a restart of the crossing numbering neither ends nor pauses a playback
task automatic test_playback_restart();
  int skipped;
  start_run();
  error_percent = 10;
  orbit_len = 200;
  quiet_start = 0;
  quiet_len = 3;
  capture(60);

  // a restart into the quiet window of the new numbering
  check_eq("old window behind", crossing > 10 && crossing < 100, 1);
  start_play(0, 50);
  while (pb_entries < 10) step();
  skipped = pb_skipped;
  restart_slot = slot_count + 2;
  while (slot_count <= restart_slot) step();
  check_eq("restart slot numbered 0", crossing, 0);
  check_eq("playing across the restart", playing, 1);
  while (pb_entries < 20) step();
  check_eq("slots skipped in the new window", pb_skipped - skipped, 3);

  // a restart without a window
  quiet_len = 0;
  restart_slot = slot_count + 1;
  wait_playback();
  check_eq("entries replayed", pb_entries, 50);
  check_eq("slots skipped", pb_skipped - skipped, 3);
  check_eq("done pulses", dones_seen, 1);
  check_eq("cancels", pb_cancels, 0);
endtask

// a refused command held in setup for one to five cycles is refused after every one of them
task automatic held_refused(int command, string what);
  for (int n = 1; n <= 5; n++) begin
    access_held(1'b1, AddrCtrl, command, n);
    check_eq($sformatf("%s, setup of %0d cycles: refusals", what, n), held_refusals, n);
  end
endtask

// a command held in setup for four cycles, the last of them the given one
task automatic held_at(int command, int last_setup, bit accepted, string what);
  check_eq({what, ": planned in time"}, cur + 1 <= last_setup - 3, 1);
  wait_setup_at(last_setup - 3);
  access_held(1'b1, AddrCtrl, command, 4);
  check_eq({what, ": last setup cycle"}, acc_setup_cycle, last_setup);
  check_eq({what, ": accepted"}, acc_err, !accepted);
  check_eq({what, ": refusals"}, held_refusals, accepted ? 3 : 4);
endtask

// the last beat of a two-entry readout held back and let go in a planned cycle, which is returned
task automatic readout_held_end(output int last_beat);
  int total;
  access (1'b1, AddrStart, 0);
  access (1'b1, AddrLen, 2);
  access (1'b1, AddrCtrl, CtrlRead);
  check_eq("read accepted", acc_err, 0);
  total = beats_seen + 2 * BeatsPerEntry;
  while (beats_seen < total - 1) step();
  tready_force = 0;
  run(2);
  check_eq("last beat waiting", tvalid && mdl.reading, 1);
  last_beat = cur + 8;
  tready_release = last_beat;
endtask

// hand-over cycle of the last entry of a three-entry playback
task automatic playback_end_cycle(output int last_entry);
  start_play(0, 3);
  while (pb_entries < 2) step();
  last_entry = cur + SlotCycles;
endtask

task automatic readout_end_checked(int last_beat, string what);
  check_eq({what, ": last beat cycle"}, mdl.reading_end, last_beat);
  wait_readout();
  tready_force   = -1;
  tready_release = -1;
endtask

task automatic test_held_setup();
  int due;
  int last;
  start_run();
  error_percent = 0;

  // nothing captured, then capturing
  held_refused(CtrlRead, "READ with nothing captured");
  held_refused(CtrlPlay, "PLAY with nothing captured");
  held_refused(CtrlArm | CtrlStop, "ARM and STOP together");
  access (1'b1, AddrCtrl, CtrlArm);
  run_events(2);
  held_refused(CtrlRead, "READ while capturing");
  held_refused(CtrlPlay, "PLAY while capturing");
  held_refused(CtrlStop | CtrlRead, "STOP and READ together");
  run_events(70);
  access (1'b1, AddrCtrl, CtrlStop);
  wait_stopped();

  // reading, with the stream held
  access (1'b1, AddrStart, 0);
  access (1'b1, AddrLen, 4);
  tready_force = 0;
  access (1'b1, AddrCtrl, CtrlRead);
  held_refused(CtrlArm, "ARM while reading");
  held_refused(CtrlRead, "READ while reading");
  held_refused(CtrlPlay, "PLAY while reading");
  tready_force = -1;
  wait_readout();

  // playing
  start_play(0, 60);
  held_refused(CtrlArm, "ARM while playing");
  held_refused(CtrlRead, "READ while playing");
  held_refused(CtrlPlay, "PLAY while playing");
  access (1'b1, AddrCtrl, CtrlStop);
  wait_playback();

  // the run stopped
  run_plan = 1'b0;
  run(2);
  held_refused(CtrlPlay, "PLAY without a run");

  // PLAY held across the run start, which shows in its last setup cycle or not
  run_from = cur + 6;
  held_at(CtrlPlay, run_from - 1, 1'b0, "PLAY held up to the cycle before the run starts");
  check_eq("run started", running, 1);
  run_plan = 1'b0;
  run(4);
  run_from = cur + 6;
  held_at(CtrlPlay, run_from, 1'b1, "PLAY held into the cycle the run starts");
  access (1'b1, AddrCtrl, CtrlStop);
  wait_playback();
  run_from = -1;

  // READ held across the cycle stopped is set
  access (1'b1, AddrLen, 1);
  for (int k = 0; k < 2; k++) begin
    access (1'b1, AddrCtrl, CtrlArm);
    run_events(3);
    access (1'b1, AddrCtrl, CtrlStop);
    due = stop_due(acc_cycle);
    held_at(CtrlRead, due - 1 + k, k == 1,
            k == 0 ? "READ held up to the last drain cycle" : "READ held into the stopped cycle");
    wait_readout();
  end

  // ARM held across the last readout beat
  for (int k = 0; k < 2; k++) begin
    readout_held_end(last);
    held_at(CtrlArm, last + k, k == 1,
            k == 0 ? "ARM held up to the last beat" : "ARM held past the last beat");
    readout_end_checked(last, "ARM held across the last beat");
  end
  check_eq("capturing after the ARM", mdl.state, ModelRun);
  run_events(8);
  access (1'b1, AddrCtrl, CtrlStop);
  wait_stopped();

  // PLAY held across the hand-over of the last entry
  for (int k = 0; k < 2; k++) begin
    playback_end_cycle(last);
    held_at(CtrlPlay, last + k, k == 1,
            k == 0 ? "PLAY held up to the last entry" : "PLAY held past the last entry");
    check_eq("last entry cycle", mdl.playing_end, last);
    wait_playback();
  end
  check_eq("entries of the replayed range", pb_entries, 3);
  check_eq("done pulses", dones_seen, 9);
endtask

// ARM and READ whose access cycle is the last readout beat, the last replayed entry, or just after
task automatic end_command(int command, int offset, int last, string what);
  int count;
  count = mdl.count;
  wait_access_at(last + offset);
  access (1'b1, AddrCtrl, command);
  check_eq({what, ": access cycle"}, acc_cycle, last + offset);
  check_eq({what, ": refused"}, acc_err, offset < 2);
  if (command == CtrlArm) begin
    check_eq({what, ": state"}, mdl.state, offset < 2 ? ModelStopped : ModelRun);
    check_eq({what, ": entries"}, mdl.count, offset < 2 ? count : 0);
  end else begin
    check_eq({what, ": readout started"}, mdl.reading, offset >= 2);
  end
  access (1'b0, AddrStatus);
endtask

task automatic test_end_meet();
  int last;
  string what;
  start_run();
  error_percent = 0;
  capture(12);

  for (int c = 0; c < 2; c++) begin
    for (int offset = 0; offset < 3; offset++) begin
      int command = c == 0 ? CtrlRead : CtrlArm;
      what = $sformatf("%s completing %0d cycles after the last beat", c == 0 ? "READ" : "ARM",
                       offset);
      readout_held_end(last);
      end_command(command, offset, last, what);
      readout_end_checked(last, what);
      if (mdl.state == ModelRun) begin
        run_events(6);
        access (1'b1, AddrCtrl, CtrlStop);
        wait_stopped();
      end
      wait_readout();
      access (1'b0, AddrStatus);
      check_eq({what, ": status after"}, acc_rdata & 'hF, 2);
    end
  end

  for (int c = 0; c < 2; c++) begin
    for (int offset = 0; offset < 3; offset++) begin
      int command = c == 0 ? CtrlRead : CtrlArm;
      what = $sformatf("%s completing %0d cycles after the last entry", c == 0 ? "READ" : "ARM",
                       offset);
      playback_end_cycle(last);
      end_command(command, offset, last, what);
      check_eq({what, ": last entry cycle"}, mdl.playing_end, last);
      check_eq({what, ": entries replayed"}, pb_entries, 3);
      if (mdl.state == ModelRun) begin
        run_events(6);
        access (1'b1, AddrCtrl, CtrlStop);
        wait_stopped();
      end
      wait_readout();
      wait_playback();
      access (1'b0, AddrStatus);
      check_eq({what, ": status after"}, acc_rdata & 'hF, 2);
    end
  end
  check_eq("done pulses", dones_seen, 6 + 2 + 6);
endtask

// The run ends in cycle a + 1 for a CTRL.ENABLE write with access cycle a, in each slot phase of a.
// playing reads 1 in a + 1 and 0 from a + 2, where the done pulse is.
task automatic test_run_end_timing();
  int a;
  start_run();
  error_percent = 0;
  capture(40);
  for (int phase = 0; phase < SlotCycles; phase++) begin
    start_play(0, 30);
    while (pb_entries < 5) step();
    while ((cur - slot_base) % SlotCycles != phase) step();
    a = cur;
    run_plan = 1'b0;
    step();
    check_eq($sformatf("phase %0d: run ended in a + 1", phase), running, 0);
    check_eq($sformatf("phase %0d: playing in a + 1", phase), playing, 1);
    check_eq($sformatf("phase %0d: done in a + 1", phase), done, 0);
    step();
    check_eq($sformatf("phase %0d: playing in a + 2", phase), playing, 0);
    check_eq($sformatf("phase %0d: done in a + 2", phase), done, 1);
    check_eq($sformatf("phase %0d: entries replayed", phase), pb_entries, 5);
    wait_playback();
    restart_run();
  end

  // the last entry handed over in a ends the playback there, with one done pulse
  start_play(0, 3);
  while (pb_entries < 3) step();
  a = cur;
  run_plan = 1'b0;
  step();
  check_eq("last entry in a: playing in a + 1", playing, 0);
  check_eq("last entry in a: done in a + 1", done, 1);
  step();
  check_eq("last entry in a: done in a + 2", done, 0);
  wait_playback();
  check_eq("cancels", pb_cancels, 4);
  check_eq("done pulses", dones_seen, 5);
endtask
