// CTRL writes and commits that meet a scheduled resync restart
class nb_ttc_tests extends nb_tests;
  localparam int OrbitSlots = 400;
  localparam int WindowStart = 100;
  localparam int WindowLen = 80;

  function new(nb_env env);
    super.new(env);
  endfunction

  task run_ttc(string name);
    case (name)
      "restart_edges": restart_edges();
      default: begin
        $display("TEST FAILED: unknown ttc test %s", name);
        $fatal(1, "unknown test");
      end
    endcase
  endtask

  function string offset_text(int delta);
    return delta < 0 ? $sformatf("R%0d", delta) : (delta == 0 ? "R" : $sformatf("R+%0d", delta));
  endfunction

  // a fresh block with one-orbit monitor windows and the model committed in the first window
  task setup_run(int resync_phase);
    reset_block(0);
    timing(OrbitSlots, WindowStart, WindowLen, 0, LinkEnAll);
    env.load_sine();
    decision_setup(1);
    env.write(RegIntEnable, 32'hFF);
    env.write(RegMonWindow, 1);
    env.load_model(case_model(TbBuild == BuildTower ? "ens_twr_1.hex" : "ens_rand_2.hex"));
    env.lead = '{0, 2, 1, 3};
    env.send_links = LinkEnAll;
    env.first_slot = 4;
    env.last_slot = 4 * OrbitSlots;
    env.board.keep = 1;
    env.board.kept.delete();
    env.start_run(resync_phase, 1);
    model_tests.wait_commits(1);
  endtask

  // MON_SEQ against the monitor model, once every snapshot in flight has landed
  task mon_seq_check(string what, output int value);
    bit [31:0] data;
    env.mon_settle();
    env.read(RegMonSeq, data);
    value = nbm_mon_read(int'(RegMonSeq));
    env.check(data == 32'(value), $sformatf("%s: MON_SEQ %0d, the model %0d", what, data, value));
  endtask

  // CTRL.ENABLE cleared by a write whose access cycle is the restart cycle R of a pin resync plus
  // the offset. The run stops from the cycle after the access cycle, so only a clear in R
  // itself lets the restart take effect.
  task clear_case(int offset);
    longint    restart;
    nb_apb_txn txn;
    int        seq_before;
    int        seq_after;
    string     what;
    what = $sformatf("ENABLE cleared in %s", offset_text(offset));
    setup_run(offset + 2);
    env.write(RegIntCause, 32'hFF);
    mon_seq_check({what, ", before the resync"}, seq_before);

    restart = model_tests.resync_at(env.base + 4 * (now_slot() + 20) + 1);
    env.last_slot = restart + 4;
    model_tests.access_at(1, RegCtrl, 0, env.base + 4 * restart + offset, txn);
    env.check(!txn.err, $sformatf("%s: the write was refused", what));
    env.drain();

    mon_seq_check({what, ", after the run"}, seq_after);
    $display("%s: MON_SEQ %0d before the restart and %0d after it", what, seq_before, seq_after);
    env.check(seq_after == seq_before + (offset == 0 ? 1 : 0), $sformatf(
              "%s: the monitor model took %0d snapshots", what, seq_after - seq_before));
    env.check(env.board.kept.exists(restart) == (offset == 0), $sformatf(
              "%s: decision of the restart slot %0d %s", what, restart,
              env.board.kept.exists(restart) ? "made" : "missing"));
    env.check(env.board.kept.exists(restart - 1), $sformatf(
              "%s: no decision for the slot %0d before the restart", what, restart - 1));
    counters_check();
    env.check_status();
  endtask

  // A pin resync in the cycle in which the window opens with a commit pending, and one in the
  // cycle before. The restart counts as scheduled from the resync cycle, so in both cases the
  // copy does not start and the restart ends the window in an abort. The retry then completes.
  task copy_cases();
    int     offsets[2] = '{0, -1};
    longint request;
    setup_run(1);
    env.write(RegIntCause, 32'hFF);
    // the request waits for the first window to close, which would otherwise abort it
    request = now_slot() + 8;
    while (env.window_open(request - 1)) request++;
    command_at(RegCtrl, CtrlEnable | CtrlCommit, request, 2);
    foreach (offsets[i]) begin
      longint    opens;
      longint    pulse;
      longint    restart;
      int        aborts;
      nb_apb_txn txn;
      bit [31:0] kept;
      string     what;
      what = $sformatf("pin resync %0d cycles after the window opens", offsets[i]);
      opens = model_tests.window_opens(now_slot() + 16);
      aborts = env.commit.aborts;
      pulse = env.base + 4 * opens + offsets[i];
      restart = model_tests.resync_at(pulse);
      model_tests.access_at(0, RegStatus, 0, pulse + 3, txn);
      env.check(env.status_at(txn.start_cycle, kept) && (txn.rdata & 32'hFF1F) == (kept & 32'hFF1F),
                $sformatf(
                "%s: STATUS 0x%08h set up in cycle %0d, the model keeps 0x%08h",
                what,
                txn.rdata,
                txn.start_cycle,
                kept & 32'hFF1F
                ));
      env.check(env.commit.pending && !env.commit.copying, $sformatf(
                "%s: the model started the copy", what));
      wait (env.cycle >= env.base + 4 * restart + 4);
      env.check(env.commit.aborts == aborts + 1, $sformatf(
                "%s: %0d aborts at the restart", what, env.commit.aborts - aborts));
      counters_check();
    end
    model_tests.wait_commits(2);
    env.last_slot = now_slot() + 8;
    env.stop_run();
    env.drain();
    counters_check();
    env.check_status();
  endtask

  task restart_edges();
    for (int offset = -2; offset <= 0; offset++) clear_case(offset);
    copy_cases();
    print_summary();
    check_latency();
  endtask
endclass
