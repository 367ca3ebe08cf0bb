// a new run enabled while decisions of the old one are in flight
class nb_review_tests extends nb_tests;
  localparam int OrbitSlots = 400;
  localparam int WindowStart = 100;
  localparam int WindowLen = 80;
  // the first slots of a run without records, which are errored and advance no counter
  localparam int EmptySlots = 8;

  function new(nb_env env);
    super.new(env);
  endfunction

  task run_review(string name);
    case (name)
      "reenable_counters": reenable_counters();
      default: begin
        $display("TEST FAILED: unknown review test %s", name);
        $fatal(1, "unknown test");
      end
    endcase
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
    timing(OrbitSlots, WindowStart, WindowLen, 0, LinkEnAll);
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
    stop_slot = WindowStart + WindowLen + 40;
    env.first_slot = EmptySlots;
    env.last_slot = stop_slot;
    env.start_run(0, 1);
    more.wait_commits(1);
    env.check(more.now_slot() < stop_slot - 16, $sformatf(
              "the commit completed at slot %0d, too late for the test", more.now_slot()));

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
