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
  run(3);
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
  while ((cur + 1 - slot_base) % SlotCycles != 0) step();
  access (1'b1, AddrCtrl, CtrlArm);
  run(3);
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
  commit_at[cur+1] = 1'b1;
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
    while ((cur + 1 - slot_base) % SlotCycles != 0) step();
    access (1'b1, AddrCtrl, CtrlStop);
    access (1'b1, AddrStart, mdl.count - 2 + k);
    access (1'b1, AddrLen, 2 - k);
    acc_err = 1'b1;
    while (acc_err) begin
      check_eq("stopped before the last decision", mdl.state, ModelDrain);
      access (1'b1, AddrCtrl, command);
    end
    check_eq("command in the first stopped cycle", acc_cycle, stopped_cycle);
    if (k == 0) wait_readout();
    else wait_playback();
  end
  check_eq("entries replayed", pb_entries, 1);
  check_eq("beats", beats_seen, 2 * BeatsPerEntry);
  check_eq("stopped pulses", stops_seen, 2);
  check_eq("done pulses", dones_seen, 2);
endtask
