// write-1-to-clear accesses that meet the set of the bit they clear
class nb_clear_tests extends nb_tests;
  localparam int OrbitSlots = 200;
  localparam int WindowStart = 100;
  localparam int WindowLen = 80;
  localparam int SpyEntries = 4;
  localparam int Probe = 2;

  bit       irq_seen[longint];
  bit [7:0] model_seen[longint];
  int       cases;

  function new(nb_env env);
    super.new(env);
  endfunction

  task run_clear(string name);
    case (name)
      "link_clear_set":  link_clear_set();
      "cause_clear_set": cause_clear_set();
      default: begin
        $display("TEST FAILED: unknown clear test %s", name);
        $fatal(1, "unknown test");
      end
    endcase
  endtask

  // the first slot from the given one with no window slot from 12 slots before it to the span
  // after it
  function longint free_slot(longint from, int span);
    longint slot;
    slot = from;
    for (longint s = from - 12; s <= slot + span; s++) if (env.window_open(s)) slot = s + 13;
    return slot;
  endfunction

  function string offset_text(int delta);
    return delta < 0 ? $sformatf("%0d", delta) : $sformatf("+%0d", delta);
  endfunction

  // irq_o and the bench's causes in every cycle, taken after the bench has sampled the cycle
  task record();
    forever begin
      env.wait_cycles(1);
      #2;
      irq_seen[env.cycle]   = env.bus.irq === 1'b1;
      model_seen[env.cycle] = env.cause_seen;
    end
  endtask

  function nb_apb_txn transfer(bit write, bit [11:0] addr, bit [31:0] data);
    nb_apb_txn txn = new();
    txn.write = write;
    txn.addr  = addr;
    txn.data  = data;
    txn.strb  = 4'hF;
    return txn;
  endfunction

  // an access whose access cycle is the given one, started on an idle bus
  task access_exact(bit write, bit [11:0] addr, bit [31:0] data, longint target,
                    output nb_apb_txn txn);
    env.check(env.cycle <= target - 3, $sformatf(
              "access to 0x%03h for cycle %0d planned too late, now %0d", addr, target, env.cycle));
    wait (env.cycle >= target - 2);
    env.check(!env.apb.busy(), $sformatf(
              "bus busy ahead of the access to 0x%03h in cycle %0d", addr, target));
    txn = transfer(write, addr, data);
    env.apb.push(txn);
    wait (txn.done);
    env.check(txn.done_cycle == target, $sformatf(
              "access to 0x%03h completed in cycle %0d, planned %0d", addr, txn.done_cycle, target
              ));
  endtask

  // irq_o against the expected level in every cycle of a range, one failure for the range
  function void irq_check(longint first, longint last, longint rise, longint fall, string what);
    string seen;
    string expected;
    bit    match;
    match = 1;
    seen = "";
    expected = "";
    for (longint c = first; c <= last; c++) begin
      bit level;
      level = rise >= 0 && c >= rise && (fall < 0 || c < fall);
      expected = {expected, level ? "1" : "0"};
      if (!irq_seen.exists(c)) begin
        seen  = {seen, "x"};
        match = 0;
      end else begin
        seen  = {seen, irq_seen[c] ? "1" : "0"};
        match = match && irq_seen[c] == level;
      end
    end
    env.check(
        match, $sformatf(
        "%s: irq_o in cycles %0d to %0d was %s, expected %s", what, first, last, seen, expected));
  endfunction

  // Reset and traffic on every link from the run start. With a model, the first window commits
  // it. Without one, every event is errored with the model cause, which the link status ignores.
  task clear_setup(int mon_window, bit commit);
    reset_block(0);
    timing(OrbitSlots, WindowStart, WindowLen, 0, LinkEnAll);
    env.load_sine();
    decision_setup(0);
    env.write(RegMonWindow, mon_window);
    if (commit)
      env.load_model(case_model(TbBuild == BuildTower ? "ens_twr_1.hex" : "ens_rand_2.hex"));
    env.lead = '{0, 2, 1, 3};
    env.send_links = LinkEnAll;
    env.first_slot = 0;
    env.last_slot = 40 * OrbitSlots;
    env.board.keep = 0;
    env.start_run(0, commit);
    while (env.commit.dones != int'(commit)) env.wait_cycles(1);
    fork
      record();
    join_none
    env.wait_cycles(2);
  endtask

  task clear_finish(int planned);
    env.check(cases == planned, $sformatf("%0d placements run, %0d planned", cases, planned));
    env.last_slot = now_slot() + 10;
    env.stop_run();
    env.drain();
    print_summary();
    // with no model committed every event is errored, and the histogram takes no errored event
    if (env.commit.dones != 0) check_latency();
    counters_check();
  endtask

  // A LINK_STATUS clear whose access cycle A meets a record that sets the same flag in A - 1, A
  // or A + 1, with the bit set or clear before. Link 0 has lead 0, so a record of slot s sets its
  // flag in the cycle after its last beat, base + 4s - 1, and a late record one slot later.
  task link_clear_set();
    fault_e kinds[4] = '{FaultBeatId, FaultSkipBeat, FaultMisalign, FaultLate};
    int     flags[4] = '{0, 1, 2, 3};
    // each of the 24 placements reports at most 6 errors
    if (env.max_errors < 150) env.max_errors = 150;
    clear_setup(0, 0);
    foreach (kinds[k])
      for (int prior = 1; prior >= 0; prior--)
        for (int delta = -1; delta <= 1; delta++) link_clear_case(kinds[k], flags[k], prior, delta);
    clear_finish(24);
  endtask

  task link_clear_case(fault_e kind, int flag, bit prior, int delta);
    longint           slot;
    longint           set_cycle;
    longint           clear_cycle;
    longint           rise;
    bit               keep;
    bit        [31:0] mask;
    bit        [31:0] value;
    bit        [31:0] cause;
    int               errors_before;
    int               rounds;
    nb_apb_txn        txn;
    nb_apb_txn        clear;
    nb_apb_txn        status;
    string            what;
    cases++;
    mask = 32'(1) << flag;
    what = $sformatf(
        "LINK_STATUS bit %0d %s before, set in A%s",
        flag,
        prior ? "set" : "clear",
        offset_text(
            delta
        )
    );
    slot = free_slot(now_slot() + 20, 12);
    if (prior) fault_at(slot - 8, 0, kind);
    fault_at(slot, 0, kind);
    set_cycle   = slot_cycle(slot) - 1 + (kind == FaultLate ? 4 : 0);
    clear_cycle = set_cycle - delta;

    // start from a clear status and no cause
    env.write(RegIntEnable, 32'h04);
    env.write(RegLinkStatus, 32'h1F);
    env.write(RegIntCause, 32'hFF);
    env.read_check(RegLinkStatus, 0, 32'h1F, {what, ": LINK_STATUS at the start"});

    // the driver takes the cause of the earlier record, then finds the bit in LINK_STATUS
    access_exact(0, RegIntCause, 0, clear_cycle - 12, txn);
    cause = txn.rdata;
    env.check(cause[IrqLinkError] == prior, $sformatf(
              "%s: INT_CAUSE 0x%02h before the clear", what, cause[7:0]));
    access_exact(1, RegIntCause, cause & 32'hFF, clear_cycle - 9, txn);
    access_exact(0, RegLinkStatus, 0, clear_cycle - 6, txn);
    env.check((txn.rdata & 32'h1F) == (32'(prior) << flag), $sformatf(
              "%s: LINK_STATUS 0x%08h before the clear", what, txn.rdata));
    access_exact(0, RegLinkErrors, 0, clear_cycle - 3, txn);
    errors_before = int'(txn.rdata[15:0]);
    env.check(
        errors_before == env.link_errors(0), $sformatf(
        "%s: LINK_ERRORS %0d before the clear, model %0d", what, errors_before, env.link_errors(0)
        ));

    // the clear, and a read set up in the next cycle
    wait (env.cycle >= clear_cycle - 2);
    env.check(!env.apb.busy(), {what, ": bus busy ahead of the clear"});
    clear  = transfer(1, RegLinkStatus, mask);
    status = transfer(0, RegLinkStatus, 0);
    env.apb.push(clear);
    env.apb.push(status);
    wait (status.done);
    env.check(clear.done_cycle == clear_cycle && status.start_cycle == clear_cycle + 1, $sformatf(
              "%s: clear completed in cycle %0d and read set up in %0d, planned %0d and %0d",
              what,
              clear.done_cycle,
              status.start_cycle,
              clear_cycle,
              clear_cycle + 1
              ));
    env.wait_cycles(8);
    env.check(nba_status_set_in(0, set_cycle) == mask, $sformatf(
              "%s: the model set bits 0x%02h in cycle %0d, planned bit %0d",
              what,
              nba_status_set_in(
                  0, set_cycle
              ),
              set_cycle,
              flag
              ));

    // A set in A - 1 is cleared, a set in A or later keeps the bit. A set in A or later, or in
    // A - 1 onto a clear bit, sets LINK_ERROR in the cycle after it, which reads set and drives
    // irq_o from the cycle after that.
    keep = delta >= 0;
    rise = -1;
    if (delta >= 0 || !prior) rise = set_cycle + 2;
    // the read returns the bits of its setup cycle A + 1, and a set in A + 1 reads from A + 2
    env.check((status.rdata & 32'h1F) == (32'(delta == 0) << flag), $sformatf(
              "%s: LINK_STATUS 0x%08h in the read set up after the clear, expected bits 0x%02h",
              what,
              status.rdata,
              32'(delta == 0) << flag
              ));
    irq_check(clear_cycle - 3, clear_cycle + 6, rise, -1, {what, ", LINK_ERROR only enabled"});
    env.check(env.cause_seen[IrqLinkError] == (rise >= 0), $sformatf(
              "%s: the bench has LINK_ERROR %0d", what, env.cause_seen[IrqLinkError]));
    env.read_check(RegIntCause, 32'(rise >= 0) << IrqLinkError, 32'h04, {what, ": INT_CAUSE"});
    env.read_check(RegLinkStatus, 32'(keep) << flag, 32'h1F, {what, ": LINK_STATUS after"});
    env.read_check(RegLinkStatus, env.link_status(0), 32'h371F, {
                   what, ": LINK_STATUS against the model"});
    env.read_check(RegLinkErrors, errors_before + 1, 32'hFFFF, {what, ": LINK_ERRORS"});
    env.read_check(RegLinkErrors, env.link_errors(0), 32'hFFFF, {
                   what, ": LINK_ERRORS against the model"});

    // a set bit must leave an interrupt pending
    env.read(RegLinkStatus, value);
    env.check((value & 32'h1F) == 0 || env.bus.irq === 1'b1, $sformatf(
              "%s: interrupt lost, LINK_STATUS 0x%08h with irq_o low", what, value));

    // the driver: cause first, then the status it reads
    rounds = 0;
    while (env.bus.irq === 1'b1 && rounds < 3) begin
      rounds++;
      env.read(RegIntCause, cause);
      env.write(RegIntCause, cause & 32'hFF);
      env.read(RegLinkStatus, value);
      if ((value & 32'h1F) != 0) env.write(RegLinkStatus, value & 32'h1F);
      env.wait_cycles(2);
    end
    env.check(rounds == (rise >= 0 ? 1 : 0), $sformatf(
              "%s: the driver ran %0d times, expected %0d", what, rounds, rise >= 0 ? 1 : 0));
    env.read_check(RegLinkStatus, 0, 32'h1F, {what, ": LINK_STATUS after the driver"});
    env.check(env.bus.irq !== 1'b1 && env.cause_seen[IrqLinkError] == 0, {
              what, ": LINK_ERROR left after the driver"});
  endtask

  // back-to-back reads that complete in the set cycle and two cycles later
  task cause_probe(int cause, longint set_cycle, string name);
    nb_apb_txn early;
    nb_apb_txn late;
    longint    rise;
    string     what;
    cases++;
    rise = set_cycle + 1;
    what = $sformatf("%s set in cycle %0d, read with no clear", name, set_cycle);
    env.check(env.cycle <= set_cycle - 3, {what, ": planned too late"});
    wait (env.cycle >= set_cycle - 2);
    env.check(!env.apb.busy(), {what, ": bus busy ahead of the reads"});
    early = transfer(0, RegIntCause, 0);
    late  = transfer(0, RegIntCause, 0);
    env.apb.push(early);
    env.apb.push(late);
    wait (late.done);
    env.check(early.done_cycle == set_cycle && late.done_cycle == set_cycle + 2, $sformatf(
              "%s: reads completed in cycles %0d and %0d, planned %0d and %0d",
              what,
              early.done_cycle,
              late.done_cycle,
              set_cycle,
              set_cycle + 2
              ));
    env.check(!early.rdata[cause] && late.rdata[cause], $sformatf(
              "%s: INT_CAUSE bit %0d reads %0d in cycle %0d and %0d in cycle %0d",
              what,
              cause,
              early.rdata[cause],
              set_cycle,
              late.rdata[cause],
              set_cycle + 2
              ));
    wait (env.cycle >= set_cycle + 6);
    irq_check(set_cycle - 3, set_cycle + 5, rise, -1, what);
    env.check(model_seen[set_cycle-1][cause] == 0 && model_seen[set_cycle][cause] == 1, $sformatf(
              "%s: the bench set the cause in another cycle", what));
    env.write(RegIntCause, 32'(1) << cause);
    env.wait_cycles(1);
    env.check(env.bus.irq !== 1'b1, {what, ": irq_o high after the driver's clear"});
  endtask

  // enable one cause alone and clear it well ahead of its set
  task cause_prepare(int cause);
    env.write(RegIntEnable, 32'(1) << cause);
    env.write(RegIntCause, 32'(1) << cause);
  endtask

  // An INT_CAUSE clear with its access cycle delta cycles from the cycle in which the model sets
  // the cause. A cause set in cycle c reads 1 and drives irq_o from c + 1. A clear in c - 1
  // finds it clear and a clear in c leaves it set, and a clear in c + 1 removes it, with irq_o
  // high in c + 1 alone. A delta of Probe places no clear and reads INT_CAUSE instead.
  task cause_clear(int cause, longint set_cycle, int delta, string name);
    nb_apb_txn txn;
    longint    clear_cycle;
    longint    rise;
    bit        keep;
    string     what;
    if (delta == Probe) begin
      cause_probe(cause, set_cycle, name);
      return;
    end
    cases++;
    clear_cycle = set_cycle + delta;
    rise = set_cycle + 1;
    keep = delta <= 0;
    what = $sformatf("%s set in cycle %0d, cleared in %s", name, set_cycle, offset_text(delta));
    if (env.verbose) $display("cycle %0d: %s", env.cycle, what);
    env.check(env.int_enable == 8'(1) << cause && env.cause_seen[cause] == 0, $sformatf(
              "%s: INT_ENABLE 0x%02h and the cause %0d ahead of the set",
              what,
              env.int_enable,
              env.cause_seen[cause]
              ));
    access_exact(1, RegIntCause, 32'(1) << cause, clear_cycle, txn);
    wait (env.cycle >= set_cycle + 6);
    irq_check(set_cycle - 3, set_cycle + 5, rise, keep ? -1 : clear_cycle + 1, what);
    env.check(model_seen[set_cycle-1][cause] == 0 && model_seen[set_cycle][cause] == 1, $sformatf(
              "%s: the bench set the cause in another cycle (%0d before, %0d in the cycle)",
              what,
              model_seen[set_cycle-1][cause],
              model_seen[set_cycle][cause]
              ));
    env.check(env.cause_seen[cause] == keep, $sformatf(
              "%s: the bench has the cause %0d, expected %0d", what, env.cause_seen[cause], keep));
    env.read_check(RegIntCause, 32'(keep) << cause, 32'(1) << cause, {what, ": INT_CAUSE"});

    // the driver clears what it reads
    if (keep) begin
      env.write(RegIntCause, 32'(1) << cause);
      env.wait_cycles(1);
    end
    env.check(env.bus.irq !== 1'b1, {what, ": irq_o high after the driver's clear"});
  endtask

  // For every cause but LINK_ERROR, the set cycle from the bench's own model, with an INT_CAUSE
  // clear one cycle before, in and one cycle after it, and reads with no clear. Orbit k starts
  // with a snapshot, has an errored event and a spy capture, playback and readout, completes the
  // commit that the window of orbit k - 1 aborted, and aborts the next one. Restarts come last.
  task cause_clear_set();
    // each of the 32 placements reports at most 4 errors
    if (env.max_errors < 130) env.max_errors = 130;
    clear_setup(1, 1);
    for (int k = 1; k <= 5; k++) begin
      if (k <= 4) snapshot_case(k, k - 2);
      if (k <= 4) event_error_case(k - 2);
      if (k <= 4) spy_case(k - 2);
      if (k >= 2) done_case(k - 3);
      if (k <= 4) abort_case(k, k - 2);
    end
    for (int delta = -1; delta <= Probe; delta++) resync_case(delta);
    clear_finish(32);
  endtask

  // the snapshot of the window that ends at the start of orbit k
  task snapshot_case(int k, int delta);
    int     count;
    longint set_cycle;
    wait (env.cycle >= slot_cycle(OrbitSlots * k) - 40);
    cause_prepare(IrqMonSnapshot);
    count = env.mon_snaps.size();
    wait (env.mon_snaps.size() > count);
    set_cycle = env.mon_snaps[$].change;
    env.check(set_cycle == slot_cycle(OrbitSlots * k) + LatencySpec - 1, $sformatf(
              "the model's snapshot changes in cycle %0d, orbit %0d starts in %0d",
              set_cycle,
              k,
              slot_cycle(
                  OrbitSlots * k
              )
              ));
    cause_clear(IrqMonSnapshot, set_cycle, delta, "MON_SNAPSHOT");
  endtask

  // a missing record on link 0 errors its event, and the cause is set in the cycle after the read
  task event_error_case(int delta);
    longint slot;
    slot = free_slot(now_slot() + 12, 4);
    fault_at(slot, 0, FaultAbsent);
    cause_prepare(IrqEventError);
    cause_clear(IrqEventError, slot_cycle(slot) + 1, delta, "EVENT_ERROR");
    env.check(env.errored_slots.exists(slot), $sformatf("slot %0d is not errored", slot));
  endtask

  // ARM with no stop on error, STOP in phase 1 after a read so that stopped waits for that
  // read's decision, then a playback and a readout of the first entries. Each spy cause is set
  // in the cycle of its SPY_STATUS change.
  task spy_case(int delta);
    longint    slot;
    longint    set_cycle;
    longint    first;
    longint    release_cycle;
    nb_apb_txn txn;
    slot = free_slot(now_slot() + 6, 30);
    cause_prepare(IrqSpyStopped);
    access_exact(1, RegSpyCtrl, SpyArm, slot_cycle(slot) + 1, txn);
    env.check(!txn.err, "ARM refused");
    access_exact(1, RegSpyCtrl, SpyStop, slot_cycle(slot + 6) + 1, txn);
    env.check(!txn.err, "STOP refused");
    set_cycle = env.spy_stop_due;
    env.check(set_cycle == slot_cycle(slot + 6) + LatencySpec, $sformatf(
              "the model stops in cycle %0d, the read of the STOP's slot is in %0d",
              env.spy_stop_due,
              slot_cycle(
                  slot + 6
              )
              ));
    cause_clear(IrqSpyStopped, set_cycle, delta, "SPY_STOPPED");
    env.check(env.spy_stopped_cycles[$] == set_cycle + 1, "the model raised SPY_STOPPED elsewhere");

    // the entries of slots + 1 to + 6 are in the ring
    cause_prepare(IrqSpyDone);
    env.write(RegSpyStart, 0);
    env.write(RegSpyLen, SpyEntries);
    slot = free_slot(now_slot() + 3, SpyEntries + 4);
    access_exact(1, RegSpyCtrl, SpyPlay, slot_cycle(slot) + 1, txn);
    env.check(!txn.err, "PLAY refused");
    first = env.play_first_slot;
    env.check(first == slot + 2, $sformatf(
              "the model replays from slot %0d after a PLAY in slot %0d", first, slot));
    // playing clears in the cycle after the read of the last entry
    set_cycle = slot_cycle(first + SpyEntries - 1) + 1;
    cause_clear(IrqSpyDone, set_cycle, delta, "SPY_DONE after a playback");
    env.check(env.spy_done_cycles[$] == set_cycle + 1,
              "the model raised SPY_DONE after the playback elsewhere");

    // the same entries read out, the last beat held until a chosen cycle
    cause_prepare(IrqSpyDone);
    env.spy_last_held = 1;
    access_exact(1, RegSpyCtrl, SpyRead, env.cycle + 4, txn);
    env.check(!txn.err, "READ refused");
    release_cycle = txn.done_cycle + SpyBeats * SpyEntries + 20;
    fork
      readout_release(release_cycle);
    join_none
    // reading clears in the cycle after the last beat
    cause_clear(IrqSpyDone, release_cycle + 1, delta, "SPY_DONE after a readout");
    env.check(env.spy_done_cycles[$] == release_cycle + 2 && env.spy_beats.size() == 0,
              "the model raised SPY_DONE after the readout elsewhere");
  endtask

  // hold the last readout beat with spy_tready_i low, and transfer it in the given cycle
  task readout_release(longint release_cycle);
    while (env.spy_beats.size() > 1) env.wait_cycles(1);
    env.check(env.cycle < release_cycle - 4, "the last readout beat came too late");
    wait (env.cycle >= release_cycle - 1);
    env.check(env.bus.spy_tvalid === 1'b1 && env.spy_beats.size() == 1,
              "the last readout beat is not waiting");
    env.spy_last_held = 0;
  endtask

  // the copy that starts when the window opens with the commit pending
  task done_case(int delta);
    longint set_cycle;
    int     dones;
    dones = env.commit.dones;
    env.check(env.commit.pending && !env.commit.copying, "no commit pending for the window");
    cause_prepare(IrqCommitDone);
    while (!env.commit.copying) env.wait_cycles(1);
    // the epoch changes in the cycle after the last row
    set_cycle = env.commit.last_row + 1;
    cause_clear(IrqCommitDone, set_cycle, delta, "COMMIT_DONE");
    env.check(env.commit.dones == dones + 1 && env.commit.epoch_change == set_cycle,
              "the model finished the copy in another cycle");
  endtask

  // A commit requested two slots before the window of orbit k closes cannot start, so the window
  // ends with it pending. The model aborts at the read of the first slot after the window, and
  // COMMIT_ABORT is set two cycles after the window's last cycle.
  task abort_case(int k, int delta);
    longint close;
    int     aborts;
    close = OrbitSlots * k + WindowStart + WindowLen;
    env.check(!env.window_open(close) && env.window_open(close - 1), $sformatf(
              "slot %0d does not end a window", close));
    cause_prepare(IrqCommitAbort);
    aborts = env.commit.aborts;
    command_at(RegCtrl, CtrlEnable | CtrlCommit, close - 2, 1);
    env.check(env.commit.pending && !env.commit.copying, "the commit is not pending");
    cause_clear(IrqCommitAbort, slot_cycle(close) + 1, delta, "COMMIT_ABORT");
    env.check(env.commit.aborts == aborts + 1 && env.commit.pending,
              "the model did not abort at the window end");
  endtask

  // a pin resync, the upstream restarting its numbering in the slot of the restart
  task resync_case(int delta);
    longint t;
    longint restart;
    cause_prepare(IrqResync);
    t = slot_cycle(free_slot(now_slot() + 20, 20)) + 1;
    restart = model_tests.resync_at(t);
    cause_clear(IrqResync, slot_cycle(restart), delta, "RESYNC");
  endtask
endclass

// INT_CAUSE clears and reads around COMMIT_ABORT when a restart or an ENABLE clear ends the
// window, and around RESYNC at the run start
class nb_end_clear_tests extends nb_clear_tests;
  function new(nb_env env);
    super.new(env);
  endfunction

  task run_end_clear(string name);
    case (name)
      "cause_clear_end": cause_clear_end();
      default: begin
        $display("TEST FAILED: unknown clear test %s", name);
        $fatal(1, "unknown test");
      end
    endcase
  endtask

  // A placement of delta -1 for the ENABLE clear would complete in the cycle after the
  // disabling write, whose setup phase is that write's access cycle, so it cannot be made on
  // one APB port. That iteration reads INT_CAUSE around a disable in slot phase 0 instead.
  task cause_clear_end();
    // each of the 20 placements reports at most 5 errors
    if (env.max_errors < 100) env.max_errors = 100;
    clear_setup(0, 1);
    for (int delta = -1; delta <= Probe; delta++) begin
      // with RESYNC_DELAY at 20, no restart can fall inside the copy below 12 trees
      restart_abort_case(delta, model_tests.pulse_in_copy(41) > 0);
      restart_abort_case(delta, 0);
      if (delta >= 0) disable_abort_case(delta, delta + 1);
      else disable_abort_case(Probe, 0);
      run_start_case(delta, 0);
      run_stop();
      run_start_case(delta, 1);
    end
    clear_finish(20);
  endtask

  // A restart ends the window with the commit pending, either in mid-copy or, with the resync
  // before the window, before the copy could start. The window's last cycle is the one before
  // the restart read, so COMMIT_ABORT is set in the cycle after that read.
  task restart_abort_case(int delta, bit copying);
    longint opens;
    longint t;
    longint restart;
    int     aborts;
    string  name;
    name = copying ? "COMMIT_ABORT at a restart in mid-copy" :
        "COMMIT_ABORT at a restart before the copy";
    cause_prepare(IrqCommitAbort);
    aborts = env.commit.aborts;
    opens  = model_tests.window_opens(now_slot() + 16);
    if (copying) begin
      if (!env.commit.pending) command_at(RegCtrl, CtrlEnable | CtrlCommit, opens - 4, 1);
      while (!env.commit.copying) env.wait_cycles(1);
      env.check(env.commit.copy_start == slot_cycle(opens), $sformatf(
                "%s: the copy started in cycle %0d, the window opens in %0d",
                name,
                env.commit.copy_start,
                slot_cycle(
                    opens
                )
                ));
      t = env.commit.copy_start + model_tests.pulse_in_copy(41);
      restart = model_tests.resync_at(t);
      env.check(slot_cycle(restart) - 1 < env.commit.last_row, $sformatf(
                "%s: the restart in cycle %0d comes after the last row", name, slot_cycle(restart)
                ));
    end else begin
      t = slot_cycle(opens) - 6;
      restart = model_tests.resync_at(t);
      if (!env.commit.pending) command_at(RegCtrl, CtrlEnable | CtrlCommit, opens - 4, 1);
      env.check(env.commit.pending && !env.commit.copying, {name, ": no commit pending"});
    end
    env.check(
        env.window_open(restart - 1) && restart > opens, $sformatf(
        "%s: the restart in slot %0d does not end the window from slot %0d", name, restart, opens));
    cause_clear(IrqCommitAbort, slot_cycle(restart) + 1, delta, name);
    env.check(env.commit.aborts == aborts + 1 && env.commit.pending && !env.commit.copying, {
              name, ": the model did not abort at the restart"});
    env.read_check(RegAbortCount, nbm_abort_count(), 32'hFFFF, {name, ": ABORT_COUNT"});
  endtask

  // CTRL.ENABLE cleared in mid-copy with access cycle W in the given slot phase, up to 10 slots
  // into the copy. W is the last cycle of the window and COMMIT_ABORT is set in W + 2. The
  // INT_CAUSE access follows the disabling write on the bus, so a clear completes in W + 2 or
  // W + 3, or reads complete in W + 2 and W + 4.
  task disable_abort_case(int delta, int phase);
    int        slots;
    longint    w;
    longint    set_cycle;
    longint    clear_cycle;
    bit        keep;
    int        aborts;
    nb_apb_txn stop;
    nb_apb_txn first;
    nb_apb_txn second;
    string     what;
    cases++;
    cause_prepare(IrqCommitAbort);
    aborts = env.commit.aborts;
    env.check(env.commit.pending, "no commit pending for the disable");
    while (!env.commit.copying) env.wait_cycles(1);
    slots = (int'(env.num_rows) - 3) / 4;
    if (slots > 10) slots = 10;
    w = slot_cycle((env.commit.copy_start - env.base) / 4 + slots) + phase;
    set_cycle = w + 2;
    clear_cycle = set_cycle + delta;
    keep = delta <= 0;
    what = delta == Probe ? $sformatf(
        "COMMIT_ABORT at an ENABLE clear in phase %0d, set in cycle %0d, read with no clear",
        phase,
        set_cycle
    ) : $sformatf(
        "COMMIT_ABORT at an ENABLE clear in phase %0d, set in cycle %0d, cleared in %s",
        phase,
        set_cycle,
        offset_text(
            delta
        )
    );
    env.check(w < env.commit.last_row && env.window_open((w - env.base) / 4), $sformatf(
              "%s: the disable in cycle %0d is not inside the copy", what, w));

    wait (env.cycle >= w - 2);
    env.check(!env.apb.busy(), {what, ": bus busy ahead of the disable"});
    stop = transfer(1, RegCtrl, 0);
    env.apb.push(stop);
    if (delta == 0) begin
      first = transfer(1, RegIntCause, 32'(1) << IrqCommitAbort);
      env.apb.push(first);
    end
    if (delta == Probe) begin
      first  = transfer(0, RegIntCause, 0);
      second = transfer(0, RegIntCause, 0);
      env.apb.push(first);
      env.apb.push(second);
    end
    wait (stop.done);
    env.check(stop.done_cycle == w && !stop.err, $sformatf(
              "%s: disable completed in cycle %0d, planned %0d", what, stop.done_cycle, w));
    if (delta == 1) begin
      wait (env.cycle >= w + 1);
      first = transfer(1, RegIntCause, 32'(1) << IrqCommitAbort);
      env.apb.push(first);
    end
    wait (first.done);
    if (delta == Probe) wait (second.done);
    wait (env.cycle >= set_cycle + 6);

    if (delta == Probe) begin
      env.check(first.done_cycle == set_cycle && second.done_cycle == set_cycle + 2, $sformatf(
                "%s: reads completed in cycles %0d and %0d, planned %0d and %0d",
                what,
                first.done_cycle,
                second.done_cycle,
                set_cycle,
                set_cycle + 2
                ));
      env.check(!first.rdata[IrqCommitAbort] && second.rdata[IrqCommitAbort], $sformatf(
                "%s: INT_CAUSE reads 0x%02h in cycle %0d and 0x%02h in cycle %0d",
                what,
                first.rdata[7:0],
                first.done_cycle,
                second.rdata[7:0],
                second.done_cycle
                ));
      irq_check(set_cycle - 3, set_cycle + 5, set_cycle + 1, -1, what);
    end else begin
      env.check(first.done_cycle == clear_cycle, $sformatf(
                "%s: clear completed in cycle %0d, planned %0d", what, first.done_cycle, clear_cycle
                ));
      irq_check(set_cycle - 3, set_cycle + 5, set_cycle + 1, keep ? -1 : clear_cycle + 1, what);
    end
    env.check(env.cause_seen[IrqCommitAbort] == (delta != 1), $sformatf(
              "%s: the bench has the cause %0d, expected %0d",
              what,
              env.cause_seen[IrqCommitAbort],
              delta != 1
              ));
    env.check(
        model_seen[set_cycle-1][IrqCommitAbort] == 0 && model_seen[set_cycle][IrqCommitAbort] == 1,
        $sformatf("%s: the bench set the cause in another cycle", what));
    env.check(env.commit.aborts == aborts + 1 && env.commit.pending && !env.commit.copying, {
              what, ": the model did not abort at the disable"});
    env.read_check(RegIntCause, 32'(delta != 1) << IrqCommitAbort, 32'(1) << IrqCommitAbort, {
                   what, ": INT_CAUSE"});
    env.read_check(RegAbortCount, nbm_abort_count(), 32'hFFFF, {what, ": ABORT_COUNT"});
    env.read_check(RegStatus, 32'h0000_000A | 32'(env.commit.dones % 256) << 8, 32'hFF1F, {
                   what, ": STATUS after the disable"});
    env.write(RegIntCause, 32'(1) << IrqCommitAbort);
    env.wait_cycles(1);
    env.check(env.bus.irq !== 1'b1, {what, ": irq_o high after the driver's clear"});
    env.drain();
  endtask

  // a disable outside the quiet window, after the read of the next slot
  task run_stop();
    env.last_slot = now_slot() + 2;
    while (env.window_open(env.last_slot) || env.window_open(env.last_slot + 1)) env.last_slot++;
    env.stop_run();
    env.drain();
  endtask

  // RESYNC is set in the run-start cycle t + RESYNC_DELAY, with t from the pin or from one CTRL
  // write of ENABLE and RESYNC
  task run_start_case(int delta, bit by_register);
    longint    t;
    nb_apb_txn txn;
    string     name;
    name = {"RESYNC at a run start by ", by_register ? "a CTRL write" : "the pin"};
    // the upstream numbers the new run from its run start
    env.upstream_restarts.delete();
    env.first_slot = 0;
    env.last_slot  = 40 * OrbitSlots;
    cause_prepare(IrqResync);
    if (by_register) begin
      t = env.cycle + 8;
      access_exact(1, RegCtrl, CtrlEnable | CtrlResync, t, txn);
      env.check(!txn.err, {name, ": CTRL write refused"});
    end else begin
      env.write(RegCtrl, CtrlEnable);
      env.wait_cycles(4);
      t = env.cycle + 8;
      env.resync.pulses.push_back(t);
    end
    cause_clear(IrqResync, t + env.resync_delay, delta, name);
    env.check(env.run_known && env.base == t + env.resync_delay, $sformatf(
              "%s: run start in cycle %0d, t %0d", name, env.base, t));
  endtask
endclass
