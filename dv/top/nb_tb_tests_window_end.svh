// MODEL_DATA and STATUS accesses next to the last cycle of a quiet window, for every way in which
// a window ends, with a commit waiting or copying
class nb_window_end_tests extends nb_model_change_tests;
  typedef enum int {
    EndClose,
    EndMeet,
    EndRestart,
    EndDisable
  } end_e;

  typedef enum int {
    AccessWrite,
    AccessRead,
    AccessStatus
  } access_e;

  // what a window end leaves: a copy up to its last cycle, a retry from the next cycle
  typedef struct {
    end_e   kind;
    bit     copy;
    bit     retry;
    longint last;
    string  what;
  } window_end_t;

  // shadow words as the test loaded them, and words that refused writes aimed at
  bit [31:0] loaded[int];
  int        aimed        [$];
  // MODEL_ADDR as the accesses that the rules accept move it
  int        address;
  int        planned;
  int        orbit_slots;
  int        cases_run;
  int        cases_failed;

  function new(nb_env env);
    super.new(env);
  endfunction

  static function bit owns(string name);
    return name inside {"window_end_wait", "window_end_copy", "model_addr_read"};
  endfunction

  task run_window_end(string name);
    case (name)
      "window_end_wait": window_end_wait();
      "window_end_copy": window_end_copy();
      "model_addr_read": model_addr_read();
      default: begin
        $display("TEST FAILED: unknown window end test %s", name);
        $fatal(1, "unknown test");
      end
    endcase
  endtask

  // shadow bookkeeping
  function void remember(nb_ensemble model);
    foreach (model.rows[i]) begin
      for (int w = 0; w < 16; w++) loaded[model.rows[i]<<4|w] = model.data[i][32*w+:32];
    end
  endfunction

  task load(nb_ensemble model);
    env.load_model(model);
    remember(model);
  endtask

  // a word of the cut rows, which every variant rewrites
  task aim();
    address = (RowCutBase + int'(env.rng.below(4))) << 4 | int'(env.rng.below(15));
    env.write(RegModelAddr, address);
  endtask

  // Words that refused writes aimed at, read back after the commit, hold what the test loaded.
  // The reads are answered because no commit waits.
  task aimed_check(string what);
    foreach (aimed[i]) begin
      nb_apb_txn txn = new();
      bit        refused;
      env.write(RegModelAddr, aimed[i]);
      txn.addr = RegModelData;
      env.apb.push(txn);
      shadow_answer(txn, what, refused);
      env.check(!refused && txn.rdata == loaded[aimed[i]], $sformatf(
                "%s: row %0d word %0d reads 0x%08h refused %0d after a refused write, loaded 0x%08h",
                what,
                aimed[i] >> 4,
                aimed[i] % 16,
                txn.rdata,
                refused,
                loaded[aimed[i]]
                ));
    end
    aimed.delete();
  endtask

  // runs
  task run_long(int phase);
    plan_clear();
    env.first_slot = 4;
    env.last_slot  = now_slot() + 200 * orbit_slots;
    traffic_everywhere(0, env.last_slot);
    env.start_run(phase, 0);
  endtask

  task stop();
    env.last_slot = now_slot() + 10;
    env.stop_run();
    env.drain();
  endtask

  // The orbit holds a copy, the load of a two-tree variant and a request after it. A first run
  // completes the first commit, so every later STATUS read has the model valid.
  task setup(int window_start, int window_len);
    orbit_slots = 4 * copy_slots() + 20;
    reset_block(0);
    timing(orbit_slots, window_start, window_len, 3, LinkEnAll);
    env.load_sine();
    decision_setup(1);
    env.write(RegIntEnable, 32'hFF);
    load(case_model(TbBuild == BuildTower ? "ens_twr_1.hex" : "ens_rand_2.hex"));
    env.lead = '{2, 1, 0, 3};
    env.send_links = LinkEnAll;
    env.first_slot = 4;
    env.last_slot = 2 * orbit_slots;
    traffic_everywhere(0, env.last_slot);
    env.start_run(0, 1);
    model_tests.wait_commits(1);
    stop();
    commit_expect(1, 0, 0, "first commit");
    cause_expect(1, 0, "first commit");
  endtask

  // outcomes
  function string end_name(end_e kind);
    case (kind)
      EndClose: return "close";
      EndMeet: return "meet";
      EndRestart: return "restart";
      default: return "ENABLE clear";
    endcase
  endfunction

  function string access_name(access_e access);
    case (access)
      AccessWrite: return "MODEL_DATA write";
      AccessRead: return "MODEL_DATA read";
      default: return "STATUS read";
    endcase
  endfunction

  function void verdict(window_end_t ends, access_e access, longint first, bit ok, string seen);
    string  ending;
    string  kind;
    string  state;
    string  label;
    longint distance;
    ending = end_name(ends.kind);
    kind   = access_name(access);
    state  = "commit waiting";
    if (ends.copy) state = "copy aborted";
    distance = first - ends.last;
    label = $sformatf(
        "%s end, %s, %s, first access cycle W%s%0d",
        ending,
        state,
        kind,
        distance < 0 ? "-" : "+",
        distance < 0 ? -distance : distance
    );
    cases_run++;
    if (ok) $display("window end case %s: %s ok", label, seen);
    else begin
      cases_failed++;
      $display("window end case %s: %s FAILED", label, seen);
    end
    env.check(ok, {ends.what, ": ", label, ": ", seen});
  endfunction

  // A copy runs in the cycles up to the window's last cycle W, and a retry from W + 1 when the
  // next window opens there. Writes are refused throughout, because the commit stays pending.
  function bit copying_in(window_end_t ends, longint at);
    return ends.copy && at <= ends.last || ends.retry && at > ends.last;
  endfunction

  // one placed access against the rules, with MODEL_ADDR in address before it
  function void judge(window_end_t ends, access_e access, nb_apb_txn txn);
    longint first;
    bit     refuse;
    bit     ok;
    first = txn.start_cycle + 1;
    if (access == AccessWrite) begin
      aimed.push_back(address);
      ok = txn.err;
      verdict(ends, access, first, ok, $sformatf("pslverr %0d, expected 1", txn.err));
      return;
    end
    if (access == AccessRead) begin
      refuse = copying_in(ends, first);
      ok = txn.err == refuse;
      if (refuse) ok = ok && txn.rdata == 0;
      else ok = ok && txn.rdata == loaded[address] && txn.rdata == txn.model_value;
      verdict(ends, access, first, ok, $sformatf(
              "pslverr %0d prdata 0x%08h, expected pslverr %0d prdata 0x%08h",
              txn.err,
              txn.rdata,
              refuse,
              refuse ? 32'h0 : loaded[address]
              ));
      if (!txn.err) address++;
      return;
    end
    status_judge(ends, txn);
  endfunction

  // STATUS is sampled in its setup cycle, and a retry that starts in W + 1 shows no copy there.
  function void status_judge(window_end_t ends, nb_apb_txn txn);
    longint        setup;
    bit     [31:0] expected;
    bit     [31:0] mask;
    bit     [31:0] bench;
    bit            kept;
    bit            scheduled;
    bit            ok;
    string         mark;
    setup = txn.start_cycle;
    mark  = "+";
    if (setup < ends.last) mark = "-";
    mask = 32'hFF1F;
    scheduled = (ends.kind == EndRestart || ends.kind == EndMeet && ends.copy) &&
        setup <= ends.last;
    expected = 32'h1 | 32'h2 | 32'(ends.copy && setup <= ends.last) << 2 | 32'h8 |
        32'(scheduled) << 4 | 32'(env.commit.dones % 256) << 8;
    kept = env.status_at(setup, bench);
    env.check(kept && (bench & mask) == (expected & mask), $sformatf(
              "%s: the testbench keeps STATUS 0x%08h for the setup cycle %0d, the rules 0x%08h",
              ends.what,
              bench & mask,
              setup,
              expected & mask
              ));
    ok = (txn.rdata & mask) == (expected & mask) && !txn.err;
    verdict(ends, AccessStatus, setup + 1, ok, $sformatf(
            "STATUS 0x%08h set up in W%s%0d, expected 0x%08h (mask 0x%04h)",
            txn.rdata,
            mark,
            setup >= ends.last ? setup - ends.last : ends.last - setup,
            expected & mask,
            mask
            ));
  endfunction

  // one access by its first access cycle, MODEL_ADDR checked after it
  task place(window_end_t ends, access_e access, longint first);
    nb_apb_txn txn;
    model_tests.access_at(access == AccessWrite, access == AccessStatus ? RegStatus : RegModelData,
                          env.rng.word(), access == AccessRead ? first + 1 : first, txn);
    judge(ends, access, txn);
    if (access != AccessStatus) model_addr_check(address, {ends.what, ": after the access"});
  endtask

  // first access cycles around W: W - 1, W and W + 1, and STATUS also set up in W + 1
  function void offsets(access_e access, ref int list[$]);
    list = '{-1, 0, 1};
    if (access == AccessStatus) list.push_back(2);
  endfunction

  // window ends
  // a window too short for the copy closes with the commit waiting
  task close_ends();
    access_e kinds[3] = '{AccessWrite, AccessRead, AccessStatus};
    foreach (kinds[k]) begin
      int list[$];
      offsets(kinds[k], list);
      foreach (list[i]) begin
        window_end_t ends;
        longint      closes;
        if (kinds[k] != AccessStatus) aim();
        closes = model_tests.window_opens(now_slot() + 8) + env.quiet_len;
        ends   = '{EndClose, 0, 0, slot_cycle(closes) - 1, $sformatf("close %0d", planned + 1)};
        place(ends, kinds[k], ends.last + list[i]);
        wait (env.cycle >= ends.last + 6);
        planned++;
        abort_expect(planned, 1, ends.what);
      end
    end
  endtask

  // a restart two slots into a window ends it, with the commit waiting or copying
  task restart_ends(bit copy);
    access_e kinds[3] = '{AccessWrite, AccessRead, AccessStatus};
    int offset;
    offset = model_tests.pulse_in_copy(100);
    if (copy && offset < 0) env.fail("the copy is too short for a restart inside it");
    foreach (kinds[k]) begin
      int list[$];
      offsets(kinds[k], list);
      foreach (list[i]) begin
        window_end_t ends;
        longint      opens;
        longint      restart;
        if (kinds[k] != AccessStatus) aim();
        opens = model_tests.window_opens(now_slot() + 12);
        if (copy) begin
          restart = model_tests.resync_at(slot_cycle(opens) + offset);
          env.check(restart == opens + (offset + env.resync_delay + 3) / 4, $sformatf(
                    "restart in slot %0d, the window opened in %0d", restart, opens));
        end else begin
          restart = opens + 2;
          restart_in(restart);
        end
        ends = '{
            EndRestart,
            copy,
            0,
            slot_cycle(restart) - 1,
            $sformatf("restart %0d", planned + 1)
        };
        place(ends, kinds[k], ends.last + list[i]);
        wait (env.cycle >= ends.last + 6);
        env.check(!copy || env.commit.copy_start == slot_cycle(opens), $sformatf(
                  "%s: the copy started in cycle %0d, the window opened in %0d",
                  ends.what,
                  env.commit.copy_start,
                  slot_cycle(
                      opens
                  )
                  ));
        planned++;
        abort_expect(planned, 1, ends.what);
      end
    end
  endtask

  // An access, the ENABLE clear whose access cycle is the window's last cycle W, and the access
  // again, back to back. The bus leaves W - 1 and W + 1 to the clear's own setup and to the
  // next setup, so the accesses sit at W - 2 (W - 3 for a read, whose wait state ends in W - 2)
  // and W + 2, and STATUS is set up in W - 3 and W + 1.
  task disable_ends(bit copy);
    access_e kinds[3] = '{AccessWrite, AccessRead, AccessStatus};
    foreach (kinds[k]) begin
      window_end_t ends;
      nb_apb_txn   txns  [3];
      longint      opens;
      longint      at;
      longint      setup;
      if (!env.enabled) run_long(k);
      if (kinds[k] != AccessStatus) aim();
      opens = model_tests.window_opens(now_slot());
      at = opens + 3;
      ends = '{EndDisable, copy, 0, slot_cycle(at) + 1, $sformatf("ENABLE clear %0d", planned + 1)};
      env.last_slot = at;
      setup = ends.last - (kinds[k] == AccessRead ? 4 : 3);
      env.check(env.cycle < setup - 12, $sformatf("%s: planned too late", ends.what));
      wait (env.cycle >= setup - 12);
      env.wait_apb_idle();
      wait (env.cycle >= setup - 1);
      foreach (txns[i]) begin
        txns[i] = new();
        txns[i].write = i == 1 || kinds[k] == AccessWrite;
        txns[i].addr = i == 1 ? RegCtrl : (kinds[k] == AccessStatus ? RegStatus : RegModelData);
        txns[i].data = i == 1 ? 0 : env.rng.word();
        txns[i].strb = 4'hF;
        env.apb.push(txns[i]);
      end
      wait (txns[2].done);
      env.check(
          txns[0].start_cycle == setup && txns[1].done_cycle == ends.last &&
                    txns[2].start_cycle == ends.last + 1 && !txns[1].err,
          $sformatf(
          "%s: setups in %0d and %0d, the clear done in %0d refused %0d, planned W %0d",
          ends.what,
          txns[0].start_cycle,
          txns[2].start_cycle,
          txns[1].done_cycle,
          txns[1].err,
          ends.last
          ));
      judge(ends, kinds[k], txns[0]);
      judge(ends, kinds[k], txns[2]);
      if (kinds[k] != AccessStatus) model_addr_check(address, {ends.what, ": after the accesses"});
      env.drain();
      planned++;
      abort_expect(planned, 1, ends.what);
    end
  endtask

  // A window over the whole orbit meets the next one at the orbit end. Each commit is requested
  // too late for a copy before the orbit end, aborts there and copies from crossing 0.
  task meet_wait_ends();
    access_e kinds[3] = '{AccessWrite, AccessRead, AccessStatus};
    foreach (kinds[k]) begin
      int list[$];
      offsets(kinds[k], list);
      foreach (list[i]) begin
        window_end_t ends;
        longint      closes;
        int          commits;
        commits = env.commit.dones;
        load(model_tests.variant(2));
        closes = (now_slot() / orbit_slots + 1) * orbit_slots;
        if (closes - copy_slots() + 1 < now_slot() + 8) closes += orbit_slots;
        if (kinds[k] != AccessStatus) aim();
        command_at(RegCtrl, CtrlEnable | CtrlCommit, closes - copy_slots() + 1, 0);
        env.wait_cycles(2);
        env.check(env.commit.pending && !env.commit.copying,
                  "the testbench started a copy that does not fit before the orbit end");
        ends = '{EndMeet, 0, 1, slot_cycle(closes) - 1, $sformatf("meet %0d", planned + 1)};
        place(ends, kinds[k], ends.last + list[i]);
        model_tests.wait_commits(commits + 1);
        planned++;
        env.check(env.commit.copy_start == ends.last + 1, $sformatf(
                  "%s: the retry started in cycle %0d, planned %0d",
                  ends.what,
                  env.commit.copy_start,
                  ends.last + 1
                  ));
        commit_expect(commits + 1, planned, 0, ends.what);
        cause_expect(1, 1, ends.what);
        aimed_check(ends.what);
      end
    end
  endtask

  // A restart in mid-copy where the window starts at crossing 0 ends the window in the cycle
  // before the window of the new numbering opens, and the retry copies from the restart cycle.
  task meet_copy_ends();
    access_e kinds[3] = '{AccessWrite, AccessRead, AccessStatus};
    int offset;
    offset = model_tests.pulse_in_copy(100);
    if (offset < 0) env.fail("the copy is too short for a restart inside it");
    foreach (kinds[k]) begin
      int list[$];
      offsets(kinds[k], list);
      foreach (list[i]) begin
        window_end_t ends;
        longint      opens;
        longint      restart;
        int          commits;
        commits = env.commit.dones;
        load(model_tests.variant(2));
        if (kinds[k] != AccessStatus) aim();
        request_outside();
        opens   = model_tests.window_opens(now_slot() + 1);
        restart = model_tests.resync_at(slot_cycle(opens) + offset);
        env.check(restart == opens + (offset + env.resync_delay + 3) / 4, $sformatf(
                  "restart in slot %0d, the window opened in %0d", restart, opens));
        ends = '{EndMeet, 1, 1, slot_cycle(restart) - 1, $sformatf("meet %0d", planned + 1)};
        place(ends, kinds[k], ends.last + list[i]);
        model_tests.wait_commits(commits + 1);
        planned++;
        env.check(env.commit.copy_start == ends.last + 1, $sformatf(
                  "%s: the retry started in cycle %0d, planned %0d",
                  ends.what,
                  env.commit.copy_start,
                  ends.last + 1
                  ));
        commit_expect(commits + 1, planned, 0, ends.what);
        cause_expect(1, 1, ends.what);
        aimed_check(ends.what);
      end
    end
  endtask

  // A request between windows and at least 12 slots before the next one, so that the next
  // window copies, no window ends before it and its accesses can still be planned.
  task request_outside();
    while (window_within(now_slot(), 12)) env.wait_cycles(4);
    env.write(RegCtrl, CtrlEnable | CtrlCommit);
  endtask

  function bit window_within(longint slot, int count);
    for (longint s = slot; s <= slot + count; s++) if (env.window_open(s)) return 1;
    return 0;
  endfunction

  // the end of a test: every decision, the counters and a case count that the plan fixes
  task finish(int cases);
    stop();
    print_summary();
    check_latency();
    counters_check();
    $display("%0d window end cases, %0d failed", cases_run, cases_failed);
    env.check(cases_run == cases, $sformatf(
              "%0d window end cases run, planned %0d", cases_run, cases));
  endtask

  // tests
  // With the commit waiting and no copy: the close of a window too short for the copy, a
  // restart in it and ENABLE cleared in it, then windows over the whole orbit that meet
  task window_end_wait();
    int short_len;
    int commits;
    short_len = copy_slots() - 1;
    setup(30, copy_slots() + 10);
    env.write(RegQuietLen, short_len);
    load(model_tests.variant(8));
    env.write(RegCtrl, CtrlCommit);
    planned = 0;
    run_long(1);
    close_ends();
    restart_ends(0);
    disable_ends(0);

    // a window long enough completes the commit
    env.write(RegQuietLen, copy_slots() + 10);
    run_long(2);
    model_tests.wait_commits(2);
    commit_expect(2, planned, 0, "after the waiting ends");
    cause_expect(1, 0, "after the waiting ends");
    aimed_check("after the waiting ends");

    // windows over the whole orbit
    stop();
    env.write(RegQuietStart, 0);
    env.write(RegQuietLen, orbit_slots);
    run_long(3);
    commits = env.commit.dones;
    meet_wait_ends();
    env.check(env.commit.dones == commits + 10, $sformatf(
              "%0d commits after the meeting ends", env.commit.dones - commits));
    finish(36);
  endtask

  // With a copy running: restarts and ENABLE clears in mid-copy, and restarts that meet the next
  // window at crossing 0
  task window_end_copy();
    int commits;
    setup(30, copy_slots() + 10);
    load(model_tests.variant(8));
    env.write(RegCtrl, CtrlCommit);
    planned = 0;
    run_long(1);
    restart_ends(1);
    model_tests.wait_commits(2);
    commit_expect(2, planned, 0, "after the restarts in mid-copy");
    cause_expect(1, 0, "after the restarts in mid-copy");
    aimed_check("after the restarts in mid-copy");

    load(model_tests.variant(8));
    request_outside();
    disable_ends(1);
    run_long(0);
    model_tests.wait_commits(3);
    commit_expect(3, planned, 0, "after the ENABLE clears in mid-copy");
    cause_expect(1, 0, "after the ENABLE clears in mid-copy");
    aimed_check("after the ENABLE clears in mid-copy");

    // the window at crossing 0
    stop();
    env.write(RegQuietStart, 0);
    run_long(2);
    commits = env.commit.dones;
    meet_copy_ends();
    env.check(env.commit.dones == commits + 10, $sformatf(
              "%0d commits after the meeting ends", env.commit.dones - commits));
    finish(26);
  endtask

  // Two MODEL_DATA reads and then a write: each accepted read advances MODEL_ADDR, so the write
  // lands on the third word, here the first word of tree 1 in the next row. The reference model
  // must place it there too, which the readback and the decisions of the commit show.
  task model_addr_read();
    int        start;
    bit [31:0] written;
    bit        refused;
    orbit_slots = 4 * copy_slots() + 20;
    setup(orbit_slots / 2, copy_slots() + 10);
    start   = 1 << 4 | 14;
    address = start;
    env.write(RegModelAddr, start);
    for (int k = 0; k < 2; k++) begin
      nb_apb_txn txn = new();
      txn.addr = RegModelData;
      env.apb.push(txn);
      shadow_answer(txn, "read before the write", refused);
      env.check(!refused && txn.rdata == loaded[address] && txn.model_address == address, $sformatf(
                "read %0d at 0x%04h: 0x%08h refused %0d, loaded 0x%08h, the model read 0x%04h",
                k,
                address,
                txn.rdata,
                refused,
                loaded[address],
                txn.model_address
                ));
      address++;
    end
    model_addr_check(start + 2, "after two reads");
    written = ~loaded[start+2];
    env.write(RegModelData, written);
    loaded[start+2] = written;
    model_addr_check(start + 3, "after two reads and a write");

    // the three words read back, against the load and the reference model
    env.write(RegModelAddr, start);
    for (int k = 0; k < 3; k++) begin
      nb_apb_txn txn = new();
      txn.addr = RegModelData;
      env.apb.push(txn);
      shadow_answer(txn, "readback", refused);
      env.check(!refused && txn.rdata == loaded[start+k], $sformatf(
                "readback of 0x%04h: 0x%08h refused %0d, expected 0x%08h",
                start + k,
                txn.rdata,
                refused,
                loaded[start+k]
                ));
    end

    // the commit of that shadow, every decision against the reference model
    env.write(RegCtrl, CtrlCommit);
    run_long(1);
    model_tests.wait_commits(2);
    env.wait_cycles(8 * orbit_slots);
    stop();
    commit_expect(2, 0, 0, "after the commit");
    print_summary();
    check_latency();
    counters_check();
  endtask
endclass
