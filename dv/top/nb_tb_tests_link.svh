// link alignment, resync and register tests at the top level
class nb_link_tests extends nb_tests;
  int injected[fault_e];
  int expected_errored[longint];
  int resyncs;
  int all_link_slots;

  function new(nb_env env);
    super.new(env);
  endfunction

  task run_link(string name);
    case (name)
      "uc3_random": uc3_random();
      "uc3_tower":  uc3_tower();
      "spy_start":  spy_start();
      "mon_stop":   mon_stop();
      default: begin
        $display("TEST FAILED: unknown link test %s", name);
        $fatal(1, "unknown test");
      end
    endcase
  endtask

  // the slots a fault errors: a late record also lands in the next slot, whose own is not sent
  function void plan_fault(longint slot, int link, fault_e kind);
    fault_at(slot, link, kind);
    expected_errored[slot] = 1;
    if (kind == FaultLate) expected_errored[slot+1] = 1;
    if (injected.exists(kind)) injected[kind]++;
    else injected[kind] = 1;
  endfunction

  // With RESYNC_DELAY at 20, a resync in phase 1 or 2 of slot k flags the record in progress on
  // every link, which is the one for slot k + 1 + lead, and restarts the numbering at slot k + 6.
  function longint plan_resync(longint k);
    for (int l = 0; l < TbLinks; l++) expected_errored[k+1+env.lead[l]] = 1;
    env.upstream_restarts.push_back(k + 6);
    resyncs++;
    return k + 6;
  endfunction

  // no fault near another on the same link, near a resync, or near the quiet window
  function bit fault_free(longint slot, int link, longint keep_out[$]);
    int crossing;
    crossing = env.upstream_crossing(slot);
    if (crossing < env.quiet_len + 10 || crossing > env.orbit_len - 10) return 0;
    foreach (keep_out[i]) if (slot > keep_out[i] - 10 && slot < keep_out[i] + 12) return 0;
    for (longint near = slot - 2; near <= slot + 2; near++) begin
      if (env.faults.exists(4 * near + link)) return 0;
    end
    return 1;
  endfunction

  // the events the model errored are exactly the planned ones
  function void check_errored_slots(string what);
    int missing;
    int extra;
    foreach (expected_errored[slot]) begin
      if (env.errored_slots.exists(slot)) continue;
      missing++;
      if (missing <= 5)
        env.fail($sformatf("%s: slot %0d was planned errored and read clean", what, slot));
    end
    foreach (env.errored_slots[slot]) begin
      if (expected_errored.exists(slot)) continue;
      extra++;
      if (extra <= 5)
        env.fail($sformatf(
                 "%s: slot %0d errored (cause 0x%02h) with no fault planned",
                 what,
                 slot,
                 env.errored_slots[slot]
                 ));
    end
    env.check(missing == 0 && extra == 0, $sformatf(
              "%s: %0d planned errored events read clean, %0d unplanned errored events",
              what,
              missing,
              extra
              ));
    $display("%s: %0d errored events, exactly the %0d planned", what, env.errored_slots.num(),
             expected_errored.num());
  endfunction

  task restart_check(longint slot);
    wait (env.cycle >= env.base + 4 * slot - 3);
    env.check(env.restart_slot == slot, $sformatf(
              "restart scheduled at slot %0d, planned %0d", env.restart_slot, slot));
  endtask

  task link_status_check();
    for (int l = 0; l < TbLinks; l++) begin
      env.read_check(RegLinkStatus + 12'(4 * l), env.link_status(l), 32'h371F, $sformatf(
                     "LINK_STATUS %0d", l));
      env.read_check(RegLinkErrors + 12'(4 * l), env.link_errors(l), 32'hFFFF_FFFF, $sformatf(
                     "LINK_ERRORS %0d", l));
    end
  endtask

  task summary_check(bit [5:0] causes_expected);
    string names[6] = '{"framing", "missing", "late", "misaligned", "resync", "model"};
    print_summary();
    $display("%0d resyncs, %0d slots with a fault on every link", resyncs, all_link_slots);
    foreach (injected[kind]) $display("  %0d faults of kind %s", injected[kind], kind.name());
    env.check(injected.num() == 7, $sformatf("%0d of 7 fault kinds injected", injected.num()));
    for (int c = 0; c < 6; c++)
      if (causes_expected[c])
        env.check(env.cause_count[c] != 0, $sformatf("no event with the %s cause", names[c]));
  endtask

  // use case 3 with random faults on single links and on all links at once, and resyncs in
  // mid-event, over four orbits at full rate
  task uc3_random();
    fault_e kinds[7] = '{
        FaultAbsent,
        FaultMisalign,
        FaultSkipBeat,
        FaultLate,
        FaultBeatOrder,
        FaultBeatId,
        FaultNoLast
    };
    longint resync_slots[$] = '{700, 1900, 3150};
    longint restarts[$];
    longint keep_out[$];
    int orbits = 4;
    reset_block(0);
    timing(1001, 0, 90, 0, 4'hF);
    env.load_sine();
    menu_models = '{case_model("ens_rand_4.hex")};
    decision_setup(1);
    env.load_model(menu_models[0]);
    env.lead = '{2, 0, 1, 0};
    env.send_links = 4'hF;
    env.first_slot = 90;
    env.last_slot = orbits * 1001 + 200;

    foreach (resync_slots[i]) begin
      restarts.push_back(plan_resync(resync_slots[i]));
      keep_out.push_back(resync_slots[i]);
      keep_out.push_back(restarts[i]);
    end
    for (longint slot = 120; slot < env.last_slot - 60; slot++) begin
      if (env.rng.chance(2)) begin
        bit free;
        free = 1;
        for (int l = 0; l < TbLinks; l++) free &= fault_free(slot, l, keep_out);
        if (!free) continue;
        for (int l = 0; l < TbLinks; l++) plan_fault(slot, l, kinds[env.rng.below(7)]);
        all_link_slots++;
        continue;
      end
      if (env.rng.chance(5)) begin
        int link;
        link = env.rng.below(TbLinks);
        if (fault_free(slot, link, keep_out)) plan_fault(slot, link, kinds[env.rng.below(7)]);
      end
    end

    env.start_run(0, 1);
    // resyncs by the pin in phase 1, and by CTRL.RESYNC completing in phase 1
    env.resync.pulses.push_back(env.base + 4 * resync_slots[0] + 1);
    env.resync.pulses.push_back(env.base + 4 * resync_slots[2] + 1);
    restart_check(restarts[0]);
    command_at(RegCtrl, CtrlEnable | CtrlResync, resync_slots[1], 1);
    restart_check(restarts[1]);
    restart_check(restarts[2]);
    wait (env.cycle >= env.base + 4 * (env.last_slot - 10));
    link_status_check();
    env.stop_run();
    env.drain();
    summary_check(6'b011111);
    env.check(resyncs > 0 && all_link_slots > 0, "no resync or no fault on every link");
    env.check(env.total_events == env.sent_events, $sformatf(
              "%0d events read, %0d sent", env.total_events, env.sent_events));
    check_errored_slots("uc3_random");
    counters_check();
    check_latency();
    check_accepts();
  endtask

  // use case 3 in the tower build: each fault kind, a resync by the pin and one by CTRL.RESYNC
  // in mid-event, then the same faults again in the new numbering
  task uc3_tower();
    fault_e kinds[7] = '{
        FaultMisalign,
        FaultSkipBeat,
        FaultLate,
        FaultBeatOrder,
        FaultAbsent,
        FaultNoLast,
        FaultBeatId
    };
    longint pin_slot = 330;
    longint register_slot = 760;
    longint restarts[2];
    if (TbBuild != BuildTower) begin
      env.fail("uc3_tower runs in the tower build");
      return;
    end
    reset_block(2);
    // the field alone is checked against the minimum
    env.refused(1, RegResyncDelay, ResyncDelayMin - 1);
    env.refused(1, RegResyncDelay, 32'h100);
    env.write(RegResyncDelay, 32'h100 | ResyncDelayMin);
    env.read_check(RegResyncDelay, ResyncDelayMin, 32'hFFFF_FFFF, "RESYNC_DELAY at its minimum");
    timing(500, 0, 80, 0, 4'h1);
    env.write(RegDefaultWord, 32'hA5C3_0F96);
    env.write(RegDefaultAccept, 1);
    menu_models = '{case_model("ens_twr_1.hex")};
    env.write(RegMask, 0);
    env.write(RegVeto, rare_veto(0));
    for (int a = 0; a < 32; a++) env.post(RegPrescale + 12'(4 * a), 1);
    env.wait_apb_idle();
    env.write(RegIntEnable, 32'h1F);
    env.load_model(menu_models[0]);
    env.lead = '{0, 0, 0, 0};
    env.send_links = 4'h1;
    env.first_slot = 80;
    env.last_slot = 3 * 500 + 150;

    restarts[0] = plan_resync(pin_slot);
    restarts[1] = plan_resync(register_slot);
    foreach (kinds[k]) begin
      plan_fault(120 + 25 * k, 0, kinds[k]);
      plan_fault(restarts[0] + 120 + 25 * k, 0, kinds[k]);
      plan_fault(restarts[1] + 150 + 30 * k, 0, kinds[k]);
    end

    env.start_run(1, 1);
    env.resync.pulses.push_back(env.base + 4 * pin_slot + 1);
    restart_check(restarts[0]);
    command_at(RegCtrl, CtrlEnable | CtrlResync, register_slot, 2);
    restart_check(restarts[1]);
    wait (env.cycle >= env.base + 4 * (env.last_slot - 10));
    link_status_check();
    env.stop_run();
    env.drain();
    summary_check(6'b011111);
    env.check(env.total_events == env.sent_events, $sformatf(
              "%0d events read, %0d sent", env.total_events, env.sent_events));
    check_errored_slots("uc3_tower");
    counters_check();
    check_latency();
    check_accepts();
  endtask

  // SPY_START holds bits 8:0 and reads 0 above them, and a readout starts where it points
  task spy_start();
    bit [31:0] values[$] = '{
        32'h0000_01FF,
        32'hFFFF_FFFF,
        32'h0000_0155,
        32'hFFFF_FE00,
        32'h0000_00AA,
        32'h8000_0100,
        32'h0000_0200,
        32'h0000_0000
    };
    int entries;
    reset_block(0);
    env.read_check(RegSpyStart, 0, 32'hFFFF_FFFF, "SPY_START after reset");
    for (int i = 0; i < 8; i++) values.push_back(env.rng.word());
    env.write(RegSpyLen, 32'h0000_0123);
    foreach (values[i]) begin
      env.write(RegSpyStart, values[i]);
      env.read_check(RegSpyStart, values[i] & 32'h1FF, 32'hFFFF_FFFF, $sformatf(
                     "SPY_START after writing 0x%08h", values[i]));
      env.read_check(RegSpyLen, 32'h123, 32'hFFFF_FFFF, "SPY_LEN beside SPY_START");
    end

    // a capture with no model loaded, so every event carries the model cause
    timing(400, 0, 80, 0, LinkEnAll);
    env.lead = '{0, 1, 0, 2};
    env.send_links = 4'hF;
    env.first_slot = 80;
    env.last_slot = 260;
    env.start_run(0, 0);
    command_at(RegSpyCtrl, SpyArm, 100, 2);
    command_at(RegSpyCtrl, SpyStop, 160, 2);
    spy_stopped_wait(400, "capture stop");
    entries = env.spy_ring.size();
    env.check(entries == 60, $sformatf("%0d entries captured", entries));

    // the range starts 13 entries after the oldest, whatever the reserved bits say
    env.write(RegSpyStart, 32'hFFFF_FE0D);
    env.write(RegSpyLen, 7);
    env.read_check(RegSpyStart, 13, 32'hFFFF_FFFF, "SPY_START of the readout");
    env.write(RegSpyCtrl, SpyRead);
    env.check(env.spy_reading, "readout was refused");
    while (env.spy_beats.size() != 0 && env.cycle < env.watchdog) env.wait_cycles(1);
    poll(RegSpyStatus, 2, 0, 100, "readout end");
    env.check(env.spy_beats_checked == 7 * SpyBeats, $sformatf(
              "%0d readout beats checked", env.spy_beats_checked));
    env.read_check(RegSpyStart, 13, 32'hFFFF_FFFF, "SPY_START after the readout");
    env.stop_run();
    env.drain();
    print_summary();
    counters_check();
  endtask

  // MON_WINDOW = 0 stops the monitor at the next window start, a restart while stopped takes no
  // snapshot, and a length written while stopped starts at the next orbit start
  task mon_stop();
    int                    orbit_slots = 200;
    longint                restart;
    longint                resume;
    int                    stopped_snaps;
    bit             [31:0] data;
    bit             [31:0] held              [bit [11:0]];
    nb_mon_snapshot        last;
    reset_block(0);
    timing(orbit_slots, 0, 80, 0, LinkEnAll);
    env.load_sine();
    decision_setup(1);
    env.write(RegIntEnable, 32'hFF);
    env.write(RegMonWindow, 1);
    env.load_model(case_model("ens_rand_3.hex"));
    env.lead = '{1, 0, 0, 2};
    env.send_links = 4'hF;
    env.first_slot = 80;
    restart = 5 * orbit_slots + 50;
    resume = restart + 2 * orbit_slots;
    env.last_slot = resume + 4 * orbit_slots + 150;
    env.upstream_restarts.push_back(restart);
    for (longint slot = 300; slot < env.last_slot - 20; slot += 37)
      if (env.upstream_crossing(slot) > 90) fault_at(slot, int'(slot % 4), FaultSkipBeat);
    env.start_run(0, 1);
    mon_run = 1;
    fork
      mon_checker();
    join_none

    // the window of orbit 2 still ends with its snapshot, then the monitor stops
    wait (env.cycle >= env.base + 4 * (2 * orbit_slots + 100));
    env.write(RegMonWindow, 0);
    wait (env.cycle >= env.base + 4 * (3 * orbit_slots + 40));
    stopped_snaps = env.mon_snaps.size();
    env.check(stopped_snaps == 3, $sformatf("%0d snapshots before the stop", stopped_snaps));
    last = env.mon_snaps[stopped_snaps-1];
    while (mon_checked < stopped_snaps) env.wait_cycles(1);
    foreach (last.value[addr]) begin
      env.read(addr, data);
      held[addr] = data;
    end
    env.write(RegIntCause, 32'h20);

    // a restart while stopped, then a new length
    command_at(RegCtrl, CtrlEnable | CtrlResync, restart - 6, 1);
    env.check(env.restart_slot == restart, $sformatf(
              "CTRL.RESYNC restart at slot %0d", env.restart_slot));
    wait (env.cycle >= env.base + 4 * (resume - 150));
    env.write(RegMonWindow, 2);

    // stopped until the next orbit start: no snapshot, no cause, every register held
    wait (env.cycle >= env.base + 4 * (resume - 30));
    env.check(env.mon_snaps.size() == stopped_snaps, $sformatf(
              "%0d snapshots taken while stopped", env.mon_snaps.size() - stopped_snaps));
    foreach (held[addr])
      env.read_check(addr, held[addr], 32'hFFFF_FFFF, $sformatf(
                     "snapshot register 0x%03h while stopped", addr));
    env.read_check(RegIntCause, 0, 32'h20, "MON_SNAPSHOT while stopped");

    // the window from the orbit start counts its own events only
    wait (env.cycle >= env.base + 4 * (resume + 2 * orbit_slots + 60));
    env.check(env.mon_snaps.size() == stopped_snaps + 1, $sformatf(
              "%0d snapshots after the stop", env.mon_snaps.size() - stopped_snaps));
    if (env.mon_snaps.size() > stopped_snaps) begin
      nb_mon_snapshot resumed;
      resumed = env.mon_snaps[stopped_snaps];
      env.check(resumed.slot == resume + 2 * orbit_slots, $sformatf(
                "first window after the stop ended at slot %0d", resumed.slot));
      env.check(resumed.value[RegMonEvents] == 2 * (orbit_slots - 80), $sformatf(
                "%0d events in the first window after the stop, %0d sent",
                resumed.value[RegMonEvents],
                2 * (orbit_slots - 80)
                ));
      env.check(
          resumed.value[RegMonSeq] == last.value[RegMonSeq] + 1, $sformatf(
          "MON_SEQ %0d after the stop, %0d before", resumed.value[RegMonSeq], last.value[RegMonSeq]
          ));
    end
    wait (env.cycle >= env.base + 4 * (env.last_slot - 10));
    mon_run = 0;
    env.stop_run();
    env.drain();
    print_summary();
    $display("%0d snapshots taken, %0d compared", env.mon_snaps.size(), mon_checked);
    env.check(mon_checked == env.mon_snaps.size(), $sformatf(
              "%0d of %0d snapshots compared", mon_checked, env.mon_snaps.size()));
    check_latency();
    counters_check();
  endtask
endclass
