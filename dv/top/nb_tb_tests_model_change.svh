// model changes at the edges of their rules, with faults, resyncs, playbacks and the epoch wrap
class nb_model_change_tests extends nb_tests;
  localparam int OrbitRing = 400;

  int shadow_compared;
  int outcomes[string];

  function new(nb_env env);
    super.new(env);
  endfunction

  task run_model_change(string name);
    case (name)
      "shadow_readback": shadow_readback();
      "commit_window": commit_window();
      "commit_errored": commit_errored();
      "epoch_wrap": epoch_wrap();
      "model_random": model_random();
      "commit_coincide": commit_coincide();
      "restart_copy_read": restart_copy_read();
      default: begin
        $display("TEST FAILED: unknown model change test %s", name);
        $fatal(1, "unknown test");
      end
    endcase
  endtask

  // slots of the quiet window that a copy needs, rounded up
  function int copy_slots();
    return (int'(env.num_rows) + 5) / 4;
  endfunction

  // the plan of an earlier run is dropped before the next one
  function void plan_clear();
    env.faults.delete();
    env.intrude.delete();
    env.crafted.delete();
    env.upstream_restarts.delete();
    env.board.kept.delete();
  endfunction

  // every slot from first to last carries traffic, quiet window or not
  function void traffic_everywhere(longint first, longint last);
    for (longint s = first; s <= last; s++) env.intrude[s] = 1;
  endfunction

  // shadow access
  // The answer of a MODEL_DATA read that was pushed, against the reference model's shadow at the
  // model's own address, which only the accesses that the block accepts move. apb_done has
  // already judged the refusal and taken the model's answer.
  task shadow_answer(nb_apb_txn txn, string what, output bit refused);
    int address;
    int value;
    wait (txn.done);
    refused = txn.err;
    if (txn.err) return;
    address = txn.model_address;
    value   = int'(txn.model_value);
    if (!env.shadow_written.exists(address >> 4) || !env.shadow_written[address>>4][address%16])
      return;
    shadow_compared++;
    env.check(txn.rdata == 32'(value), $sformatf(
              "%s: MODEL_DATA row %0d word %0d reads 0x%08h, the model 0x%08h",
              what,
              address >> 4,
              address % 16,
              txn.rdata,
              value
              ));
  endtask

  task shadow_read(string what, output bit refused);
    nb_apb_txn txn = new();
    txn.addr = RegModelData;
    env.apb.push(txn);
    shadow_answer(txn, what, refused);
  endtask

  // a MODEL_DATA read that completes in the given cycle, after its one wait state
  task shadow_read_at(longint target, string what, output bit refused);
    nb_apb_txn txn = new();
    env.check(env.cycle < target - 12, $sformatf(
              "%s: read for cycle %0d planned too late", what, target));
    wait (env.cycle >= target - 12);
    env.wait_apb_idle();
    wait (env.cycle >= target - 3);
    txn.addr = RegModelData;
    env.apb.push(txn);
    shadow_answer(txn, what, refused);
    env.check(txn.done_cycle == target, $sformatf(
              "%s: read completed in cycle %0d, planned %0d", what, txn.done_cycle, target));
  endtask

  // MODEL_ADDR against the plan and against the reference model
  task model_addr_check(int expected, string what);
    int value;
    void'(nbm_reg_read(int'(RegModelAddr), value));
    env.check(value == expected, $sformatf(
              "%s: the model has MODEL_ADDR 0x%04h, the plan 0x%04h", what, value, expected));
    env.read_check(RegModelAddr, 32'(expected), 32'hFFFF_FFFF, {what, ": MODEL_ADDR"});
  endtask

  // Reads from word 0 of row 0 through every row, MODEL_ADDR advancing across each row boundary.
  // Below 128 trees the address runs into a row that does not exist after the tree rows, and it
  // does so after the last row in every build.
  task shadow_sweep(string what);
    int reads;
    bit refused;
    env.write(RegModelAddr, 0);
    for (int row = 0; row <= RowLast; row++) begin
      if (!env.row_exists(row)) begin
        shadow_read({what, ": past the tree rows"}, refused);
        env.check(refused, $sformatf("%s: read of row %0d accepted", what, row));
        model_addr_check(row << 4, {what, ": past the tree rows"});
        env.write(RegModelAddr, RowBias << 4);
        row = RowBias - 1;
        continue;
      end
      for (int w = 0; w < 16; w++) begin
        shadow_read(what, refused);
        env.check(!refused, $sformatf("%s: read of row %0d word %0d refused", what, row, w));
        reads++;
      end
    end
    shadow_read({what, ": past the last row"}, refused);
    env.check(refused, $sformatf("%s: read of row %0d accepted", what, RowLast + 1));
    model_addr_check((RowLast + 1) << 4, {what, ": past the last row"});
    env.check(reads == 16 * int'(env.num_rows), $sformatf(
              "%s: %0d words read, the build has %0d", what, reads, 16 * env.num_rows));
  endtask

  // commit state
  // epoch, abort count and the commit bits of STATUS after the given number of commits and
  // aborts since reset, and the testbench's own record of them
  task commit_expect(int commits, int aborts, bit pending, string what);
    env.check(
        env.commit.dones == commits && env.commit.aborts == aborts &&
            env.commit.pending == pending && !env.commit.copying,
        $sformatf(
        "%s: testbench %0d commits %0d aborts pending %0d copying %0d, plan %0d %0d %0d",
        what,
        env.commit.dones,
        env.commit.aborts,
        env.commit.pending,
        env.commit.copying,
        commits,
        aborts,
        pending
        ));
    env.read_check(RegEpoch, commits % 256, 32'hFFFF_FFFF, {what, ": EPOCH"});
    env.read_check(RegAbortCount, aborts, 32'hFFFF_FFFF, {what, ": ABORT_COUNT"});
    env.read_check(RegStatus, 32'(commits % 256) << 8 | 32'(commits != 0) << 3 | 32'(pending) << 1,
                   32'hFF0E, {what, ": STATUS"});
    env.check_status();
  endtask

  // the commit causes since the last call, which clears them
  task cause_expect(bit done, bit abort, string what);
    bit [31:0] value;
    env.read(RegIntCause, value);
    env.check(value[1:0] == {abort, done} && env.cause_seen[1:0] == {abort, done}, $sformatf(
              "%s: INT_CAUSE commit bits %02b, the testbench %02b, the plan %02b",
              what,
              value[1:0],
              env.cause_seen[1:0],
              {
                abort, done
              }
              ));
    env.write(RegIntCause, 32'h3);
  endtask

  // The shadow read back over APB: a whole sweep after the load, MODEL_ADDR with its reserved
  // bits, rows that do not exist, partial strobes, writes each followed at once by a read of the
  // same word, and refused writes and accepted reads while a commit waits. Then reads around the
  // copy: one whose first access cycle is the cycle before the copy start, reads during the copy,
  // one in the first cycle after it, and one whose first access cycle is the copy start.
  task shadow_readback();
    int         orbit_slots = 400;
    int         window_start = 200;
    int         rows;
    longint     opens;
    longint     change;
    bit         refused;
    int         address;
    int         missing            [$];
    int         during;
    nb_ensemble model;
    rows = int'(env.num_rows);
    reset_block(0);
    model_addr_check(0, "after reset");
    timing(orbit_slots, window_start, 80, 3, LinkEnAll);
    env.load_sine();
    decision_setup(1);
    env.write(RegIntEnable, 32'hFF);
    model = case_model(TbBuild == BuildTower ? "ens_twr_2.hex" : "ens_rand_4.hex");
    env.load_model(model);
    model_addr_check((RowLast + 1) << 4, "after the load");
    shadow_sweep("after the load");

    // reserved bits of MODEL_ADDR, and rows that do not exist
    env.write(RegModelAddr, 32'hFFFF_FFFF);
    model_addr_check(32'h1FFF, "MODEL_ADDR of all ones");
    missing = '{RowLast + 1, 511, 262 + env.rng.below(249)};
    if (2 * env.num_trees < RowBias)
      missing = '{
          2 * env.num_trees,
          RowBias - 1,
          2 * env.num_trees + env.rng.below(RowBias - 2 * env.num_trees),
          RowLast + 1,
          511
      };
    foreach (missing[i]) begin
      address = missing[i] << 4 | int'(env.rng.below(16));
      env.write(RegModelAddr, 32'hFFFF_E000 | 32'(address));
      env.refused(1, RegModelData, env.rng.word());
      shadow_read($sformatf("row %0d", missing[i]), refused);
      env.check(refused, $sformatf("read of row %0d accepted", missing[i]));
      model_addr_check(address, $sformatf("after refused accesses to row %0d", missing[i]));
    end

    // partial strobes leave the word and the address
    address = RowBias << 4 | 1;
    env.write(RegModelAddr, address);
    for (int strb = 0; strb < 15; strb++) env.refused(1, RegModelData, env.rng.word(), 4'(strb));
    model_addr_check(address, "after partial strobes");
    shadow_read("after partial strobes", refused);

    // a write and a read of the same word with no idle cycle between the transfers
    for (int k = 0; k < 16; k++) begin
      nb_apb_txn        read = new();
      bit        [31:0] data;
      int               row;
      row = int'(env.rng.below(2 * env.num_trees + 5));
      if (row >= 2 * int'(env.num_trees)) row = RowBias + row - 2 * int'(env.num_trees);
      address = row << 4 | int'(env.rng.below(16));
      data = env.rng.word();
      env.post(RegModelAddr, address);
      env.post(RegModelData, data);
      env.post(RegModelAddr, address);
      read.addr = RegModelData;
      env.apb.push(read);
      shadow_answer(read, "read right after a write", refused);
      env.check(!refused && read.rdata == data, $sformatf(
                "row %0d word %0d reads 0x%08h right after a write of 0x%08h",
                row,
                address % 16,
                read.rdata,
                data
                ));
    end

    // a commit requested while disabled refuses writes and answers reads
    address = RowCutBase << 4 | 3;
    env.write(RegModelAddr, address);
    env.write(RegCtrl, CtrlCommit);
    env.check(env.commit.pending && !env.enabled,
              "CTRL.COMMIT while disabled left no commit pending");
    env.check_status();
    for (int k = 0; k < 8; k++) env.refused(1, RegModelData, env.rng.word());
    model_addr_check(address, "after writes refused while a commit waits");
    for (int k = 0; k < 40; k++) begin
      shadow_read("while a commit waits", refused);
      env.check(!refused, "MODEL_DATA read refused while a commit waits and no copy runs");
    end

    // traffic from slot 4, and in every window slot, so that each epoch is checked to the slot
    env.lead = '{2, 0, 1, 3};
    env.send_links = LinkEnAll;
    env.first_slot = 4;
    env.last_slot = 40 * orbit_slots;
    traffic_everywhere(0, env.last_slot);
    env.write(RegModelAddr, 0);
    env.start_run(1, 0);

    // the read whose first access cycle comes before the copy start is answered
    opens = slot_cycle(window_start);
    shadow_read_at(opens, "first access cycle before the copy start", refused);
    env.check(!refused, "MODEL_DATA read with its first access cycle before the copy refused");
    env.check(
        env.commit.copying && env.commit.copy_start == opens, $sformatf(
        "the copy started in cycle %0d, the window opened in %0d", env.commit.copy_start, opens));
    change = opens + rows + 2;
    // reads during the copy read 0 and leave the address, as many as the copy leaves room for
    during = (rows - 20) / 4;
    if (during > 6) during = 6;
    if (during < 0) during = 0;
    void'(nbm_reg_read(int'(RegModelAddr), address));
    for (int k = 0; k < during; k++) begin
      shadow_read("during the copy", refused);
      env.check(refused, "MODEL_DATA read during the copy accepted");
    end
    shadow_read_at(change + 1, "first access cycle in the epoch change", refused);
    env.check(!refused && env.commit.dones == 1 && env.commit.epoch_change == change, $sformatf(
              "read after the copy refused %0d, %0d commits, epoch change in %0d, planned %0d",
              refused,
              env.commit.dones,
              env.commit.epoch_change,
              change
              ));
    model_addr_check(address + 1, "after the reads around the copy");
    commit_expect(1, 0, 0, "first commit");
    shadow_sweep("after the first commit");

    // a read whose first access cycle is the copy start is refused
    env.load_model(model_tests.variant(8));
    env.write(RegModelAddr, RowBias << 4);
    while (env.window_open(now_slot()) || env.window_open(now_slot() + 8)) env.wait_cycles(4);
    env.write(RegCtrl, CtrlEnable | CtrlCommit);
    opens = window_opens_after(now_slot() + 1);
    shadow_read_at(opens + 1, "first access cycle in the copy start", refused);
    env.check(refused && env.commit.copy_start == opens, $sformatf(
              "read set up before the copy start refused %0d, the copy started in %0d, planned %0d",
              refused,
              env.commit.copy_start,
              opens
              ));
    model_addr_check(RowBias << 4, "after the read refused at the copy start");
    model_tests.wait_commits(2);
    commit_expect(2, 0, 0, "second commit");
    shadow_sweep("after the second commit");

    env.last_slot = now_slot() + 10;
    env.stop_run();
    env.drain();
    print_summary();
    $display("%0d shadow words compared", shadow_compared);
    env.check(shadow_compared >= 3 * 16 * int'(env.num_rows), $sformatf(
              "%0d shadow words compared", shadow_compared));
    check_latency();
    counters_check();
    env.check_status();
  endtask

  // the cycle in which the next quiet window opens, from the given slot on
  function longint window_opens_after(longint slot);
    return slot_cycle(model_tests.window_opens(slot));
  endfunction

  // Commits at the edges of the quiet window. A window that runs past the orbit end is clipped
  // there, so a copy fits only in the cycles before the orbit end. A window that starts beyond
  // the orbit, or of length 0, never opens, and a pending commit then waits with no abort. A run
  // that starts inside the window copies from its first cycle. A request completing in the last
  // window cycle is pending only after it, and one a cycle earlier aborts. Clearing ENABLE in the
  // window aborts a commit that waits there without a copy, and a CTRL write of COMMIT alone in
  // the window disables the block before the commit is pending, with no abort.
  task commit_window();
    int               orbit_slots = 400;
    int               rows;
    int               slots;
    int               clipped;
    int               window_len;
    longint           opens;
    longint           closes;
    longint           request;
    longint           t;
    longint           change;
    nb_apb_txn        txn;
    bit               refused;
    bit        [31:0] value;
    rows = int'(env.num_rows);
    slots = copy_slots();
    clipped = slots + 2;
    reset_block(0);
    timing(orbit_slots, orbit_slots - clipped, clipped + 40, 5, LinkEnAll);
    env.read_check(RegQuietLen, clipped + 40, 32'hFFFF_FFFF, "QUIET_LEN past the orbit end");
    env.load_sine();
    decision_setup(1);
    env.write(RegIntEnable, 32'hFF);
    env.load_model(case_model(TbBuild == BuildTower ? "ens_twr_1.hex" : "ens_rand_3.hex"));
    env.lead = '{1, 0, 3, 2};
    env.send_links = LinkEnAll;
    env.first_slot = 4;
    env.last_slot = 4 * orbit_slots + 20;
    traffic_everywhere(0, env.last_slot);
    env.start_run(0, 1);

    // clipped window
    opens = slot_cycle(orbit_slots - clipped);
    model_tests.wait_commits(1);
    env.check(env.commit.copy_start == opens, $sformatf(
              "first copy started in cycle %0d, the clipped window opened in %0d",
              env.commit.copy_start,
              opens
              ));
    commit_expect(1, 0, 0, "first commit in a clipped window");
    cause_expect(1, 0, "first commit in a clipped window");

    // exactly the copy length left before the orbit end
    env.load_model(model_tests.variant(8));
    closes = slot_cycle(2 * orbit_slots);
    model_tests.access_at(1, RegCtrl, CtrlEnable | CtrlCommit, closes - rows - 3, txn);
    env.wait_cycles(2);
    env.check(
        env.commit.copying && env.commit.copy_start == closes - rows - 2 &&
            env.commit.last_row == closes - 1,
        $sformatf(
        "the copy with its length left before the orbit end in %0d runs %0d from %0d to %0d",
        closes,
        env.commit.copying,
        env.commit.copy_start,
        env.commit.last_row
        ));
    env.check_status();
    wait (env.cycle >= closes + 8);
    commit_expect(2, 0, 0, "copy ending in the last cycle of the orbit");
    cause_expect(1, 0, "copy ending in the last cycle of the orbit");

    // one cycle short of the orbit end: no copy, and an abort when the orbit ends
    env.load_model(model_tests.variant(8));
    env.write(RegModelAddr, RowBias << 4);
    closes = slot_cycle(3 * orbit_slots);
    model_tests.access_at(1, RegCtrl, CtrlEnable | CtrlCommit, closes - rows - 2, txn);
    env.wait_cycles(2);
    env.check(env.commit.pending && !env.commit.copying,
              "the testbench started a copy one cycle short of the orbit end");
    env.check_status();
    shadow_read("in a clipped window one cycle short of the copy", refused);
    env.check(!refused, "MODEL_DATA read refused in a window that no copy can use");
    env.refused(1, RegModelData, env.rng.word());
    wait (env.cycle >= closes + 8);
    commit_expect(2, 1, 1, "request one cycle short of the orbit end");
    cause_expect(0, 1, "request one cycle short of the orbit end");

    // the retry as the next clipped window opens
    opens = slot_cycle(4 * orbit_slots - clipped);
    model_tests.wait_commits(3);
    env.check(
        env.commit.copy_start == opens, $sformatf(
        "the retry started in cycle %0d, the window opened in %0d", env.commit.copy_start, opens));
    env.stop_run();
    env.drain();
    commit_expect(3, 1, 0, "retry in the next clipped window");
    cause_expect(1, 0, "retry in the next clipped window");

    // a window that starts beyond the orbit never opens
    env.write(RegQuietStart, orbit_slots + 100);
    env.write(RegQuietLen, 80);
    env.load_model(model_tests.variant(8));
    env.write(RegModelAddr, RowBias << 4);
    env.write(RegCtrl, CtrlCommit);
    env.check(env.commit.pending, "CTRL.COMMIT while disabled left no commit pending");
    env.refused(1, RegModelData, env.rng.word());
    shadow_read("commit requested while disabled", refused);
    env.check(!refused, "MODEL_DATA read refused while a commit waits and no copy runs");
    plan_clear();
    env.first_slot = 4;
    env.last_slot  = 3 * orbit_slots;
    traffic_everywhere(0, env.last_slot);
    env.start_run(2, 0);
    wait (env.cycle >= slot_cycle(orbit_slots + 50));
    env.check_status();
    env.stop_run();
    env.drain();
    commit_expect(3, 1, 1, "window starting beyond the orbit");

    // QUIET_LEN of 0
    env.write(RegQuietStart, 0);
    env.write(RegQuietLen, 0);
    plan_clear();
    env.first_slot = 4;
    env.last_slot  = 2 * orbit_slots;
    traffic_everywhere(0, env.last_slot);
    env.start_run(3, 0);
    env.stop_run();
    env.drain();
    commit_expect(3, 1, 1, "QUIET_LEN of 0");
    cause_expect(0, 0, "windows that never open");

    // a run started by one CTRL write of ENABLE and RESYNC inside the window
    window_len = slots + 6;
    env.write(RegQuietLen, window_len);
    plan_clear();
    env.first_slot = 4;
    env.last_slot  = 6 * orbit_slots;
    traffic_everywhere(0, env.last_slot);
    env.write(RegCtrl, CtrlEnable | CtrlResync);
    t = env.cycle;
    env.check(env.run_known && env.base == t + env.resync_delay, $sformatf(
              "run start in cycle %0d after the CTRL write in %0d", env.base, t));
    wait (env.cycle >= env.base + 1);
    env.check(env.commit.copying && env.commit.copy_start == env.base, $sformatf(
              "the copy started in cycle %0d, the run in %0d", env.commit.copy_start, env.base));
    model_tests.wait_commits(4);
    commit_expect(4, 1, 0, "run start inside the window");
    cause_expect(1, 0, "run start inside the window");

    // a request in the last cycle of the window, pending only after it
    env.load_model(model_tests.variant(8));
    closes = slot_cycle(orbit_slots + window_len);
    model_tests.access_at(1, RegCtrl, CtrlEnable | CtrlCommit, closes - 1, txn);
    wait (env.cycle >= closes + 8);
    commit_expect(4, 1, 1, "request in the last window cycle");
    cause_expect(0, 0, "request in the last window cycle");
    model_tests.wait_commits(5);
    env.check(env.commit.copy_start == slot_cycle(2 * orbit_slots), $sformatf(
              "copy after a request in the last window cycle started in %0d, planned %0d",
              env.commit.copy_start,
              slot_cycle(
                  2 * orbit_slots
              )
              ));
    commit_expect(5, 1, 0, "copy after a request in the last window cycle");
    cause_expect(1, 0, "copy after a request in the last window cycle");

    // a request one cycle earlier is pending in the last cycle and aborts
    env.load_model(model_tests.variant(8));
    closes = slot_cycle(3 * orbit_slots + window_len);
    model_tests.access_at(1, RegCtrl, CtrlEnable | CtrlCommit, closes - 2, txn);
    wait (env.cycle >= closes + 8);
    commit_expect(5, 2, 1, "request in the cycle before the last window cycle");
    cause_expect(0, 1, "request in the cycle before the last window cycle");
    model_tests.wait_commits(6);
    env.check(
        env.commit.copy_start == slot_cycle(4 * orbit_slots), $sformatf(
        "retry started in %0d, planned %0d", env.commit.copy_start, slot_cycle(4 * orbit_slots)));
    cause_expect(1, 0, "retry after the request in the cycle before the last");

    // ENABLE cleared in the window while the commit waits there without a copy. The request
    // comes too late for the copy to fit, and the clear follows it on the bus.
    env.load_model(model_tests.variant(8));
    request = 5 * orbit_slots + window_len - slots + 1;
    env.last_slot = request;
    begin
      nb_apb_txn writes[2];
      wait (env.cycle >= slot_cycle(request) - 12);
      env.wait_apb_idle();
      wait (env.cycle >= slot_cycle(request) - 2);
      foreach (writes[i]) begin
        writes[i] = new();
        writes[i].write = 1;
        writes[i].addr = RegCtrl;
        writes[i].data = i == 0 ? CtrlEnable | CtrlCommit : 0;
        writes[i].strb = 4'hF;
        env.apb.push(writes[i]);
      end
      wait (writes[1].done);
      env.check(writes[0].done_cycle == slot_cycle(request) && writes[1].done_cycle == slot_cycle(
                request) + 2 && !env.commit.copying, $sformatf(
                "the request and the clear completed in cycles %0d and %0d, planned %0d and %0d",
                writes[0].done_cycle,
                writes[1].done_cycle,
                slot_cycle(
                    request
                ),
                slot_cycle(
                    request
                ) + 2
                ));
    end
    env.drain();
    commit_expect(6, 3, 1, "disabled in a window with the commit waiting");
    cause_expect(0, 1, "disabled in a window with the commit waiting");

    // a pin run start inside the window copies from the run start
    plan_clear();
    env.first_slot = 4;
    env.last_slot  = 3 * orbit_slots;
    traffic_everywhere(0, env.last_slot);
    env.start_run(1, 0);
    env.wait_cycles(1);
    env.check(env.commit.copying && env.commit.copy_start == env.base, $sformatf(
              "the copy started in cycle %0d, the run in %0d", env.commit.copy_start, env.base));
    model_tests.wait_commits(7);
    commit_expect(7, 3, 0, "pin run start inside the window");
    cause_expect(1, 0, "pin run start inside the window");

    // CTRL written with COMMIT alone in the window: disabled first, pending after the window
    env.load_model(model_tests.variant(8));
    env.last_slot = orbit_slots + 3;
    command_at(RegCtrl, CtrlCommit, env.last_slot, 1);
    env.check(!env.enabled && env.commit.pending && env.commit.pending_from == env.cycle + 1,
              "CTRL.COMMIT alone did not disable the block and leave the commit pending");
    env.drain();
    commit_expect(7, 3, 1, "COMMIT alone written in the window");
    cause_expect(0, 0, "COMMIT alone written in the window");

    // the next run completes it
    plan_clear();
    env.first_slot = 4;
    env.last_slot  = orbit_slots + 20;
    traffic_everywhere(0, env.last_slot);
    env.write(RegCtrl, CtrlEnable | CtrlResync);
    wait (env.cycle >= env.base + 1);
    env.check(env.commit.copying && env.commit.copy_start == env.base, $sformatf(
              "the copy started in cycle %0d, the run in %0d", env.commit.copy_start, env.base));
    env.stop_run();
    env.drain();
    commit_expect(8, 3, 0, "second run start by CTRL inside the window");
    cause_expect(1, 0, "second run start by CTRL inside the window");

    // A second pin resync between the run-start resync and the run start schedules a restart
    // 2 slots into the run. The run starts in the window with the restart scheduled, so no copy
    // starts, the restart ends the window in an abort, and the window of the new numbering
    // copies from the restart cycle.
    env.write(RegResyncDelay, ResyncDelayMin);
    env.load_model(model_tests.variant(8));
    env.write(RegCtrl, CtrlCommit);
    plan_clear();
    env.first_slot = 4;
    env.last_slot  = 2 * orbit_slots;
    traffic_everywhere(0, env.last_slot);
    env.upstream_restarts.push_back(2);
    env.write(RegCtrl, CtrlEnable);
    env.wait_cycles(4);
    t = env.cycle + 2;
    env.resync.pulses.push_back(t);
    env.resync.pulses.push_back(t + 6);
    wait (env.cycle >= t + 1);
    env.check(env.run_known && env.base == t + ResyncDelayMin, $sformatf(
              "run start in cycle %0d after the pin resync in %0d", env.base, t));
    wait (env.cycle >= env.base + 9);
    env.check(env.restart_slot < 0 && env.crossing_at(2
              ) == 0 && env.commit.aborts == 4 && env.commit.copying &&
                  env.commit.copy_start == env.base + 8,
              $sformatf(
              "restart behind the run start: crossing %0d in slot 2, %0d aborts, copy from %0d",
              env.crossing_at(
                  2
              ),
              env.commit.aborts,
              env.commit.copy_start
              ));
    model_tests.wait_commits(9);
    commit_expect(9, 4, 0, "restart scheduled behind the run start");
    cause_expect(1, 1, "restart scheduled behind the run start");

    // The epoch changes in the cycle of a CTRL write of COMMIT alone, which disables the block,
    // and a CTRL write of ENABLE and RESYNC starts the next run 19 cycles after the change, in
    // the window. The copy waits for the in-flight rule, L - 2 cycles after the change.
    env.load_model(model_tests.variant(8));
    env.write(RegCtrl, CtrlEnable | CtrlCommit);
    opens = slot_cycle(model_tests.window_opens(now_slot() + 1));
    change = opens + rows + 2;
    // the upstream stops before the next run starts
    env.last_slot = (opens - env.base) / 4 + (rows + 2) / 4 - 10;
    model_tests.access_at(1, RegCtrl, CtrlCommit, change, txn);
    env.check(
        env.commit.dones == 10 && env.commit.epoch_change == change && !env.enabled &&
                  env.commit.pending && env.commit.pending_from == change + 1,
        $sformatf(
        "COMMIT alone in the cycle of the epoch change: %0d commits, change in %0d",
        env.commit.dones,
        env.commit.epoch_change
        ));
    plan_clear();
    env.first_slot = 4;
    env.last_slot  = orbit_slots;
    traffic_everywhere(0, env.last_slot);
    env.write(RegCtrl, CtrlEnable | CtrlResync);
    env.check(env.cycle == change + 2 && env.base == change + 2 + ResyncDelayMin, $sformatf(
              "run start in cycle %0d, expected %0d", env.base, change + 2 + ResyncDelayMin));
    request = change + LatencySpec - 2 > env.base ? change + LatencySpec - 2 : env.base;
    model_tests.access_at(0, RegStatus, 0, env.base + 2, txn);
    env.check(env.commit.copy_start == request, $sformatf(
              "the copy started in cycle %0d, the in-flight rule and the run start give %0d",
              env.commit.copy_start,
              request
              ));
    env.check(env.status_at(txn.start_cycle, value) && (txn.rdata & 32'hFF1F) == (value & 32'hFF1F),
              $sformatf(
              "STATUS 0x%08h set up in cycle %0d after the run start, the model 0x%08h",
              txn.rdata,
              txn.start_cycle,
              value & 32'hFF1F
              ));
    model_tests.wait_commits(11);
    env.stop_run();
    env.drain();
    commit_expect(11, 4, 0, "run start inside the in-flight time of an epoch change");
    cause_expect(1, 0, "run start inside the in-flight time of an epoch change");

    // A window over the whole orbit is clipped at the orbit end, where the next one starts. A
    // commit that waits there without a copy aborts at the orbit end and copies from crossing 0.
    env.write(RegQuietLen, orbit_slots);
    env.load_model(model_tests.variant(8));
    plan_clear();
    env.first_slot = 4;
    env.last_slot  = 3 * orbit_slots;
    traffic_everywhere(0, env.last_slot);
    env.start_run(2, 0);
    command_at(RegCtrl, CtrlEnable | CtrlCommit, 2 * orbit_slots - slots + 1, 0);
    env.wait_cycles(2);
    env.check(env.commit.pending && !env.commit.copying,
              "the testbench started a copy that does not fit before the orbit end");
    wait (env.cycle >= slot_cycle(2 * orbit_slots) + 4);
    env.check(env.commit.copying && env.commit.copy_start == slot_cycle(2 * orbit_slots), $sformatf(
              "the copy started in cycle %0d, the orbit in %0d",
              env.commit.copy_start,
              slot_cycle(
                  2 * orbit_slots
              )
              ));
    model_tests.wait_commits(12);
    env.stop_run();
    env.drain();
    commit_expect(12, 5, 0, "window over the whole orbit");
    cause_expect(1, 1, "window over the whole orbit");
    print_summary();
    check_latency();
    counters_check();
  endtask

  // random faults of every kind on single links, none within two slots of another or of a
  // planned fault and none in the slots given as busy
  function void random_faults(longint first, longint last, int percent, longint busy_from,
                              longint busy_to);
    fault_e kinds[7] = '{
        FaultAbsent,
        FaultMisalign,
        FaultSkipBeat,
        FaultLate,
        FaultBeatOrder,
        FaultBeatId,
        FaultNoLast
    };
    for (longint s = first; s <= last; s++) begin
      bit near;
      if (s >= busy_from - 6 && s <= busy_to + 6) continue;
      near = 0;
      for (longint n = s - 2; n <= s + 2; n++)
      for (int l = 0; l < 4; l++) if (env.faults.exists(4 * n + l)) near = 1;
      if (near || !env.rng.chance(percent)) continue;
      fault_at(s, env.rng.below(TbLinks), kinds[env.rng.below(7)]);
    end
  endfunction

  // One fault on a random link of the given slot, of a kind that errors the event. A link that
  // already has a fault in this slot or the one before is left alone, because a late record of
  // the slot before takes the place of this one.
  function void fault_in(longint slot);
    fault_e kinds[3] = '{FaultSkipBeat, FaultBeatId, FaultMisalign};
    int     link;
    link = env.rng.below(TbLinks);
    if (env.faults.exists(4 * slot + link) || env.faults.exists(4 * (slot - 1) + link)) return;
    env.faults[4*slot+link] = kinds[env.rng.below(3)];
  endfunction

  // Errored events around commits. Every slot carries traffic, in the quiet window as well, with
  // faults of every kind on single links. The events read in the cycle of the first epoch change
  // and in the next slot are errored, and so are the events around the second. A capture armed
  // before the first commit holds events with the model cause and link causes. After two more
  // commits, the second of them retried after a resync in mid-record aborted its copy, a replay
  // of the capture keeps the model cause of the early entries and the link causes of the others,
  // and evaluates the rest with the model of the current epoch.
  task commit_errored();
    int         orbit_slots = 400;
    int         window_start = 150;
    int         window_len;
    int         rows;
    int         offset;
    longint     first_change;
    longint     second_change;
    longint     opens;
    longint     restart;
    longint     play_slot;
    int         entries;
    int         play_start;
    int         play_length;
    int         replayed;
    int         replayed_model;
    int         replayed_link;
    int         replayed_clean;
    longint     replay_slots       [$];
    spy_entry_t entry;
    rows = int'(env.num_rows);
    window_len = 2 * copy_slots() + 16;
    reset_block(0);
    timing(orbit_slots, window_start, window_len, 3, LinkEnAll);
    env.load_sine();
    decision_setup(1);
    env.write(RegIntEnable, 32'hFF);
    env.write(RegMonWindow, 1);
    env.load_model(case_model(TbBuild == BuildTower ? "ens_twr_2.hex" : "ens_rand_5.hex"));
    env.lead = '{0, 3, 1, 2};
    env.send_links = LinkEnAll;
    env.first_slot = 4;
    env.last_slot = 10 * orbit_slots;
    traffic_everywhere(0, env.last_slot);

    // the first copy starts in phase 1 of window slot 5, so the epoch changes in a read cycle
    first_change = window_start + 5 + (rows + 3) / 4;
    fault_in(first_change);
    fault_in(first_change + 1);
    fault_in(first_change - 1);
    // the resync of the second orbit falls inside the copy when the copy is long enough
    opens  = orbit_slots + window_start;
    offset = model_tests.pulse_in_copy(100);
    if (offset < 0) offset = 8 - env.resync_delay;
    restart = opens + (offset + env.resync_delay + 3) / 4;
    random_faults(8, env.last_slot - 10, 10, opens - 2, restart);
    env.start_run(0, 0);
    mon_run = 1;
    fork
      mon_checker();
    join_none

    // capture from before the first commit, with STOP_ON_ERROR clear
    command_at(RegSpyCtrl, SpyArm, 40, 2);
    env.write(RegModelAddr, RowBias << 4);
    model_tests.commit_on_read(window_start + 5);
    model_tests.wait_commits(1);
    env.check(env.commit.epoch_change == slot_cycle(first_change), $sformatf(
              "first epoch change in cycle %0d, planned in the read cycle of slot %0d",
              env.commit.epoch_change,
              first_change
              ));

    // the next copy waits for the in-flight rule, with one bias word changed first
    apb_hold = 1;
    env.wait_apb_idle();
    env.post(RegModelData, env.rng.word());
    env.post(RegCtrl, CtrlEnable | CtrlCommit);
    env.wait_apb_idle();
    apb_hold = 0;
    env.check(env.commit.pending_from < env.commit.epoch_change + LatencySpec - 2,
              "the request came after the in-flight rule allowed the copy");
    while (!env.commit.copying) env.wait_cycles(1);
    env.check(env.commit.copy_start == env.commit.epoch_change + LatencySpec - 2, $sformatf(
              "back-to-back copy started in cycle %0d, the epoch changed in %0d",
              env.commit.copy_start,
              env.commit.epoch_change
              ));
    // a slot is planned 7 slots ahead of its read, so a short copy leaves no time for these
    second_change = (env.commit.last_row + 1 - env.base) / 4;
    if (second_change > now_slot() + 8) begin
      fault_in(second_change);
      fault_in(second_change + 1);
    end
    command_at(RegSpyCtrl, SpyStop, first_change + 30, 2);
    spy_stopped_wait(400, "capture stop");
    model_tests.wait_commits(2);
    env.check(env.commit.aborts == 0, "an abort before the resync");

    // a resync in mid-record during the next copy aborts it, and the retry completes
    env.load_model(model_tests.variant(8));
    env.check(model_tests.window_opens(now_slot() + 16) == opens, $sformatf(
              "the second window opens in slot %0d, planned %0d",
              model_tests.window_opens(
                  now_slot() + 16
              ),
              opens
              ));
    command_at(RegCtrl, CtrlEnable | CtrlCommit, opens - 8, 1);
    env.check(model_tests.resync_at(slot_cycle(opens) + offset) == restart,
              "the restart slot moved");
    wait (env.cycle >= slot_cycle(restart) + 2);
    env.check(env.commit.aborts == 1 && env.commit.pending && !env.commit.copying,
              "the restart did not abort the copy");
    model_tests.wait_commits(3);
    env.check(env.commit.copy_start >= slot_cycle(restart + window_start), $sformatf(
              "the retry started in cycle %0d, before the window of the new numbering",
              env.commit.copy_start
              ));

    // the capture replayed after the window, in the new numbering
    entries = env.spy_ring.size();
    play_length = entries < 120 ? entries : 120;
    play_start = entries - play_length;
    env.write(RegSpyStart, play_start);
    env.write(RegSpyLen, play_length);
    play_slot = restart + window_start + window_len + 2;
    env.check(!env.window_open(play_slot) && !env.window_open(play_slot + play_length + 4),
              "the playback runs into a quiet window");
    env.board.keep = 1;
    env.board.kept.delete();
    command_at(RegSpyCtrl, SpyPlay, play_slot, 2);
    env.check(env.play_active, "PLAY refused");
    while (env.play_active) env.wait_cycles(1);
    poll(RegSpyStatus, 3, 0, 100, "playback end");
    env.wait_cycles(LatencySpec + 8);
    foreach (env.board.kept[s]) if (env.board.kept[s].playback === 1'b1) replay_slots.push_back(s);
    env.check(replay_slots.size() == play_length, $sformatf(
              "%0d replayed decisions, %0d entries played", replay_slots.size(), play_length));
    foreach (replay_slots[j]) begin
      observed_t seen;
      if (j >= play_length) break;
      entry = env.spy_ring[play_start+j];
      seen  = env.board.kept[replay_slots[j]];
      replayed++;
      if (entry.cause[CauseModel]) replayed_model++;
      else if (entry.cause != 0) replayed_link++;
      else replayed_clean++;
      env.check(seen.error === (entry.cause != 0) && seen.epoch == 8'(env.commit.dones), $sformatf(
                "replay of slot %0d (cause %06b, epoch %0d) has error %b and epoch %0d",
                entry.slot,
                entry.cause,
                entry.epoch,
                seen.error,
                seen.epoch
                ));
    end
    $display("%0d replays: %0d with the model cause, %0d with link causes, %0d clean", replayed,
             replayed_model, replayed_link, replayed_clean);
    env.check(replayed_model != 0 && replayed_link != 0 && replayed_clean != 0,
              "the replayed range lacks entries of one kind");
    spy_readout(0, entries, 60);

    env.last_slot = now_slot() + 20;
    env.stop_run();
    env.drain();
    mon_run = 0;
    print_summary();
    $display("%0d snapshots compared", mon_checked);
    env.check(mon_checked >= 2, $sformatf("%0d snapshots compared", mon_checked));
    for (int c = 0; c < 6; c++)
      env.check(env.cause_count[c] != 0, $sformatf("no event with cause bit %0d", c));
    env.check(env.commit.dones == 3 && env.commit.aborts == 1, $sformatf(
              "%0d commits and %0d aborts", env.commit.dones, env.commit.aborts));
    check_latency();
    counters_check();
    env.check_status();
  endtask

  // ABORT_COUNT, the testbench's count and COMMIT_ABORT against the aborts that the plan counts,
  // with the commit still pending
  task abort_expect(int planned, bit cause, string what);
    bit [31:0] value;
    env.check(env.commit.aborts == planned && env.commit.pending && !env.commit.copying, $sformatf(
              "%s: the testbench has %0d aborts, pending %0d and copying %0d, the plan %0d aborts",
              what,
              env.commit.aborts,
              env.commit.pending,
              env.commit.copying,
              planned
              ));
    env.read_check(RegAbortCount, planned, 32'hFFFF_FFFF, {what, ": ABORT_COUNT"});
    env.read(RegIntCause, value);
    env.check(value[1] == cause && env.cause_seen[1] == cause, $sformatf(
              "%s: COMMIT_ABORT %0d, the testbench %0d, the plan %0d",
              what,
              value[1],
              env.cause_seen[1],
              cause
              ));
    env.write(RegIntCause, 32'h2);
    env.check_status();
  endtask

  // a pin resync whose restart is the given slot, in the numbering known now
  function void restart_in(longint slot);
    longint restart;
    restart = model_tests.resync_at(slot_cycle(slot) - env.resync_delay);
    env.check(restart == slot, $sformatf("restart planned in slot %0d, not %0d", restart, slot));
  endfunction

  task run_again(int phase);
    plan_clear();
    env.first_slot = 4;
    env.last_slot  = 20 * OrbitRing;
    traffic_everywhere(0, env.last_slot);
    env.start_run(phase, 0);
  endtask

  // Window ends that meet, with a commit pending in windows too short for the copy, so that
  // every window end is an abort. A restart in the first slot after the window, which is where
  // the window closes anyway, counts one abort, and so does a restart in the last window slot.
  // A restart in the slot where the window would open leaves no window and no abort. ENABLE
  // cleared in the last window cycle, or in the read cycle that closes the window, counts one.
  // ENABLE cleared in the cycle before a restart inside the window counts one, and the restart
  // does not happen. With the window at crossing 0, a restart where the window closes ends it
  // and opens the window of the new numbering at once, and ENABLE cleared in a restart cycle
  // inside the window ends two windows, the one before the restart and the one that the restart
  // opens, each with an abort.
  task commit_coincide();
    int     len;
    int     planned;
    longint opens;
    longint closes;
    longint restart;
    len = copy_slots() - 1;
    reset_block(0);
    timing(OrbitRing, 200, copy_slots() + 10, 2, LinkEnAll);
    env.load_sine();
    decision_setup(1);
    env.write(RegIntEnable, 32'hFF);
    env.load_model(case_model(TbBuild == BuildTower ? "ens_twr_2.hex" : "ens_rand_1.hex"));
    env.lead = '{2, 3, 0, 1};
    env.send_links = LinkEnAll;
    env.first_slot = 4;
    env.last_slot = OrbitRing - 20;
    traffic_everywhere(0, env.last_slot);
    env.start_run(0, 1);
    model_tests.wait_commits(1);
    env.stop_run();
    env.drain();

    // every window from here on is too short for the copy
    env.write(RegQuietLen, len);
    env.load_model(model_tests.variant(8));
    env.write(RegCtrl, CtrlCommit);
    run_again(1);
    planned = 0;

    // a window that closes
    wait (env.cycle >= slot_cycle(200 + len) + 4);
    planned++;
    abort_expect(planned, 1, "window close");

    // restart in the closing slot
    closes = OrbitRing + 200 + len;
    restart_in(closes);
    wait (env.cycle >= slot_cycle(closes) + 4);
    planned++;
    abort_expect(planned, 1, "restart in the slot where the window closes");

    // restart in the last window slot
    closes = closes + 200 + len;
    restart_in(closes - 1);
    wait (env.cycle >= slot_cycle(closes - 1) + 4);
    planned++;
    abort_expect(planned, 1, "restart in the last window slot");

    // restart in the slot where the window would open, then the window of the new numbering
    opens = closes - 1 + 200;
    restart_in(opens);
    wait (env.cycle >= slot_cycle(opens + 200 - 2));
    abort_expect(planned, 0, "restart in the slot where the window would open");
    wait (env.cycle >= slot_cycle(opens + 200 + len) + 4);
    planned++;
    abort_expect(planned, 1, "window after a restart where the window would open");

    // ENABLE cleared in the last window cycle
    closes = opens + OrbitRing + 200 + len;
    env.last_slot = closes - 1;
    command_at(RegCtrl, 0, closes - 1, 3);
    env.drain();
    planned++;
    abort_expect(planned, 1, "ENABLE cleared in the last window cycle");

    // ENABLE cleared in the read cycle that closes the window
    run_again(2);
    env.last_slot = 200 + len;
    command_at(RegCtrl, 0, 200 + len, 0);
    env.drain();
    planned++;
    abort_expect(planned, 1, "ENABLE cleared in the read cycle that closes the window");

    // ENABLE cleared in the cycle before a restart inside the window
    run_again(3);
    restart_in(202);
    env.last_slot = 201;
    command_at(RegCtrl, 0, 201, 3);
    env.drain();
    planned++;
    abort_expect(planned, 1, "ENABLE cleared in the cycle before a restart in the window");

    // the window at crossing 0: a run that starts in it
    env.write(RegQuietStart, 0);
    run_again(0);
    wait (env.cycle >= slot_cycle(len) + 4);
    planned++;
    abort_expect(planned, 1, "run start in the window");

    // a restart where the window closes opens the window of the new numbering at once
    closes = OrbitRing + len;
    restart_in(closes);
    wait (env.cycle >= slot_cycle(closes) + 4);
    planned++;
    abort_expect(planned, 1, "restart where the window at crossing 0 closes");
    wait (env.cycle >= slot_cycle(closes + len) + 4);
    planned++;
    abort_expect(planned, 1, "window opened by that restart");

    // ENABLE cleared in a restart cycle inside the window ends two windows
    restart = closes + OrbitRing + 1;
    restart_in(restart);
    env.last_slot = restart;
    command_at(RegCtrl, 0, restart, 0);
    env.drain();
    planned += 2;
    abort_expect(planned, 1, "ENABLE cleared in a restart cycle inside the window");

    // a window long enough completes the commit
    env.write(RegQuietLen, copy_slots() + 10);
    run_again(1);
    model_tests.wait_commits(2);
    env.last_slot = now_slot() + 10;
    env.stop_run();
    env.drain();
    commit_expect(2, planned, 0, "long window after the coinciding ends");
    print_summary();
    check_latency();
    counters_check();
  endtask

  // two STATUS reads back to back, the first set up in the given cycle and the second two cycles
  // later, each against the testbench's STATUS of its setup cycle
  task status_pair(longint first, string what);
    nb_apb_txn txns[2];
    bit [31:0] value;
    env.check(env.cycle < first - 12, $sformatf("%s: reads planned too late", what));
    wait (env.cycle >= first - 12);
    env.wait_apb_idle();
    wait (env.cycle >= first - 1);
    foreach (txns[i]) begin
      txns[i] = new();
      txns[i].addr = RegStatus;
      env.apb.push(txns[i]);
    end
    wait (txns[1].done);
    foreach (txns[i])
      env.check(txns[i].start_cycle == first + 2 * i && env.status_at(txns[i].start_cycle, value
                ) && (txns[i].rdata & 32'hFF1F) == (value & 32'hFF1F), $sformatf(
                "%s: STATUS 0x%08h set up in cycle %0d, planned %0d, the testbench 0x%08h",
                what,
                txns[i].rdata,
                txns[i].start_cycle,
                first + 2 * i,
                value & 32'hFF1F
                ));
  endtask

  // MODEL_DATA and STATUS reads at the cycle in which a resync restart in mid-copy aborts the
  // copy. The window ends in the cycle before the restart cycle R, and the copy stops at once,
  // so a read whose first access cycle is R - 1 is refused and one whose first access cycle is
  // R is answered. STATUS set up in R - 1 shows the copy, and set up in R shows it stopped. A copy
  // shorter than a restart that a resync in it can schedule (below 8 trees) leaves only the
  // restart in the window before the copy can start, and the reads there are answered.
  task restart_copy_read();
    int     orbit_slots = 400;
    int     window_start = 100;
    int     offset;
    int     address;
    bit     in_copy;
    bit     refused;
    longint opens;
    longint restart;
    longint at;
    reset_block(0);
    timing(orbit_slots, window_start, 80, 0, LinkEnAll);
    env.write(RegResyncDelay, ResyncDelayMin);
    env.load_sine();
    decision_setup(1);
    env.write(RegIntEnable, 32'hFF);
    env.load_model(case_model(TbBuild == BuildTower ? "ens_twr_1.hex" : "ens_rand_4.hex"));
    env.lead = '{1, 0, 2, 3};
    env.send_links = LinkEnAll;
    env.first_slot = 4;
    env.last_slot = 8 * orbit_slots;
    traffic_everywhere(0, env.last_slot);
    env.start_run(0, 1);
    model_tests.wait_commits(1);
    offset  = model_tests.pulse_in_copy(100);
    in_copy = offset > 0;
    if (!in_copy) offset = 8 - env.resync_delay;

    for (int k = 0; k < 4; k++) begin
      string what;
      what = k == 0 ? "first access cycle R - 1" : (k == 1 ? "first access cycle R" :
                                                     (k == 2 ? "STATUS set up in R - 1 and R + 1" :
                                                          "STATUS set up in R and R + 2"));
      env.load_model(model_tests.variant(8));
      env.write(RegModelAddr, RowBias << 4 | 5);
      opens = model_tests.window_opens(now_slot() + 16);
      command_at(RegCtrl, CtrlEnable | CtrlCommit, opens - 8, 1);
      restart = model_tests.resync_at(slot_cycle(opens) + offset);
      env.check(restart == opens + (offset + env.resync_delay + 3) / 4, $sformatf(
                "restart in slot %0d, window opened in %0d", restart, opens));
      at = slot_cycle(restart);
      if (k >= 2) status_pair(at + k - 3, what);
      else begin
        void'(nbm_reg_read(int'(RegModelAddr), address));
        shadow_read_at(at + k, what, refused);
        env.check(refused == (k == 0 && in_copy), $sformatf(
                  "%s: MODEL_DATA read refused %0d, the restart in cycle %0d, the copy %s",
                  what,
                  refused,
                  at,
                  in_copy ? "stopped at the end of cycle R - 1" : "never started"
                  ));
        model_addr_check(refused ? address : address + 1, what);
      end
      wait (env.cycle >= at + 4);
      env.check(env.commit.aborts == k + 1 && env.commit.pending, $sformatf(
                "%s: %0d aborts", what, env.commit.aborts));
      model_tests.wait_commits(k + 2);
    end

    // ENABLE cleared in mid-copy ends the window in the access cycle a of the write, and a STATUS
    // read that follows it on the bus is set up in a + 1
    env.load_model(model_tests.variant(8));
    env.write(RegModelAddr, RowBias << 4);
    opens = model_tests.window_opens(now_slot() + 16);
    command_at(RegCtrl, CtrlEnable | CtrlCommit, opens - 8, 1);
    // about half way through the copy, 10 slots in at 128 trees
    at = opens + (env.num_rows > 80 ? 10 : (env.num_rows + 2) / 8);
    env.last_slot = at;
    begin
      nb_apb_txn clear = new();
      nb_apb_txn status = new();
      bit [31:0] value;
      wait (env.cycle >= slot_cycle(at) - 12);
      env.wait_apb_idle();
      wait (env.cycle >= slot_cycle(at) - 1);
      clear.write = 1;
      clear.addr  = RegCtrl;
      clear.data  = 0;
      clear.strb  = 4'hF;
      status.addr = RegStatus;
      env.apb.push(clear);
      env.apb.push(status);
      wait (status.done);
      env.check(clear.done_cycle == slot_cycle(at
                ) + 1 && status.start_cycle == clear.done_cycle + 1 && env.status_at(
                status.start_cycle, value) && (status.rdata & 32'hFF1F) == (value & 32'hFF1F),
                $sformatf(
                "ENABLE cleared in %0d in mid-copy: STATUS 0x%08h set up in %0d, testbench 0x%08h",
                clear.done_cycle,
                status.rdata,
                status.start_cycle,
                value & 32'hFF1F
                ));
    end
    env.drain();
    env.check(env.commit.aborts == 5 && env.commit.pending, "the disable did not abort the copy");
    plan_clear();
    env.first_slot = 4;
    env.last_slot  = 2 * orbit_slots;
    traffic_everywhere(0, env.last_slot);
    env.start_run(0, 0);
    model_tests.wait_commits(6);
    env.last_slot = now_slot() + 10;
    env.stop_run();
    env.drain();
    print_summary();
    commit_expect(6, 5, 0, "after the copies aborted by restarts and a disable");
    check_latency();
    counters_check();
  endtask

  // the biases and one random tree word change
  task model_step();
    bit [95:0] bias;
    int        row;
    for (int c = 0; c < 4; c++) bias[18*c+:18] = 18'(int'(env.rng.below(6000)) - 3000);
    env.post(RegModelAddr, RowBias << 4);
    for (int w = 0; w < 3; w++) env.post(RegModelData, bias[32*w+:32]);
    row = 2 * int'(env.rng.below(env.num_trees)) + 1;
    env.post(RegModelAddr, 32'(row << 4) | 32'(3 + env.rng.below(13)));
    env.post(RegModelData, env.rng.word());
    env.wait_apb_idle();
  endtask

  // Commits one per orbit in a short orbit, 258 of them, each after a change to the biases and to
  // one tree word, so the two banks always differ. EPOCH and the epoch of every decision wrap
  // from 255 to 0 with the model still valid. A capture made at epoch 2 is replayed at epoch 2
  // again, 256 commits later. SPY_STATUS.committed reads 1 although the epoch is the same, and
  // the replayed decisions carry epoch 2 and come from the model committed last.
  task epoch_wrap();
    int            commits = 258;
    int            window_len;
    int            orbit_slots;
    int            captured = 16;
    int            epoch_zero;
    longint        arm_slot;
    longint        play_slot;
    longint        replay_slots  [$];
    bit     [31:0] value;
    window_len  = copy_slots() + 4;
    orbit_slots = window_len + 24;
    reset_block(0);
    timing(orbit_slots, 0, window_len, 0, LinkEnAll);
    env.load_sine();
    decision_setup(1);
    env.write(RegIntEnable, 32'hFF);
    env.load_model(case_model(TbBuild == BuildTower ? "ens_twr_1.hex" : "ens_rand_6.hex"));
    env.lead = '{3, 1, 0, 2};
    env.send_links = LinkEnAll;
    env.first_slot = 4;
    env.last_slot = (commits + 1) * orbit_slots;
    traffic_everywhere(0, env.last_slot);
    env.board.keep = 1;
    env.start_run(0, 1);

    for (int k = 1; k < commits; k++) begin
      model_tests.wait_commits(k);
      env.check(env.commit.copy_start == slot_cycle((k - 1) * orbit_slots), $sformatf(
                "copy %0d started in cycle %0d, its window opened in %0d",
                k,
                env.commit.copy_start,
                slot_cycle(
                    (k - 1) * orbit_slots
                )
                ));
      if (k >= 254 && k <= 257) begin
        env.read_check(RegEpoch, k % 256, 32'hFFFF_FFFF, $sformatf("EPOCH after commit %0d", k));
        env.read(RegStatus, value);
        env.check(value[3] && value[15:8] == 8'(k), $sformatf(
                  "STATUS 0x%08h after commit %0d", value, k));
        env.check_status();
      end
      // the request waits for the window to close, in which it would abort
      model_step();
      wait (env.cycle >= slot_cycle((k - 1) * orbit_slots + window_len));
      env.write(RegCtrl, CtrlEnable | CtrlCommit);
      env.check(env.commit.pending && env.cycle < slot_cycle(k * orbit_slots) - 1, $sformatf(
                "commit %0d requested in cycle %0d, its window opens in %0d",
                k + 1,
                env.cycle,
                slot_cycle(
                    k * orbit_slots
                )
                ));
      if (k == 2) begin
        arm_slot = (k - 1) * orbit_slots + window_len + 5;
        command_at(RegSpyCtrl, SpyArm, arm_slot, 2);
        command_at(RegSpyCtrl, SpyStop, arm_slot + captured, 2);
        env.check(env.spy_ring.size() == captured && env.spy_ring[0].epoch == 2, $sformatf(
                  "%0d entries captured, the first with epoch %0d",
                  env.spy_ring.size(),
                  env.spy_ring[0].epoch
                  ));
      end
    end
    model_tests.wait_commits(commits);

    // the replay at the same epoch, 256 commits later
    spy_status_check(4'h2, "SPY_STATUS after 256 commits since the capture");
    env.read(RegSpyStatus, value);
    env.check(value[4] == 1'b1, "SPY_STATUS.committed clear after 256 commits");
    env.read_check(RegEpoch, commits % 256, 32'hFFFF_FFFF, "EPOCH before the replay");
    env.write(RegSpyStart, 0);
    env.write(RegSpyLen, captured);
    play_slot = commits * orbit_slots + window_len + 1;
    command_at(RegSpyCtrl, SpyPlay, play_slot, 1);
    env.check(env.play_active, "PLAY refused");
    while (env.play_active) env.wait_cycles(1);
    poll(RegSpyStatus, 3, 0, 100, "playback end");
    env.wait_cycles(LatencySpec + 8);
    foreach (env.board.kept[s]) begin
      if (env.board.kept[s].playback === 1'b1) replay_slots.push_back(s);
      else if (env.board.kept[s].epoch == 0 && env.board.kept[s].error === 1'b0) epoch_zero++;
    end
    env.check(replay_slots.size() == captured, $sformatf(
              "%0d replayed decisions, %0d entries played", replay_slots.size(), captured));
    foreach (replay_slots[j])
      env.check(
          env.board.kept[replay_slots[j]].epoch == 8'(commits), $sformatf(
          "replay in slot %0d has epoch %0d", replay_slots[j], env.board.kept[replay_slots[j]].epoch
          ));
    $display("%0d of %0d replays differ from their capture, %0d unerrored events at epoch 0",
             env.replay_changed, captured, epoch_zero);
    env.check(epoch_zero != 0, "no unerrored event at epoch 0 after the wrap");
    spy_readout(0, captured, 100);

    env.last_slot = now_slot() + 10;
    env.stop_run();
    env.drain();
    print_summary();
    env.check(env.commit.dones == commits && env.commit.aborts == 0, $sformatf(
              "%0d commits and %0d aborts", env.commit.dones, env.commit.aborts));
    check_latency();
    counters_check();
    env.check_status();
  endtask

  // random mix
  function void count(string what);
    if (outcomes.exists(what)) outcomes[what]++;
    else outcomes[what] = 1;
  endfunction

  // a third of the rows drawn are tail rows, which a uniform draw would reach about once in
  // fifty writes at 128 trees
  function int existing_row();
    int row;
    if (env.rng.chance(33)) return RowBias + int'(env.rng.below(5));
    row = int'(env.rng.below(2 * env.num_trees + 5));
    return row < 2 * int'(env.num_trees) ? row : RowBias + row - 2 * int'(env.num_trees);
  endfunction

  task random_request();
    env.write(RegCtrl, CtrlEnable | CtrlCommit);
    count(
        env.commit.pending_from == env.cycle + 1 ? "commit request" :
              "commit request while one waits or copies");
  endtask

  task random_shadow_write();
    int words;
    env.write(RegModelAddr, existing_row() << 4 | int'(env.rng.below(16)));
    words = 1 + env.rng.below(4);
    for (int k = 0; k < words; k++) begin
      nb_apb_txn txn = new();
      txn.write = 1;
      txn.addr  = RegModelData;
      txn.data  = env.rng.word();
      txn.strb  = env.rng.chance(5) ? 4'(env.rng.below(15)) : 4'hF;
      env.apb.push(txn);
      wait (txn.done);
      if (txn.strb != 4'hF) count("shadow write with a partial strobe");
      else if (!txn.err) count("shadow write");
      else if (env.commit.copying) count("shadow write refused during a copy");
      else if (env.commit.pending) count("shadow write refused while a commit waits");
      else count("shadow write refused past the rows");
    end
  endtask

  task random_shadow_read();
    int words;
    bit refused;
    if (env.rng.chance(50)) env.write(RegModelAddr, existing_row() << 4 | int'(env.rng.below(16)));
    words = 1 + env.rng.below(4);
    for (int k = 0; k < words; k++) begin
      shadow_read("random read", refused);
      if (!refused) count("shadow read");
      else if (env.commit.copying) count("shadow read refused during a copy");
      else count("shadow read refused past the rows");
    end
  endtask

  // the slots whose records a resync in cycle t can flag, kept away from spy commands
  function void resync_errors(longint t);
    for (longint s = (t - env.base) / 4 - 1; s <= (t - env.base) / 4 + 5; s++)
    fault_slots.push_back(s);
  endfunction

  // a resync by the pin or by CTRL.RESYNC, with the upstream moving to the new numbering at the
  // restart, and no other restart until it has taken effect
  task random_resync(ref longint restart_due);
    longint t;
    longint slot;
    int     phase;
    if (env.restart_slot >= 0 || now_slot() < restart_due + 20) return;
    if (env.rng.chance(60)) begin
      t = env.cycle + 40 + env.rng.below(240);
      restart_due = model_tests.resync_at(t);
      resync_errors(t);
      count("pin resync");
      return;
    end
    slot = now_slot() + 12 + env.rng.below(40);
    phase = env.rng.below(4);
    t = slot_cycle(slot) + phase;
    restart_due = (t + env.resync_delay - env.base + 3) / 4;
    env.upstream_restarts.push_back(restart_due);
    resync_errors(t);
    command_at(RegCtrl, CtrlEnable | CtrlResync, slot, phase);
    env.check(
        env.restart_slot == restart_due, $sformatf(
        "CTRL.RESYNC scheduled the restart at slot %0d, expected %0d", env.restart_slot, restart_due
        ));
    count("CTRL.RESYNC");
  endtask

  // a capture, a stop, a playback of a random range or a short readout, by the state of the spy
  task random_spy();
    bit        [31:0] keep;
    int               entries;
    int               length;
    nb_apb_txn        txn;
    spy_settle();
    keep = env.spy_stop_on_error ? SpyStopOnError : 0;
    entries = env.spy_ring.size();
    if (env.spy_capturing) begin
      if (env.spy_total < 20) return;
      env.write(RegSpyCtrl, SpyStop | keep);
      count("capture stop");
      return;
    end
    if (env.spy_stopping || env.spy_reading || env.play_active || env.spy_playing) return;
    if (env.spy_stopped && entries > 4 && env.running && env.rng.chance(60)) begin
      length = 1 + env.rng.below(entries < 40 ? entries : 40);
      env.write(RegSpyStart, env.rng.below(entries));
      env.write(RegSpyLen, length);
      spy_settle();
      txn = new();
      txn.write = 1;
      txn.addr = RegSpyCtrl;
      txn.data = SpyPlay | keep;
      txn.strb = 4'hF;
      env.apb.push(txn);
      wait (txn.done);
      count(
          txn.err ? "playback refused" : (env.commit.pending ?
                                            "playback with a commit waiting" : "playback"));
      return;
    end
    if (env.spy_stopped && entries > 0 && env.rng.chance(40)) begin
      length = 1 + env.rng.below(entries < 6 ? entries : 6);
      env.write(RegSpyStart, env.rng.below(entries));
      env.write(RegSpyLen, length);
      spy_settle();
      env.write(RegSpyCtrl, SpyRead | keep);
      count("readout");
      return;
    end
    env.write(RegSpyCtrl, SpyArm | (env.rng.chance(50) ? SpyStopOnError : 0));
    count("capture armed");
  endtask

  // one run with a window of random place and length, ended by a disable at a random cycle
  task random_run(int run);
    int     orbit_slots;
    int     window_start;
    int     window_len;
    int     phase;
    int     pick;
    int     aborts;
    longint end_slot;
    longint stop_slot;
    longint restart_due;
    bit     quiet;
    bit     timing_refused;
    orbit_slots = 300 + env.rng.below(300);
    case (env.rng.below(
        4
    ))
      0: window_len = copy_slots() - 1 - env.rng.below(2);
      1: window_len = copy_slots();
      2: window_len = copy_slots() + 1 + env.rng.below(40);
      default: window_len = 2 * copy_slots() + 8 + env.rng.below(20);
    endcase
    if (window_len < 1) window_len = 1;
    window_start = env.rng.below(orbit_slots - window_len / 2);
    timing(orbit_slots, window_start, window_len, env.rng.below(64), LinkEnAll);
    env.write(RegResyncDelay, ResyncDelayMin + env.rng.below(40));
    plan_clear();
    fault_slots.delete();
    foreach (env.lead[l]) env.lead[l] = env.rng.below(4);
    env.send_links = LinkEnAll;
    env.first_slot = 4;
    end_slot = (2 + env.rng.below(3)) * orbit_slots;
    env.last_slot = end_slot + 200;
    quiet = env.rng.chance(50);
    for (longint s = 0; s <= env.last_slot; s++)
      if (!quiet || env.rng.chance(20)) env.intrude[s] = 1;
    random_faults(8, env.last_slot - 10, 3, -1000, -1000);
    foreach (env.faults[key]) fault_slots.push_back(key / 4);
    $display("run %0d: orbit %0d, window %0d from %0d (copy %0d slots), %s window, leads %p", run,
             orbit_slots, window_len, window_start, copy_slots(), quiet ? "quiet" : "busy",
             env.lead);
    aborts = env.commit.aborts;
    if (run % 3 == 1 || env.rng.chance(20)) begin
      env.write(RegCtrl, CtrlEnable | CtrlResync);
      count("run start by CTRL");
    end else begin
      phase = env.rng.below(4);
      env.start_run(phase, env.rng.chance(50));
      count("run start by the pin");
    end
    restart_due = -1000;

    while (now_slot() < end_slot) begin
      pick = env.rng.below(100);
      if (pick < 6) random_request();
      else if (pick < 24) random_shadow_write();
      else if (pick < 36) random_shadow_read();
      else if (pick < 41) random_resync(restart_due);
      else if (pick < 51) random_spy();
      else if (pick < 58) env.check_status();
      else if (pick < 60) begin
        env.refused(1, RegQuietLen, window_len);
        count("timing write while enabled");
      end else if (pick < 64) env.wait_cycles(200 + env.rng.below(400));
      else env.wait_cycles(env.rng.below(60));
    end

    // a disable at a random cycle, sometimes by a write of COMMIT alone
    spy_settle();
    stop_slot = now_slot() + 12 + env.rng.below(20);
    command_at(RegCtrl, env.rng.chance(25) ? CtrlCommit : 0, stop_slot, env.rng.below(4));
    env.drain();
    while (env.spy_reading) env.wait_cycles(1);
    env.wait_cycles(8);
    counters_check();
    env.check_status();
    $display("run %0d: %0d commits and %0d aborts so far, %0d aborts in this run", run,
             env.commit.dones, env.commit.aborts, env.commit.aborts - aborts);
  endtask

  // A random mix over several runs: commit requests at any time, shadow writes with full and
  // partial strobes, shadow reads, resyncs by the pin and by CTRL.RESYNC, captures, readouts and
  // playbacks, link faults, timing writes refused while enabled, and each run ended by clearing
  // ENABLE at a random cycle. Each run draws its orbit, window, output delay, resync delay and
  // leads. Every decision, access outcome, shadow word read, STATUS read and spy beat is compared
  // with the models, the shadow is read back whole at the end, and each kind of outcome must occur.
  task model_random();
    int    runs = 8;
    string required[$];
    void'($value$plusargs("runs=%d", runs));
    reset_block(0);
    env.load_sine();
    decision_setup(1);
    env.write(RegIntEnable, 32'hFF);
    env.load_model(case_model(TbBuild == BuildTower ? "ens_twr_2.hex" : "ens_rand_2.hex"));
    env.write(RegCtrl, CtrlCommit);
    for (int run = 0; run < runs; run++) random_run(run);
    shadow_sweep("after the random runs");
    print_summary();
    foreach (outcomes[what]) $display("  %-45s %0d", what, outcomes[what]);
    $display("%0d commits, %0d aborts, %0d replayed decisions, %0d shadow words compared",
             env.commit.dones, env.commit.aborts, env.board.replayed, shadow_compared);
    env.check(env.commit.dones >= (env.num_trees >= 32 ? 4 : 2) && env.commit.aborts >= 1,
              $sformatf("%0d commits and %0d aborts", env.commit.dones, env.commit.aborts));
    env.check(env.cause_count[CauseResync] != 0, "no event flagged by a resync");
    required = '{
        "commit request",
        "commit request while one waits or copies",
        "shadow write",
        "shadow write with a partial strobe",
        "shadow write refused while a commit waits",
        "shadow read",
        "pin resync",
        "CTRL.RESYNC",
        "playback",
        "playback with a commit waiting",
        "readout",
        "capture armed",
        "capture stop",
        "run start by CTRL",
        "run start by the pin"
    };
    // a copy of a small build lasts a few cycles and is rarely met by a random access
    if (env.num_trees >= 32) begin
      required.push_back("shadow write refused during a copy");
      required.push_back("shadow read refused during a copy");
      env.check(env.commit.aborts >= 3, $sformatf("%0d aborts", env.commit.aborts));
    end
    foreach (required[i])
      env.check(outcomes.exists(required[i]), $sformatf("no case of %s", required[i]));
    check_latency();
    counters_check();
  endtask
endclass
