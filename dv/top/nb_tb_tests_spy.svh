// spy status cycles at the top level
class nb_spy_tests extends nb_tests;
  int     orbit_slots;
  longint irq_rises    [$];
  longint restarts     [$];
  int     quiet_first;
  int     quiet_length;

  function new(nb_env env);
    super.new(env);
  endfunction

  task run_spy(string name);
    case (name)
      "spy_stop_timing": spy_stop_timing();
      "spy_arm_drain": spy_arm_drain();
      "spy_ring_restart": spy_ring_restart();
      "spy_status_end": spy_status_end();
      "spy_play_resync": spy_play_resync();
      default: begin
        $display("TEST FAILED: unknown spy test %s", name);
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

  // the first slot at or after the given one in which the quiet window opens
  function longint window_start(longint slot);
    while (!env.window_open(slot) || env.window_open(slot - 1)) slot++;
    return slot;
  endfunction

  // The crossing of a slot in the numbering of the specification, from the run start and the
  // restarts that this test scheduled.
  function int crossing_of(longint slot);
    longint start;
    start = 0;
    foreach (restarts[i]) if (restarts[i] <= slot) start = restarts[i];
    return int'((slot - start) % orbit_slots);
  endfunction

  function bit quiet(longint slot);
    int x;
    x = crossing_of(slot);
    return x >= quiet_first && x < quiet_first + quiet_length;
  endfunction

  // an access that completes in the given cycle, pushed so that its setup phase is the cycle before
  task access_done(bit write, bit [11:0] addr, bit [31:0] data, longint done,
                   output nb_apb_txn txn);
    env.check(env.cycle <= done - 2, $sformatf(
              "access to 0x%03h for cycle %0d planned too late", addr, done));
    wait (env.cycle >= done - 2);
    txn = new();
    txn.write = write;
    txn.addr = addr;
    txn.data = data;
    txn.strb = 4'hF;
    env.apb.push(txn);
    wait (txn.done);
    env.check(txn.done_cycle == done, $sformatf(
              "access to 0x%03h completed in cycle %0d, planned %0d", addr, txn.done_cycle, done));
  endtask

  task command_done(bit [31:0] data, longint done, string what);
    nb_apb_txn txn;
    access_done(1, RegSpyCtrl, data, done, txn);
    env.check(!txn.err, $sformatf("%s: SPY_CTRL 0x%02h refused", what, data));
  endtask

  // SPY_STATUS bits 3:0 as sampled in the given setup cycle
  task status_at(longint setup, bit [3:0] expected, string what);
    nb_apb_txn txn;
    access_done(0, RegSpyStatus, 0, setup + 1, txn);
    env.check(txn.rdata[3:0] == expected, $sformatf(
              "%s: SPY_STATUS 0x%08h sampled in cycle %0d, expected bits 3:0 %04b",
              what,
              txn.rdata,
              setup,
              expected
              ));
  endtask

  // irq_o as seen after the sample of every cycle
  task watch_irq();
    bit high;
    high = 0;
    forever begin
      env.wait_cycles(1);
      #2;
      if (env.bus.irq === 1'b1 && !high) irq_rises.push_back(env.cycle);
      high = env.bus.irq === 1'b1;
    end
  endtask

  function string cycles_text(longint cycles[$]);
    string text;
    text = "";
    foreach (cycles[i]) text = {text, i == 0 ? "" : ", ", $sformatf("%0d", cycles[i])};
    return cycles.size() == 0 ? "none" : text;
  endfunction

  task irq_clear();
    env.write(RegIntCause, 32'hC0);
    env.wait_cycles(2);
    irq_rises.delete();
  endtask

  // irq_o rose exactly once since the last clear, in the given cycle, and the model agrees
  task irq_rise_check(longint expected, bit done_cause, string what);
    longint model_cycle;
    wait (env.cycle >= expected + 4);
    env.check(
        irq_rises.size() == 1 && irq_rises[0] == expected, $sformatf(
        "%s: irq_o rose in cycles %s, expected in %0d only", what, cycles_text(irq_rises), expected
        ));
    model_cycle = done_cause ? env.spy_done_cycles[$] : env.spy_stopped_cycles[$];
    env.check(model_cycle == expected, $sformatf(
              "%s: the spy model sets the cause in cycle %0d, the rule gives %0d",
              what,
              model_cycle,
              expected
              ));
    irq_clear();
  endtask

  // entries as the capture rule places them, and the count that SPY_STATUS reports
  task ring_check(int entries, longint first, longint last, string what);
    bit [31:0] data;
    int        size;
    size = env.spy_ring.size();
    env.check(
        size == entries && (entries == 0 || env.spy_ring[0].slot == first &&
                            env.spy_ring[size-1].slot == last),
        $sformatf(
        "%s: the spy model holds %0d entries from slot %0d to %0d, expected %0d from %0d to %0d",
        what,
        size,
        size == 0 ? -1 : env.spy_ring[0].slot,
        size == 0 ? -1 : env.spy_ring[size-1].slot,
        entries,
        first,
        last
        ));
    env.read(RegSpyStatus, data);
    env.check(data[25:16] == 10'(entries), $sformatf(
              "%s: SPY_STATUS 0x%08h, expected %0d entries", what, data, entries));
  endtask

  task readout_wait(string what);
    while (env.spy_beats.size() != 0) env.wait_cycles(1);
    poll(RegSpyStatus, 2, 0, 100, what);
  endtask

  task playback_wait(string what);
    while (env.play_active) env.wait_cycles(1);
    poll(RegSpyStatus, 3, 0, 100, what);
  endtask

  task start(int quiet_start, int quiet_len);
    orbit_slots  = 400;
    quiet_first  = quiet_start;
    quiet_length = quiet_len;
    reset_block(0);
    timing(orbit_slots, quiet_start, quiet_len, 5, LinkEnAll);
    env.load_sine();
    decision_setup(1);
    env.load_model(case_model(TbBuild == BuildTower ? "ens_twr_2.hex" : "ens_rand_4.hex"));
    env.lead = '{1, 0, 2, 0};
    env.send_links = 4'hF;
    env.first_slot = quiet_start + quiet_len;
    env.last_slot = 40 * orbit_slots;
    env.board.keep = 1;
    env.start_run(0, 1);
    while (env.commit.dones != 1) env.wait_cycles(1);
    fork
      watch_irq();
    join_none
    env.write(RegIntEnable, 32'hC0);
    irq_clear();
    env.irq_watch = 1;
  endtask

  task finish();
    env.last_slot = now_slot() + 20;
    env.stop_run();
    env.drain();
    print_summary();
    check_latency();
    counters_check();
  endtask

  // a capture stop with ARM at slot s (phase 1) and STOP in a chosen slot and phase, which gives
  // the entries s + 1 to the last slot read before the STOP acts
  task capture(longint arm_slot, longint stop_slot, int stop_phase, bit [31:0] arm_data);
    command_done(arm_data, slot_cycle(arm_slot) + 1, "ARM");
    command_done(SpyStop, slot_cycle(stop_slot) + stop_phase, "STOP");
  endtask

  // stopped is set at r + L or two cycles after the STOP, whichever is later
  task spy_stop_timing();
    longint    s;
    longint    f;
    longint    w;
    longint    r;
    longint    a;
    longint    due;
    nb_apb_txn txn;
    start(0, 80);
    env.write(RegIntEnable, 32'h40);
    irq_clear();

    // a STOP in a read cycle captures the event of that read
    s = clear_slot(now_slot() + 8, 50);
    capture(s, s + 30, 0, SpyArm);
    due = slot_cycle(s + 30) + LatencySpec;
    status_at(due - 1, 4'h0, "last cycle before stopped, STOP in a read cycle");
    irq_rise_check(due + 1, 0, "SPY_STOPPED after a STOP in a read cycle");
    ring_check(30, s + 1, s + 30, "STOP in a read cycle");
    spy_readout(28, 2, 100);

    // a STOP in phase 2, with READ refused in the cycle before stopped is set
    s = clear_slot(now_slot() + 8, 50);
    env.write(RegSpyStart, 19);
    env.write(RegSpyLen, 1);
    capture(s, s + 20, 2, SpyArm);
    due = slot_cycle(s + 20) + LatencySpec;
    access_done(1, RegSpyCtrl, SpyRead, due - 1, txn);
    env.check(txn.err, "READ accepted in the cycle before stopped is set");
    irq_rise_check(due + 1, 0, "SPY_STOPPED after a STOP in phase 2");
    ring_check(20, s + 1, s + 20, "STOP in phase 2");

    // READ set up in the last cycle before stopped and completing as it is set: refused
    s = clear_slot(now_slot() + 8, 50);
    capture(s, s + 20, 1, SpyArm);
    due = slot_cycle(s + 20) + LatencySpec;
    access_done(1, RegSpyCtrl, SpyRead, due, txn);
    env.check(txn.err, "READ set up in the cycle before stopped is set: accepted");
    irq_rise_check(due + 1, 0, "SPY_STOPPED with a refused READ in its cycle");
    ring_check(20, s + 1, s + 20, "STOP in phase 1, READ refused");

    // a STOP in phase 1, with READ set up in the cycle stopped is set, the newest entry included
    s = clear_slot(now_slot() + 8, 50);
    capture(s, s + 20, 1, SpyArm);
    due = slot_cycle(s + 20) + LatencySpec;
    command_done(SpyRead, due + 1, "READ set up as stopped is set");
    readout_wait("readout of the newest entry");
    irq_rise_check(due + 1, 0, "SPY_STOPPED with a READ set up in its cycle");
    ring_check(20, s + 1, s + 20, "STOP in phase 1");

    // a STOP in phase 3 does not capture the read of the next cycle
    s = clear_slot(now_slot() + 8, 50);
    capture(s, s + 20, 3, SpyArm);
    due = slot_cycle(s + 20) + LatencySpec;
    status_at(due - 1, 4'h0, "last cycle before stopped, STOP in phase 3");
    irq_rise_check(due + 1, 0, "SPY_STOPPED after a STOP in phase 3");
    ring_check(20, s + 1, s + 20, "STOP in phase 3");

    // a second STOP in the drain does nothing, although its own two cycles end later
    s = clear_slot(now_slot() + 8, 50);
    capture(s, s + 20, 0, SpyArm);
    due = slot_cycle(s + 20) + LatencySpec;
    command_done(SpyStop, due - 1, "STOP in the drain");
    status_at(due, 4'h2, "stopped after a STOP in the drain");
    irq_rise_check(due + 1, 0, "SPY_STOPPED after a STOP in the drain");

    // stop on error, with PLAY set up in the last cycle before stopped: refused
    f = clear_slot(now_slot() + 12, 50) + 25;
    fault_at(f, 0, FaultMisalign);
    env.write(RegSpyStart, 19);
    env.write(RegSpyLen, 1);
    command_done(SpyArm | SpyStopOnError, slot_cycle(f - 20) + 1, "ARM with STOP_ON_ERROR");
    due = slot_cycle(f) + LatencySpec;
    access_done(1, RegSpyCtrl, SpyPlay | SpyStopOnError, due, txn);
    env.check(txn.err, "PLAY set up in the cycle before stopped is set: accepted");
    irq_rise_check(due + 1, 0, "SPY_STOPPED after an errored event, PLAY refused");
    ring_check(20, f - 19, f, "stop on error, PLAY refused");

    // stop on error, with PLAY set up in the cycle stopped is set
    f = clear_slot(now_slot() + 12, 50) + 25;
    fault_at(f, 0, FaultMisalign);
    command_done(SpyArm | SpyStopOnError, slot_cycle(f - 20) + 1, "ARM with STOP_ON_ERROR");
    due = slot_cycle(f) + LatencySpec;
    command_done(SpyPlay | SpyStopOnError, due + 1, "PLAY set up as stopped is set");
    playback_wait("playback of the errored entry");
    irq_rise_check(due + 1, 0, "SPY_STOPPED after an errored event");
    ring_check(20, f - 19, f, "stop on error");
    env.check(env.spy_ring[19].error, "the last entry of a stop on error is not errored");

    // A STOP in a quiet window one cycle before r + L: the second cycle after it is later. The
    // last event captured is the one before the window.
    w = window_start(now_slot() + 40);
    r = slot_cycle(w - 1);
    a = r + LatencySpec - 1;
    command_done(SpyArm, slot_cycle(w - 30) + 1, "ARM before a window");
    command_done(SpyStop, a, "STOP after r + L - 2");
    status_at(a + 1, 4'h0, "cycle r + L, STOP one cycle before it");
    irq_rise_check(a + 3, 0, "SPY_STOPPED two cycles after a late STOP");
    ring_check(29, w - 29, w - 1, "STOP in a window");

    // a STOP three cycles before r + L: r + L is later by one
    w = window_start(now_slot() + 40);
    r = slot_cycle(w - 1);
    a = r + LatencySpec - 3;
    command_done(SpyArm, slot_cycle(w - 30) + 1, "ARM before a window");
    command_done(SpyStop, a, "STOP at r + L - 3");
    status_at(r + LatencySpec - 1, 4'h0, "cycle r + L - 1, STOP three cycles before r + L");
    status_at(r + LatencySpec + 1, 4'h2, "stopped after r + L");
    irq_rise_check(r + LatencySpec + 1, 0, "SPY_STOPPED at r + L + 1");

    // nothing captured: ARM and STOP in a window
    w = window_start(now_slot() + 20);
    command_done(SpyArm, slot_cycle(w + 10) + 1, "ARM in a window");
    a = slot_cycle(w + 30) + 2;
    command_done(SpyStop, a, "STOP of an empty capture");
    status_at(a + 1, 4'h0, "the cycle after the STOP of an empty capture");
    irq_rise_check(a + 3, 0, "SPY_STOPPED after an empty capture");
    ring_check(0, 0, 0, "empty capture");
    env.refused(1, RegSpyCtrl, SpyRead);
    finish();
    env.check(env.board.replayed == 1, $sformatf("%0d replayed decisions", env.board.replayed));
  endtask

  // An ARM after the stop and before stopped abandons the capture. Its new capture is read out
  // whole, so a decision of the abandoned capture stored in the ring shows as a wrong entry.
  task arm_in_drain(longint arm_done, string what);
    longint first;
    longint stop_slot;
    int     stops;
    int     entries;
    stops = env.spy_stopped_cycles.size();
    command_done(SpyArm, arm_done, what);
    first = (arm_done - env.base) / 4 + 1;
    env.wait_cycles(2 * LatencySpec);
    env.check(irq_rises.size() == 0 && env.spy_stopped_cycles.size() == stops, $sformatf(
              "%s: SPY_STOPPED raised for the abandoned capture", what));
    env.read_check(RegSpyFirst, 0, 32'h1FF, {what, ": SPY_FIRST"});
    env.read_check(RegSpyStatus, 32'h1, 32'hF, {what, ": SPY_STATUS"});
    stop_slot = now_slot() + 6;
    command_done(SpyStop, slot_cycle(stop_slot) + 1, {what, ": STOP of the new capture"});
    spy_stopped_wait(400, {what, ": stop of the new capture"});
    irq_rise_check(slot_cycle(stop_slot) + LatencySpec + 1, 0, {what, ": SPY_STOPPED"});
    entries = int'(stop_slot - first + 1);
    ring_check(entries, first, stop_slot, {what, ": new capture"});
    spy_readout(0, entries, 70);
  endtask

  task spy_arm_drain();
    longint s;
    longint f;
    longint due;
    start(0, 80);
    env.write(RegIntEnable, 32'h40);
    irq_clear();

    // ARM in the last cycle before stopped would be set
    s = clear_slot(now_slot() + 8, 80);
    capture(s, s + 20, 0, SpyArm);
    due = slot_cycle(s + 20) + LatencySpec;
    arm_in_drain(due - 1, "ARM in the last drain cycle");

    // ARM two cycles after the STOP, with every decision of the capture still in flight
    s = clear_slot(now_slot() + 8, 80);
    capture(s, s + 20, 0, SpyArm);
    arm_in_drain(slot_cycle(s + 20) + 2, "ARM right after the STOP");

    // ARM in the drain of a stop on error
    f = clear_slot(now_slot() + 12, 80) + 25;
    fault_at(f, 0, FaultMisalign);
    command_done(SpyArm | SpyStopOnError, slot_cycle(f - 20) + 1, "ARM with STOP_ON_ERROR");
    arm_in_drain(slot_cycle(f) + LatencySpec / 2, "ARM after an errored event");

    // ARM in the cycle stopped is set: SPY_STOPPED is raised and the new capture starts at 0
    s = clear_slot(now_slot() + 8, 80);
    capture(s, s + 20, 0, SpyArm);
    due = slot_cycle(s + 20) + LatencySpec;
    command_done(SpyArm, due, "ARM as stopped is set");
    irq_rise_check(due + 1, 0, "SPY_STOPPED with an ARM in its cycle");
    env.read_check(RegSpyFirst, 0, 32'h1FF, "SPY_FIRST after an ARM as stopped is set");
    env.read_check(RegSpyStatus, 32'h1, 32'hF, "SPY_STATUS after an ARM as stopped is set");
    s = now_slot() + 6;
    command_done(SpyStop, slot_cycle(s) + 1, "STOP after an ARM as stopped is set");
    spy_stopped_wait(400, "stop after an ARM as stopped is set");
    irq_rise_check(slot_cycle(s) + LatencySpec + 1, 0, "SPY_STOPPED of the capture after it");
    ring_check(int'(s - (due - env.base) / 4), (due - env.base) / 4 + 1, s,
               "capture after an ARM as stopped is set");
    spy_readout(0, env.spy_ring.size(), 100);
    finish();
  endtask

  // every ARM starts the ring at index 0, so the oldest entry sits at the count modulo 512
  task ring_stop(int events, string what);
    while (env.spy_total < events) env.wait_cycles(4);
    command_at(RegSpyCtrl, SpyStop, now_slot() + 4, 1);
    spy_stopped_wait(400, what);
  endtask

  task spy_ring_restart();
    int first_total;
    int total;
    start(0, 80);
    env.write(RegIntEnable, 32'h00);

    // a first capture that wraps
    command_at(RegSpyCtrl, SpyArm, clear_slot(now_slot() + 8, 1), 1);
    ring_stop(700, "first capture");
    first_total = env.spy_total;
    env.check(first_total > SpyDepth && first_total % SpyDepth != 0, $sformatf(
              "%0d events in the first capture", first_total));
    env.read_check(RegSpyFirst, first_total % SpyDepth, 32'h1FF, "SPY_FIRST after 700 events");
    env.read_check(RegSpyStatus, SpyDepth << 16, 32'h03FF_0000, "entries after 700 events");
    spy_readout(SpyDepth - 4, 8, 100);

    // a rearm starts at index 0, so a second wrap leaves the oldest at its own count
    command_at(RegSpyCtrl, SpyArm, now_slot() + 6, 1);
    env.read_check(RegSpyFirst, 0, 32'h1FF, "SPY_FIRST after the second ARM");
    env.read_check(RegSpyStatus, 32'h1, 32'hF, "SPY_STATUS after the second ARM");
    ring_stop(540, "second capture");
    total = env.spy_total;
    env.check(total > SpyDepth && (first_total + total) % SpyDepth != total % SpyDepth, $sformatf(
              "%0d events in the second capture", total));
    env.read_check(RegSpyFirst, total % SpyDepth, 32'h1FF, "SPY_FIRST after the second capture");
    spy_readout(0, 20, 100);
    spy_readout(SpyDepth - 12, 20, 60);

    // an ARM while a wrapped capture runs
    command_at(RegSpyCtrl, SpyArm, now_slot() + 6, 1);
    while (env.spy_total <= SpyDepth + 30) env.wait_cycles(4);
    env.check(env.spy_capturing, "third capture not running");
    command_at(RegSpyCtrl, SpyArm, now_slot() + 6, 1);
    env.read_check(RegSpyFirst, 0, 32'h1FF, "SPY_FIRST after an ARM in a wrapped capture");
    ring_stop(100, "fourth capture");
    total = env.spy_total;
    env.check(total < SpyDepth, $sformatf("%0d events in the fourth capture", total));
    env.read_check(RegSpyFirst, 0, 32'h1FF, "SPY_FIRST after the fourth capture");
    env.read_check(RegSpyStatus, total << 16, 32'h03FF_0000, "entries of the fourth capture");
    spy_readout(total - 10, 20, 100);
    finish();
  endtask

  // the last readout beat held back and let go in the given cycle, returning in the cycle before
  task readout_last_beat(longint release_cycle);
    while (env.spy_beats.size() > 1) env.wait_cycles(1);
    env.check(env.cycle < release_cycle - 4, "last beat reached too late");
    wait (env.cycle >= release_cycle - 1);
    env.check(env.bus.spy_tvalid === 1'b1 && env.spy_beats.size() == 1,
              "the last beat is not waiting");
    env.spy_last_held = 0;
  endtask

  // reading and playing clear in the cycle after the last beat or the last entry's read, and
  // SPY_DONE follows one cycle later
  task spy_status_end();
    longint s;
    longint a;
    longint p;
    longint last;
    longint release_cycle;
    start(0, 80);
    env.write(RegIntEnable, 32'h80);
    irq_clear();
    s = clear_slot(now_slot() + 8, 50);
    capture(s, s + 30, 1, SpyArm);
    spy_stopped_wait(400, "capture stop");
    irq_clear();

    // readouts: the status sampled in the cycle of the last beat, then in the cycle after
    for (int k = 0; k < 2; k++) begin
      env.write(RegSpyStart, 4);
      env.write(RegSpyLen, 2);
      env.spy_last_held = 1;
      env.write(RegSpyCtrl, SpyRead);
      a = env.cycle;
      status_at(a + 1, 4'h6, "reading in the cycle after the READ");
      release_cycle = env.cycle + 2 * SpyBeats + 20;
      readout_last_beat(release_cycle);
      if (k == 0) status_at(release_cycle, 4'h6, "reading in the cycle of the last beat");
      else status_at(release_cycle + 1, 4'h2, "reading cleared after the last beat");
      env.check(
          env.spy_beats.size() == 0 && env.spy_read_clear < 0 &&
                    env.spy_done_cycles[$] == release_cycle + 2,
          "the last beat did not go in the planned cycle");
      irq_rise_check(release_cycle + 2, 1, "SPY_DONE after a readout");
    end

    // playbacks of three entries: the status in the read cycle of the last entry, and after it
    for (int k = 0; k < 2; k++) begin
      env.write(RegSpyStart, 10);
      env.write(RegSpyLen, 3);
      p = clear_slot(now_slot() + 8, 10);
      command_done(SpyPlay, slot_cycle(p) + 1, "PLAY");
      status_at(slot_cycle(p) + 2, 4'hA, "playing in the cycle after the PLAY");
      last = slot_cycle(p + 4);
      if (k == 0) status_at(last, 4'hA, "playing in the read cycle of the last entry");
      else status_at(last + 1, 4'h2, "playing cleared after the last entry");
      irq_rise_check(last + 2, 1, "SPY_DONE after a playback");
    end

    // a STOP in phase 2 ends a playback, and a STOP in the read of its last entry ends it once
    env.write(RegSpyStart, 0);
    env.write(RegSpyLen, 20);
    p = clear_slot(now_slot() + 8, 30);
    command_done(SpyPlay, slot_cycle(p) + 1, "PLAY");
    a = slot_cycle(p + 8) + 2;
    command_done(SpyStop, a, "STOP of a playback");
    status_at(a + 1, 4'h2, "playing cleared after the STOP");
    irq_rise_check(a + 2, 1, "SPY_DONE after a STOP");
    env.write(RegSpyLen, 4);
    p = clear_slot(now_slot() + 8, 10);
    command_done(SpyPlay, slot_cycle(p) + 1, "PLAY");
    last = slot_cycle(p + 5);
    command_done(SpyStop, last, "STOP in the read of the last entry");
    status_at(last + 1, 4'h2, "playing cleared after the last entry and a STOP");
    irq_rise_check(last + 2, 1, "SPY_DONE once after a STOP at the last entry");
    finish();
    env.check(env.board.replayed == 3 + 3 + 7 + 4, $sformatf(
              "%0d replayed decisions", env.board.replayed));
    env.check(env.spy_beats_checked == 2 * 2 * SpyBeats, $sformatf(
              "%0d spy beats", env.spy_beats_checked));
  endtask

  // the slots that replay length entries from the first, skipping quiet slots
  function void replay_slots(longint first, int length, ref longint slots[$]);
    slots.delete();
    for (longint slot = first; slots.size() < length; slot++)
    if (!quiet(slot)) slots.push_back(slot);
  endfunction

  // every replayed decision in its slot, with the crossing of that slot and the captured decision
  task replay_check(longint slots[$], int entry_start, longint restart, string what);
    int quiet_seen;
    foreach (slots[j]) begin
      spy_entry_t entry;
      observed_t  seen;
      entry = env.spy_ring[entry_start+j];
      if (!env.board.kept.exists(slots[j])) begin
        env.fail($sformatf(
                 "%s: no decision in slot %0d for entry %0d", what, slots[j], entry_start + j));
        continue;
      end
      seen = env.board.kept[slots[j]];
      env.check(seen.playback === 1'b1 && seen.crossing === 12'(crossing_of(slots[j]
                )) && seen.word === entry.word && seen.accept === entry.accept &&
                    seen.error === entry.error && seen.epoch === entry.epoch,
                $sformatf(
                "%s: slot %0d crossing %0d playback %b word %08h, expected entry %0d crossing %0d word %08h",
                what,
                slots[j],
                seen.crossing,
                seen.playback,
                seen.word,
                entry_start + j,
                crossing_of(
                    slots[j]
                ),
                entry.word
                ));
    end
    env.check(slots[0] < restart && slots[$] > restart, $sformatf(
              "%s: the playback does not cross the restart in slot %0d", what, restart));
    env.check(env.board.kept.exists(restart
              ) && env.board.kept[restart].crossing === 12'd0 &&
                  env.board.kept[restart].playback === 1'b1,
              $sformatf(
              "%s: no replayed decision with crossing 0 in the restart slot %0d", what, restart));
    quiet_seen = 0;
    for (longint slot = restart; slot < slots[$]; slot++) begin
      if (!quiet(slot)) continue;
      quiet_seen++;
      env.check(!env.board.kept.exists(slot), $sformatf(
                "%s: decision in slot %0d of the new quiet window", what, slot));
    end
    env.check(quiet_seen == quiet_length, $sformatf(
              "%s: %0d quiet slots after the restart", what, quiet_seen));
  endtask

  // a resync restart in mid-playback, by the pin and by CTRL.RESYNC
  task spy_play_resync();
    longint slots    [$];
    longint p;
    longint q;
    longint last;
    int     length;
    int     replayed;
    start(3, 80);
    env.write(RegIntEnable, 32'h80);
    irq_clear();
    length = 60;

    // a capture of 100 events with no commit after it
    p = clear_slot(now_slot() + 8, 110);
    capture(p, p + 100, 1, SpyArm);
    spy_stopped_wait(400, "capture stop");
    env.check(!nbm_spy_committed() && env.spy_ring.size() == 100, "capture for the playbacks");

    // pin resync: 20 entries before the restart, 3 after it, then the new window
    env.write(RegSpyStart, 10);
    env.write(RegSpyLen, length);
    p = clear_slot(now_slot() + 12, 30);
    q = p + 2 + 20;
    env.check(model_tests.resync_at(slot_cycle(q) - env.resync_delay - 2) == q,
              "pin resync does not restart in the planned slot");
    restarts.push_back(q);
    replay_slots(p + 2, length, slots);
    command_done(SpyPlay, slot_cycle(p) + 1, "PLAY before a pin resync");
    last = slot_cycle(slots[$]);
    wait (env.cycle >= slot_cycle(q));
    env.check(env.play_active, "playback not running at the pin resync restart");
    status_at(last, 4'hA, "playing in the read cycle of the last entry after a pin resync");
    irq_rise_check(last + 2, 1, "SPY_DONE after a playback across a pin resync");
    env.wait_cycles(4 * LatencySpec);
    replay_check(slots, 10, q, "pin resync");
    replayed = env.board.replayed;

    // CTRL.RESYNC: the restart falls after the tenth entry
    env.write(RegSpyStart, 30);
    p = clear_slot(now_slot() + 12, 30);
    q = p + 2 + 10;
    restarts.push_back(q);
    env.upstream_restarts.push_back(q);
    replay_slots(p + 2, length, slots);
    command_done(SpyPlay, slot_cycle(p) + 1, "PLAY before CTRL.RESYNC");
    command_at(RegCtrl, CtrlEnable | CtrlResync, q - 6, 1);
    env.check(env.play_active && env.restart_slot == q, $sformatf(
              "CTRL.RESYNC in the playback restarts at slot %0d", env.restart_slot));
    last = slot_cycle(slots[$]);
    irq_rise_check(last + 2, 1, "SPY_DONE after a playback across CTRL.RESYNC");
    env.wait_cycles(4 * LatencySpec);
    replay_check(slots, 30, q, "CTRL.RESYNC");
    finish();
    env.check(env.board.replayed == 2 * length && replayed == length, $sformatf(
              "%0d replayed decisions", env.board.replayed));
  endtask
endclass
