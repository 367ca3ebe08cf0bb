typedef struct {
  bit     pending;
  bit     copying;
  longint pending_from;
  longint copy_start;
  longint last_row;
  longint epoch_change;
  int     aborts;
  int     dones;
} commit_state_t;

class nb_env;
  localparam int StatusHistory = 64;

  virtual nb_top_if          bus;
  int unsigned               num_trees;
  int unsigned               num_rows;
  nb_rng                     rng;
  nb_apb_driver              apb;
  nb_link_driver             links                  [TbLinks];
  nb_resync_driver           resync;
  nb_dec_monitor             decisions;
  nb_scoreboard              board;

  longint                    cycle;
  int                        errors;
  int                        max_errors;
  bit                        verbose;
  int                        checks;
  longint                    watchdog;

  // reset
  longint                    reset_release;
  bit                        in_reset;
  longint                    ready_cycle;
  int                        exit_edges;
  bit                        reset_probe;

  // register mirror
  int                        orbit_len;
  int                        resync_delay;
  int                        out_delay;
  bit               [   3:0] link_en;
  int                        quiet_start;
  int                        quiet_len;
  bit                        enabled;
  int                        model_row;
  int                        model_word;
  bit               [   7:0] cause_seen;
  bit               [   7:0] int_enable;
  // INT_CAUSE and INT_ENABLE as a read completing in this cycle and irq_o see them
  bit               [   7:0] cause_shown;
  bit               [   7:0] enable_shown;

  // slots and crossings, mirrored from the alignment model
  bit                        run_known;
  bit                        running;
  longint                    base;
  longint                    restart_slot;
  bit                        window_prev;

  // alignment model inputs of this cycle and its read
  beat_t                     link_beats             [TbLinks];
  bit                        align_enable;
  bit                        resync_now;
  longint                    model_base;
  bit                        align_read;
  bit                        align_event;
  longint                    align_slot;
  int                        align_crossing;
  bit                        align_restart;
  bit                        align_window;
  int                        align_cause;
  int                        align_link_err;
  bit               [1023:0] align_payload;
  longint                    align_last_beat;

  // commit
  commit_state_t             commit;
  bit                        model_valid;

  // shadow words written since reset, and banks that hold words never written
  bit               [  15:0] shadow_written[int];
  bit                        commit_unwritten_ok;
  bit                        bank_unknown;
  bit               [  31:0] counter_unknown;

  // STATUS as the block samples it, for the last cycles
  bit               [  31:0] status_seen[longint];
  // last setup cycle in which STATUS.running reads 1 after an ENABLE clear
  longint                    running_until;
  // COMMIT_DONE of a finished copy, readable from this cycle

  // upstream
  int                        lead                   [      4];
  longint                    lead_switch_slot       [      4];
  int                        lead_after             [      4];
  longint                    clean_from_slot;
  int                        errored_late;
  bit               [   3:0] send_links;
  longint                    first_slot;
  longint                    last_slot;
  longint                    next_plan_slot;
  longint                    upstream_restarts      [      $];
  fault_e                    faults[longint];
  bit               [1023:0] crafted[longint];
  bit                        intrude[longint];
  int                        pt_range;
  int                        tie_percent;
  int                        sent_events;

  // statistics
  int                        events_read;
  int                        errored_read;
  int                        total_events;
  int                        total_errored;
  int                        cause_count            [      6];
  int                        errored_slots[longint];

  // spy
  nb_rng                     spy_rng;
  int                        spy_ready_percent;
  bit                        spy_capturing;
  bit                        spy_stop_on_error;
  bit                        spy_stopped;
  bit                        spy_stopping;
  longint                    spy_settle_until;
  spy_entry_t                spy_ring               [      $];
  int                        spy_total;
  int                        spy_start;
  int                        spy_len;
  bit                        spy_reading;
  spy_beat_t                 spy_beats              [      $];
  int                        spy_beats_checked;
  bit                        spy_hold;
  bit               [  63:0] spy_hold_data;
  bit                        spy_hold_last;
  bit                        play_active;
  longint                    play_first_slot;
  spy_entry_t                play_queue             [      $];
  longint                    play_end_cycle;
  int                        replay_changed;

  // spy status cycles
  longint                    spy_last_read;
  longint                    spy_stop_due;
  longint                    spy_read_clear;
  bit                        spy_playing;
  longint                    play_clear;
  bit               [   3:0] spy_flags_now;
  bit               [   3:0] spy_flags_prev;
  longint                    spy_capture_change;
  // events captured as SPY_STATUS and SPY_FIRST count them, by setup cycle
  int                        spy_total_seen[longint];
  // causes due after the accesses of a later or the current cycle
  longint                    cause_at               [      $];
  int                        cause_bit              [      $];
  // cycles in which each spy cause first reads set
  longint                    spy_stopped_cycles     [      $];
  longint                    spy_done_cycles        [      $];
  bit                        irq_watch;
  bit                        spy_last_held;

  // monitor windows as the reader sees them
  int                        mon_window;
  int                        mon_length;
  int                        mon_orbits;
  nb_mon_snapshot            mon_snaps              [      $];
  int                        mon_cause_next;
  longint                    link_error_at          [      $];
  longint                    link_error_last;

  // events that a test's PRESCALE write may meet, by slot: the algorithm written, whether the
  // test checks its word bit itself, and the expected decision kept for the test
  int                        trace_algo[longint];
  bit                        trace_free[longint];
  expect_t                   traced[longint];

  function new(virtual nb_top_if bus, int unsigned num_trees);
    longint unsigned seed;
    this.bus = bus;
    this.num_trees = num_trees;
    num_rows = 2 * num_trees + 5;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    rng = new(seed);
    spy_rng = new(seed + 1000);
    spy_ready_percent = 100;
    apb = new(bus, rng);
    foreach (links[l]) links[l] = new(bus, l, rng);
    resync = new(bus);
    decisions = new(bus);
    board = new(this);
    watchdog = 2_000_000;
    max_errors = 20;
    verbose = $test$plusargs("verbose");
    void'($value$plusargs("max_errors=%d", max_errors));
    void'($value$plusargs("watchdog=%d", watchdog));
    pt_range = 4096;
    tie_percent = 10;
    bus.rst_n = 1'b0;
    bus.test_mode = 1'b0;
    bus.lnk_tvalid = '0;
    bus.ttc_resync = 1'b0;
    bus.psel = 1'b0;
    bus.penable = 1'b0;
    bus.spy_tready = 1'b1;
    in_reset = 1;
    reset_release = -1;
    exit_edges = ResetExitEdges;
    clear_state();
  endfunction

  // failures
  function void fail(string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
    if (errors >= max_errors) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "too many errors");
    end
  endfunction

  function void check(bit condition, string message);
    checks++;
    if (!condition) fail(message);
  endfunction

  function void finish();
    $display(
        "checks %0d, decisions %0d, accepted %0d, trigger word bits %0d, errored %0d, errors %0d",
        checks, board.decisions, board.accepted, board.word_bits, board.errored, errors);

    // work still queued at the end
    if (board.expected.size() != 0)
      fail($sformatf("%0d expected decisions never seen, the first for crossing %0d at cycle %0d",
                     board.expected.size(), board.expected[0].crossing, board.expected[0].due));
    if (spy_beats.size() != 0)
      fail($sformatf("%0d spy readout beats never seen", spy_beats.size()));
    if (play_queue.size() != 0)
      fail($sformatf("%0d playback entries never replayed", play_queue.size()));

    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "test failed");
    end
    if (board.decisions == 0 || checks == 0) begin
      $display("TEST FAILED: nothing was checked");
      $fatal(1, "test failed");
    end
    $display("TEST PASSED");
    $finish;
  endfunction

  // state cleared by a reset of the block
  function void clear_state();
    orbit_len = OrbitLenDefault;
    resync_delay = ResyncDelayDefault;
    out_delay = 0;
    link_en = LinkEnAll;
    quiet_start = 0;
    quiet_len = 0;
    enabled = 0;
    model_row = 0;
    model_word = 0;
    cause_seen = 0;
    int_enable = 0;
    cause_shown = 0;
    enable_shown = 0;
    run_known = 0;
    running = 0;
    restart_slot = -1;
    window_prev = 0;
    commit = '{default: 0};
    model_valid = 0;
    shadow_written.delete();
    commit_unwritten_ok = 0;
    bank_unknown = 0;
    counter_unknown = 0;
    status_seen.delete();
    running_until = -1;
    nba_init(TbLinks, TbLinkWidth);
    align_enable = 0;
    resync_now   = 0;
    model_base   = -1;
    align_read   = 0;
    board.reset();
    apb.reset();
    resync.reset();
    foreach (links[l]) links[l].reset();
    faults.delete();
    crafted.delete();
    intrude.delete();
    upstream_restarts.delete();
    first_slot = 0;
    last_slot = -1;
    lead_switch_slot = '{-1, -1, -1, -1};
    events_read = 0;
    errored_read = 0;
    errored_slots.delete();
    clean_from_slot = -1;
    spy_capturing = 0;
    spy_stop_on_error = 1;
    spy_stopped = 0;
    spy_stopping = 0;
    spy_settle_until = 0;
    spy_ring.delete();
    spy_total = 0;
    spy_start = 0;
    spy_len = 0;
    spy_reading = 0;
    spy_beats.delete();
    spy_hold = 0;
    play_active = 0;
    play_queue.delete();
    spy_last_read = -1;
    spy_stop_due = 0;
    spy_read_clear = -1;
    spy_playing = 0;
    play_clear = 0;
    spy_flags_now = 0;
    spy_flags_prev = 0;
    spy_capture_change = -1;
    spy_total_seen.delete();
    cause_at.delete();
    cause_bit.delete();
    spy_last_held = 0;
    mon_window = 0;
    mon_length = 0;
    mon_orbits = 0;
    mon_snaps.delete();
    mon_cause_next = 0;
    link_error_at.delete();
    trace_algo.delete();
    trace_free.delete();
    traced.delete();
  endfunction

  // clock loop: drive in the low half, sample just after
  task run_clock();
    cycle = 0;
    #1;
    $display("ports before the first clock: tready %b pready %b dec_valid %b irq %b spy_tvalid %b",
             bus.lnk_tready, bus.pready, bus.dec_valid, bus.irq, bus.spy_tvalid);
    $display("data ports before the first clock: dec_word %h dec_crossing %h spy_tdata %h",
             bus.dec_word, bus.dec_crossing, bus.spy_tdata);
    forever begin
      @(negedge bus.clk);
      cycle++;
      if (cycle > watchdog) begin
        $display("TEST FAILED: watchdog at cycle %0d", cycle);
        $fatal(1, "watchdog");
      end
      drive();
      #1;
      sample ();
    end
  endtask

  function void drive();
    beat_t beats[TbLinks];
    bit    rise;
    if (reset_release == cycle) bus.rst_n = 1'b1;
    if (in_reset && reset_release >= 0 && cycle == reset_release + exit_edges) in_reset = 0;
    plan();
    if (in_reset) begin
      bus.psel = 1'b0;
      bus.penable = 1'b0;
      if (reset_probe && reset_release < 0) probe_apb();
    end else apb.drive(cycle);
    foreach (links[l]) beats[l] = links[l].drive(cycle);
    bus.spy_tready = spy_ready_percent >= 100 ? 1'b1 : spy_rng.chance(spy_ready_percent);
    if (spy_last_held && spy_beats.size() == 1) bus.spy_tready = 1'b0;
    rise = resync.drive(cycle);
    if (in_reset) return;
    if (rise) resync_event(cycle);
    link_beats   = beats;
    align_enable = enabled;
  endfunction

  // writes of all ones to CTRL and MASK, held on the bus while the block is in reset
  function void probe_apb();
    bus.psel = 1'b1;
    bus.penable = cycle % 2 == 1;
    bus.pwrite = 1'b1;
    bus.paddr = cycle % 4 < 2 ? RegCtrl : RegMask;
    bus.pwdata = '1;
    bus.pstrb = '1;
  endfunction

  function void sample ();
    nb_apb_txn txn;
    cause_shown  = cause_seen;
    enable_shown = int_enable;
    // every sample follows a rising edge, so the in-reset checks start at the first edge in reset
    if (in_reset) begin
      check(bus.lnk_tready == '0, "tready high in reset");
      check(bus.pready !== 1'b1, "pready high in reset");
      check(bus.dec_valid !== 1'b1, "dec_valid_o high in reset");
      check(bus.irq !== 1'b1, "irq_o high in reset");
      check(bus.spy_tvalid !== 1'b1, "spy_tvalid_o high in reset");
      return;
    end
    // tready rises one cycle after the logic leaves reset
    if (cycle == ready_cycle)
      check(bus.lnk_tready == '0, "tready high in the first cycle after reset");
    else if (bus.lnk_tready !== '1) fail($sformatf("tready %b out of reset", bus.lnk_tready));
    spy_status_step();
    txn = apb.sample(cycle);
    if (apb.current != null && apb.state == nb_apb_driver::Setup) setup_judge(apb.current);
    if (txn != null && read_cycle() && read_first(txn)) begin
      // The event read in this cycle is stamped with the state before the access, so it is read
      // first, with the old bank. The access then sees the commit done.
      access_after_read(txn);
    end else begin
      if (txn != null && commit_ends_now() && commit_access(txn)) commit_finish();
      if (txn != null) apb_done(txn);
      align_step();
      if (run_known) slot_step();
    end
    if (apb.waits > 4) fail("APB transfer without pready");
    commit_step();
    if (apb.current != null && apb.state == nb_apb_driver::Access && apb.waits == 1)
      apb.current.copy_at_access = commit.copying;
    board.step(cycle, decisions.sample(), out_delay);
    spy_sample();
    // a link flag raises LINK_ERROR in the cycle after its own, after any clear of that cycle
    while (link_error_at.size() != 0 && link_error_at[0] <= cycle) begin
      cause_seen[IrqLinkError] = 1;
      void'(link_error_at.pop_front());
    end
    for (int i = cause_at.size() - 1; i >= 0; i--) begin
      if (cause_at[i] > cycle) continue;
      cause_seen[cause_bit[i]] = 1;
      cause_at.delete(i);
      cause_bit.delete(i);
    end
    while (mon_cause_next < mon_snaps.size() && mon_snaps[mon_cause_next].change <= cycle) begin
      cause_seen[IrqMonSnapshot] = 1;
      mon_cause_next++;
    end
    status_seen[cycle] = status_now();
    if (status_seen.exists(cycle - StatusHistory)) status_seen.delete(cycle - StatusHistory);
    // an event read in this cycle is counted from the second cycle after it
    spy_total_seen[cycle+1] = spy_total - (spy_last_read == cycle ? 1 : 0);
    if (spy_total_seen.exists(cycle + 1 - StatusHistory))
      spy_total_seen.delete(cycle + 1 - StatusHistory);
  endfunction

  // STATUS in force in this cycle, after its read and commit step
  function bit [31:0] status_now();
    bit pending;
    pending = commit.pending && cycle >= commit.pending_from;
    // the copying bit is sampled one cycle behind the copy start
    return 32'(running || cycle <= running_until) | 32'(pending) << 1 |
        32'(commit.copying && cycle > commit.copy_start) << 2 | 32'(model_valid) << 3 |
        32'(restart_slot >= 0) << 4 | 32'(commit.dones % 256) << 8;
  endfunction

  // STATUS as a read set up in the given cycle returns it
  function bit status_at(longint setup, output bit [31:0] value);
    value = 0;
    if (!status_seen.exists(setup)) return 0;
    value = status_seen[setup];
    return 1;
  endfunction

  // events captured as a read set up in the given cycle counts them, before the ring limit
  function bit spy_total_at(longint setup, output int total);
    total = 0;
    if (spy_total_seen.exists(setup)) begin
      total = spy_total_seen[setup];
      return 1;
    end
    return setup <= ready_cycle;
  endfunction

  function bit read_cycle();
    return run_known && cycle >= base && (cycle - base) % 4 == 0;
  endfunction

  function bit spy_command(nb_apb_txn txn);
    return txn.write && txn.addr == RegSpyCtrl && (txn.data & (SpyArm | SpyStop | SpyPlay)) != 0;
  endfunction

  // a CTRL.ENABLE clear acts from the next cycle, so the slot of its access cycle is still read
  function bit disable_write(nb_apb_txn txn);
    return txn.write && txn.addr == RegCtrl && !txn.data[0] && enabled;
  endfunction

  // Accesses that act after the read of their completion cycle. A window that starts in the
  // access cycle of a MON_WINDOW write takes the old length.
  function bit read_first(nb_apb_txn txn);
    return commit_ends_now() && commit_access(txn) || spy_command(txn) || disable_write(txn) ||
        txn.write && txn.addr == RegMonWindow;
  endfunction

  // a resync written here is given to the read of this cycle, as in every other cycle
  function void access_after_read(nb_apb_txn txn);
    bit resync_written;
    resync_written = txn.write && txn.addr == RegCtrl && txn.data[1] && !expect_refusal(txn);
    if (resync_written) resync_event(cycle);
    align_step();
    if (run_known) slot_step();
    if (commit_ends_now() && commit_access(txn)) commit_finish();
    apb_done(txn);
    if (resync_written) resync_now = 0;
  endfunction

  // reset
  // asserted in the middle of a cycle, released so that the block leaves reset in a chosen phase
  // In scan test mode the reset reaches the flops straight from the pin.
  task apply_reset(int low_cycles, int release_phase, nb_apb_txn first, bit scan = 0);
    wait_cycles(1);
    #2;
    bus.rst_n = 1'b0;
    bus.test_mode = scan;
    exit_edges = scan ? 0 : ResetExitEdges;
    in_reset = 1;
    reset_release = -1;
    clear_state();
    nbm_init(int'(TbBuild), num_trees);
    if (first != null) apb.push(first);
    wait_cycles(low_cycles);
    while ((cycle + 1) % 4 != release_phase) wait_cycles(1);
    reset_release = cycle + 1;
    ready_cycle = reset_release + exit_edges;
    commit.epoch_change = ready_cycle;
    // a well-formed record straddles the end of reset, it must be taken and discarded
    for (int l = 0; l < TbLinks; l++)
      for (int b = 0; b < 4; b++) begin
        beat_t beat;
        beat.valid = 1;
        for (int w = 0; w < TbLinkWidth / 32; w++) beat.data[32*w+:32] = rng.word();
        beat.beat = 2'(b);
        beat.crossing = 12'd5;
        beat.last = b == 3;
        void'(links[l].place(ready_cycle - 1 + b, beat));
      end
    wait (cycle >= ready_cycle);
  endtask

  // apb
  function bit row_exists(int row);
    return row < 2 * num_trees || (row >= RowBias && row <= RowLast);
  endfunction

  function bit timing_register(bit [11:0] addr);
    return addr inside {RegOrbitLen, RegResyncDelay, RegOutDelay, RegLinkEn, RegQuietStart,
                        RegQuietLen};
  endfunction

  function bit mapped(bit [11:0] addr);
    if (addr[1:0] != 0) return 0;
    if (TbBuild == BuildTower && (addr inside {RegHtThreshold, RegDr2Shift} ||
                                  (addr >= RegSine && addr < RegSine + 1024)))
      return 0;
    if (addr <= RegDr2Shift || addr inside {RegIntCause, RegIntEnable}) return 1;
    if (addr >= RegEpoch && addr <= RegModelData) return 1;
    if (addr >= RegLinkStatus && addr < RegLinkStatus + 4 * TbLinks) return 1;
    if (addr >= RegLinkErrors && addr < RegLinkErrors + 4 * TbLinks) return 1;
    if (addr >= RegPrescale && addr < RegPrescale + 128) return 1;
    if (addr >= RegSine && addr < RegSine + 1024) return 1;
    if (addr >= RegMonWindow && addr <= RegMonErrors) return 1;
    if (addr >= RegMonRaw && addr < RegMonPass + 128) return 1;
    if (addr >= RegSpyCtrl && addr <= RegSpyLen) return 1;
    return 0;
  endfunction

  function bit expect_refusal(nb_apb_txn txn);
    bit busy_commit;
    busy_commit = commit.pending || commit.copying;
    if (!mapped(txn.addr)) return 1;
    if (txn.addr == RegModelData) begin
      if (!row_exists(model_row)) return 1;
      if (txn.write && (txn.strb != 4'hF || busy_commit)) return 1;
      if (!txn.write && (commit.copying || txn.copy_at_access)) return 1;
    end
    if (txn.write && timing_register(txn.addr) && enabled) return 1;
    if (txn.write && txn.addr == RegOrbitLen && (txn.data[12:0] < OrbitLenMin ||
                                                 txn.data[12:0] > OrbitLenMax))
      return 1;
    if (txn.write && txn.addr == RegQuietLen && int'(txn.data[12:0]) > orbit_len) return 1;
    if (txn.write && txn.addr == RegResyncDelay && txn.data[7:0] < ResyncDelayMin) return 1;
    if (txn.write && txn.addr == RegSpyCtrl)
      return txn.judged ? txn.refused_at_setup : spy_refusal(txn.data);
    if (txn.write && txn.addr == RegSpyLen && (txn.data[9:0] == 0 || txn.data[9:0] > SpyDepth))
      return 1;
    return 0;
  endfunction

  // A spy command is judged by the status of its setup cycle, before the read of that cycle, and
  // acts in its access cycle.
  function void setup_judge(nb_apb_txn txn);
    if (!txn.write || txn.addr != RegSpyCtrl) return;
    txn.judged = 1;
    txn.refused_at_setup = spy_refusal(txn.data);
  endfunction

  function bit spy_refusal(bit [31:0] data);
    int commands;
    int entries;
    commands = int'(data[0]) + int'(data[1]) + int'(data[3]) + int'(data[4]);
    entries  = spy_ring.size();
    if (commands > 1) return 1;
    if ((data & (SpyRead | SpyPlay)) != 0) begin
      if (!spy_stopped || spy_reading || spy_playing) return 1;
      if (spy_len == 0 || spy_start >= entries || spy_len > entries) return 1;
    end
    // the run counts as running from the run-start cycle, before the read of that cycle
    if ((data & SpyPlay) != 0 && !running && !(run_known && cycle == base)) return 1;
    if ((data & SpyArm) != 0 && (spy_reading || spy_playing)) return 1;
    return 0;
  endfunction

  function void apb_done(nb_apb_txn txn);
    bit refuse;
    refuse = expect_refusal(txn);
    check(txn.waits == (!txn.write && txn.addr == RegModelData ? 1 : 0), $sformatf(
          "%s 0x%03h took %0d wait states", txn.write ? "write" : "read", txn.addr, txn.waits));
    if (!txn.write && txn.err)
      check(txn.rdata == 0, $sformatf("refused read of 0x%03h gave 0x%08h", txn.addr, txn.rdata));
    check(txn.err == refuse, $sformatf(
          "%s 0x%03h data 0x%08h strb %h: pslverr %0d, expected %0d",
          txn.write ? "write" : "read",
          txn.addr,
          txn.data,
          txn.strb,
          txn.err,
          refuse
          ));
    if (txn.err || refuse) return;
    if (!txn.write && txn.addr == RegSpyStatus) spy_status_read(txn);
    if (!txn.write && txn.addr == RegSpyFirst) spy_first_read(txn);
    // every accepted read is reported to the reference model, whose MODEL_ADDR moves with ours
    if (!txn.write) begin
      int value;
      void'(nbm_reg_read(int'(RegModelAddr), txn.model_address));
      if (txn.addr == RegModelData)
        check(txn.model_address == (model_row << 4 | model_word), $sformatf(
              "MODEL_DATA read at MODEL_ADDR 0x%04h, the reference model has 0x%04h",
              model_row << 4 | model_word,
              txn.model_address
              ));
      void'(nbm_reg_read_accepted(int'(txn.addr), value));
      txn.model_value = 32'(value);
    end
    if (txn.addr == RegModelData) begin
      if (txn.write) begin
        int address;
        void'(nbm_reg_read(int'(RegModelAddr), address));
        check(address == (model_row << 4 | model_word), $sformatf(
              "MODEL_DATA write at MODEL_ADDR 0x%04h, the reference model has 0x%04h",
              model_row << 4 | model_word,
              address
              ));
        shadow_written[model_row][model_word] = 1;
      end
      model_word++;
      if (model_word == 16) begin
        model_word = 0;
        model_row++;
      end
    end
    if (!txn.write) return;
    nbm_reg_write(int'(txn.addr), int'(txn.data));
    if (timing_register(txn.addr)) begin
      int written;
      written = int'(txn.data);
      nba_config(txn.addr == RegOrbitLen ? written & 16'h1FFF : orbit_len,
                 txn.addr == RegResyncDelay ? written & 8'hFF : resync_delay,
                 txn.addr == RegQuietStart ? written & 16'hFFF : quiet_start,
                 txn.addr == RegQuietLen ? written & 16'h1FFF : quiet_len,
                 txn.addr == RegLinkEn ? written & 4'hF : int'(link_en));
    end
    case (txn.addr)
      RegOrbitLen: orbit_len = txn.data[12:0];
      RegResyncDelay: resync_delay = txn.data[7:0];
      RegOutDelay: out_delay = txn.data[5:0];
      RegLinkEn: link_en = txn.data[3:0];
      RegQuietStart: quiet_start = txn.data[11:0];
      RegQuietLen: quiet_len = txn.data[12:0];
      RegModelAddr: begin
        model_word = txn.data[3:0];
        model_row  = txn.data[12:4];
      end
      RegIntCause: cause_seen &= ~txn.data[7:0];
      RegIntEnable: int_enable = txn.data[7:0];
      RegMonWindow: mon_window = txn.data[15:0];
      RegSpyStart: spy_start = txn.data[8:0];
      RegSpyLen: spy_len = txn.data[9:0];
      RegSpyCtrl: spy_control(txn);
      RegLinkStatus, RegLinkStatus + 4, RegLinkStatus + 8, RegLinkStatus + 12:
      nba_status_clear(int'(txn.addr - RegLinkStatus) / 4, int'(txn.data[4:0]));
      RegCtrl: begin
        if (txn.data[0] && !enabled) begin
          enabled = 1;
          counter_unknown = 0;
          // with RESYNC the write enables the block in its own cycle, the run-start resync
          if (txn.data[1]) align_enable = 1;
        end else if (!txn.data[0] && enabled) begin
          if (running) running_until = txn.done_cycle + 1;
          if (running && window_prev) window_end("disable", txn.done_cycle);
          window_prev = 0;
          if (play_active) play_end("the end of the run", 1);
          enabled = 0;
          running = 0;
          run_known = 0;
          restart_slot = -1;
        end
        if (txn.data[1]) resync_event(txn.done_cycle);
        if (txn.data[2] && !commit.pending) begin
          commit.pending = 1;
          commit.pending_from = txn.done_cycle + 1;
        end
      end
      default: begin
        if (txn.addr >= RegPrescale && txn.addr < RegPrescale + 4 * NumAlgos)
          counter_unknown[(txn.addr-RegPrescale)/4] = 0;
      end
    endcase
  endfunction

  task write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
    nb_apb_txn txn = new();
    txn.write = 1;
    txn.addr  = addr;
    txn.data  = data;
    txn.strb  = strb;
    apb.push(txn);
    wait (txn.done);
  endtask

  // queue a write and return at once
  function void post(bit [11:0] addr, bit [31:0] data);
    nb_apb_txn txn = new();
    txn.write = 1;
    txn.addr  = addr;
    txn.data  = data;
    txn.strb  = 4'hF;
    apb.push(txn);
  endfunction

  task read(bit [11:0] addr, output bit [31:0] data);
    nb_apb_txn txn = new();
    txn.write = 0;
    txn.addr  = addr;
    apb.push(txn);
    wait (txn.done);
    data = txn.rdata;
  endtask

  task read_check(bit [11:0] addr, bit [31:0] expected, bit [31:0] mask, string what);
    bit [31:0] data;
    read(addr, data);
    check(
        (data & mask) == (expected & mask), $sformatf(
        "%s: read 0x%08h at 0x%03h, expected 0x%08h (mask 0x%08h)", what, data, addr, expected, mask
        ));
  endtask

  task wait_cycles(int count);
    longint target = cycle + count;
    wait (cycle >= target);
  endtask

  task wait_apb_idle();
    while (apb.busy()) wait_cycles(1);
  endtask

  // slots and crossings
  function int crossing_at(longint slot);
    return nba_crossing(slot);
  endfunction

  function bit window_open(longint slot);
    int x;
    int stop;
    if (quiet_len == 0) return 0;
    x = crossing_at(slot);
    stop = quiet_start + quiet_len;
    if (stop > orbit_len) stop = orbit_len;
    return x >= quiet_start && x < stop;
  endfunction

  function int window_left(longint at);
    longint slot;
    int phase;
    int stop;
    slot  = (at - base) / 4;
    phase = int'((at - base) % 4);
    stop  = quiet_start + quiet_len;
    if (stop > orbit_len) stop = orbit_len;
    return 4 * (stop - crossing_at(slot)) - phase;
  endfunction

  // a resync in this cycle, for the alignment model
  function void resync_event(longint at);
    resync_now = 1;
  endfunction

  // the alignment model takes this cycle's beats, enable level and resync
  function void align_step();
    longint change_cycle;
    longint run_base;
    int     link;
    int     fresh;
    int     sticky;
    int     errors;
    int     orbit;
    int     restart;
    int     window;
    foreach (link_beats[l]) begin
      if (link_beats[l].valid)
        nba_beat(l, int'(link_beats[l].beat), int'(link_beats[l].crossing),
                 int'(link_beats[l].last), 256'(link_beats[l].data));
    end
    align_read = nba_step(cycle, int'(align_enable), int'(resync_now)) != 0;
    resync_now = 0;
    if (align_read) begin
      align_event = nba_read(
          align_slot,
          align_crossing,
          orbit,
          restart,
          window,
          align_cause,
          align_link_err,
          align_payload,
          align_last_beat
      ) != 0;
      align_restart = restart != 0;
      align_window = window != 0;
    end
    run_base = nba_base();
    if (run_base >= 0 && model_base < 0) begin
      run_known = 1;
      base = run_base;
      window_prev = 0;
      next_plan_slot = 0;
    end
    if (run_base < 0) run_known = 0;
    model_base   = run_base;
    restart_slot = nba_restart_slot();
    while (nba_status_change(
        change_cycle, link, fresh, sticky, errors
    )) begin
      if (fresh != 0) begin
        link_error_later(change_cycle + 1);
        link_error_last = change_cycle;
      end
    end
    if (nba_status_lost() != 0) fail("alignment model dropped a link status change");
  endfunction

  function void link_error_later(longint at);
    int index;
    index = link_error_at.size();
    while (index > 0 && link_error_at[index-1] > at) index--;
    link_error_at.insert(index, at);
  endfunction

  // LINK_STATUS and LINK_ERRORS as the alignment model has them
  function bit [31:0] link_status(int l);
    int sticky;
    int locked;
    int lead;
    int phase;
    int errors;
    nba_link_status(l, sticky, locked, lead, phase, errors);
    return 32'(lead) << 12 | 32'(locked) << 10 | 32'(phase < 0 ? 0 : phase) << 8 | 32'(sticky);
  endfunction

  function int link_errors(int l);
    int sticky;
    int locked;
    int lead;
    int phase;
    int errors;
    nba_link_status(l, sticky, locked, lead, phase, errors);
    return errors;
  endfunction

  // the epoch changes in the cycle after the last row, events read from the next cycle see it
  function bit commit_ends_now();
    return commit.copying && cycle == commit.last_row + 1;
  endfunction

  function bit commit_access(nb_apb_txn txn);
    return txn.addr == RegModelData || (txn.write && txn.addr inside {RegCtrl, RegSpyCtrl});
  endfunction

  // words of the model rows never written since reset
  function int unwritten_words();
    int count;
    count = 0;
    for (int row = 0; row <= RowLast; row++) begin
      if (!row_exists(row)) continue;
      count += 16 - (shadow_written.exists(row) ? $countones(shadow_written[row]) : 0);
    end
    return count;
  endfunction

  // A commit of words never written since reset is a test fault unless the test asks for it.
  // The new bank then gives undefined words and scores, and undefined prescale counters after it.
  function void commit_finish();
    int unwritten;
    unwritten = unwritten_words();
    if (unwritten != 0 && !commit_unwritten_ok)
      fail($sformatf("commit of a model with %0d words never written since reset", unwritten));
    bank_unknown   = unwritten != 0;
    commit.copying = 0;
    commit.pending = 0;
    commit.dones++;
    commit.epoch_change = cycle;
    nbm_commit();
    model_valid = 1;
    cause_seen[IrqCommitDone] = 1;
    $display("cycle %0d: commit copy finished, epoch %0d%s", cycle, nbm_epoch(),
             bank_unknown ? $sformatf(", %0d words never written", unwritten) : "");
  endfunction

  // commit engine, after the read of this cycle
  function void commit_step();
    longint slot;
    bit     start;
    if (commit_ends_now()) commit_finish();
    if (!running || cycle < base) return;
    slot  = (cycle - base) / 4;
    start = commit.pending && !commit.copying && cycle >= commit.pending_from;
    // a playback runs until SPY_STATUS.playing clears, which is a cycle after its last read
    start = start && window_open(slot) && restart_slot < 0 && !play_active && !spy_playing;
    start = start && cycle - commit.epoch_change >= LatencySpec - 2;
    start = start && window_left(cycle) >= int'(num_rows) + 2;
    if (start) begin
      // the first row is written 2 cycles after the start
      commit.copying = 1;
      commit.copy_start = cycle;
      commit.last_row = cycle + num_rows + 1;
      $display("cycle %0d: commit copy starts", cycle);
    end
  endfunction

  // the window closed, a restart ended it or the block was disabled, and last was its last cycle
  function void window_end(string why, longint last);
    if (!commit.pending || commit.pending_from > last) return;
    if (commit.copying && commit.last_row <= last) return;
    commit.copying = 0;
    commit.aborts++;
    nbm_commit_abort();
    // the abort reaches INT_CAUSE two cycles after the window's last cycle
    cause_later(IrqCommitAbort, last + 2);
    $display("cycle %0d: commit aborted by %s", cycle, why);
  endfunction

  // phase 0 of every slot: restart, window, read
  function void slot_step();
    longint slot;
    bit     open;
    bit     restart_now;
    if (!align_read) return;
    running = 1;
    slot = align_slot;
    restart_now = align_restart && slot != 0;
    if (align_restart) cause_seen[IrqResync] = 1;
    mon_slot(slot, restart_now);
    open = align_window;
    // a window clipped at the orbit end closes there, also when the next orbit opens one at once
    if (window_prev && restart_now) window_end("a resync restart", cycle - 1);
    else if (window_prev && (!open || crossing_at(slot) == 0))
      window_end("the window close", cycle - 1);
    window_prev = open;
    read_event(slot, open);
  endfunction

  function void read_event(longint slot, bit open);
    bit      [   5:0] cause;
    bit      [1023:0] payload;
    bit      [  31:0] word;
    bit               accept;
    bit               error;
    int               epoch;
    bit      [  71:0] scores;
    bit      [  31:0] due;
    expect_t          item;
    cause = 6'(align_cause);
    payload = align_payload;
    // a record sent with lead d ends 4d cycles ahead of the lead-0 beat 3 that L counts from
    item.last_beat = align_last_beat;
    // every slot read while playing discards its live records, quiet-window slots included
    if (play_active) begin
      if (!open && slot >= play_first_slot) replay(slot);
      return;
    end
    if (!align_event) return;
    if (!model_valid) cause[CauseModel] = 1;
    nbm_event(payload, int'(cause), 0, 32'h0, word, accept, error, epoch, scores, due);
    events_read++;
    total_events++;
    if (cause != 0) errored_read++;
    if (cause != 0) total_errored++;
    if (cause != 0) errored_slots[slot] = int'(cause);
    if (cause != 0 && verbose)
      $display(
          "cycle %0d: slot %0d crossing %0d errored, cause %06b, links %04b",
          cycle,
          slot,
          crossing_at(
              slot
          ),
          cause,
          align_link_err[3:0]
      );
    if (cause != 0 && clean_from_slot >= 0 && slot >= clean_from_slot) errored_late++;
    for (int c = 0; c < 6; c++) if (cause[c]) cause_count[c]++;
    // EVENT_ERROR is set in the cycle after the read
    if (cause != 0) cause_later(IrqEventError, cycle + 1);
    if (error != (cause != 0))
      fail($sformatf("model error bit %0d for cause 0x%02h", error, cause));
    item.slot = slot;
    item.read_cycle = cycle;
    item.due = cycle - 2 + LatencySpec + out_delay;
    item.crossing = 12'(crossing_at(slot));
    item.word = word;
    item.accept = accept;
    item.error = error;
    item.epoch = 8'(epoch);
    item.score = scores;
    item.check_score = cause == 0 && !bank_unknown;
    item.word_unknown = cause == 0 && (bank_unknown || counter_unknown != 0 &&
                                       (counter_unknown & prescaled()) != 0);
    item.playback = 0;
    item.due_vector = due;
    if (trace_algo.exists(slot)) trace_event(item, payload, cause);
    if (cause == 0 && bank_unknown) counter_unknown = '1;
    board.push(item);
    if (spy_capturing) begin
      spy_entry_t kept;
      kept.slot = slot;
      kept.payload = payload;
      kept.crossing = item.crossing;
      kept.cause = cause;
      kept.link_error = 4'(align_link_err);
      kept.epoch = item.epoch;
      kept.accept = accept;
      kept.error = error;
      kept.word = word;
      kept.due = due;
      kept.word_unknown = item.word_unknown;
      spy_ring.push_back(kept);
      if (spy_ring.size() > SpyDepth) void'(spy_ring.pop_front());
      spy_total++;
      spy_last_read = cycle;
      if (spy_stop_on_error && error) begin
        spy_capturing = 0;
        spy_stopping = 1;
        spy_stop_due = cycle + LatencySpec;
        spy_capture_change = cycle;
      end
    end
  endfunction

  // The word and accept of a traced event for both values of its algorithm's due bit, from the
  // model with that due vector given as for a replay, which advances no counter. A replay keeps
  // its payload whatever LINK_EN holds, so every link must be enabled.
  function void trace_event(ref expect_t item, input bit [1023:0] payload, input bit [5:0] cause);
    int a;
    a = trace_algo[item.slot];
    if (link_en != LinkEnAll)
      fail($sformatf("slot %0d traced with LINK_EN %b", item.slot, link_en));
    for (int value = 0; value < 2; value++) begin
      bit [31:0] due_in;
      bit [31:0] word;
      bit        accept;
      bit        error;
      int        epoch;
      bit [71:0] scores;
      bit [31:0] due;
      due_in = item.due_vector;
      due_in[a] = value[0];
      nbm_event(payload, int'(cause), 1, due_in, word, accept, error, epoch, scores, due);
      item.free_words[32*value+:32] = word;
      item.free_accept[value] = accept;
    end
    if (trace_free[item.slot] && cause == 0) item.free = 32'h1 << a;
    traced[item.slot] = item;
  endfunction

  // upstream: each slot is planned 7 slots ahead of its read
  function void plan();
    if (!run_known) return;
    while (base + 4 * next_plan_slot - 28 <= cycle) begin
      plan_slot(next_plan_slot);
      next_plan_slot++;
    end
  endfunction

  function int upstream_crossing(longint slot);
    longint start;
    start = 0;
    foreach (upstream_restarts[i]) if (upstream_restarts[i] <= slot) start = upstream_restarts[i];
    return int'((slot - start) % orbit_len);
  endfunction

  function bit upstream_quiet(int x);
    int stop;
    if (quiet_len == 0) return 0;
    stop = quiet_start + quiet_len;
    if (stop > orbit_len) stop = orbit_len;
    return x >= quiet_start && x < stop;
  endfunction

  function bit [63:0] random_object();
    bit [63:0] object;
    object = {rng.word(), rng.word()};
    if (rng.chance(tie_percent)) object[15:0] = 16'(100 * rng.below(4));
    else object[15:0] = 16'(rng.below(pt_range));
    return object;
  endfunction

  // tower sums take the pT distribution of the sample events of the case files
  function bit [1023:0] random_payload();
    bit [1023:0] payload;
    if (TbBuild == BuildObject) begin
      for (int i = 0; i < 16; i++) payload[64*i+:64] = random_object();
      return payload;
    end
    for (int j = 0; j < 64; j++) begin
      payload[16*j+:16] = rng.chance(90) ? 16'(rng.below(2001)) : 16'(2001 + rng.below(63535));
    end
    return payload;
  endfunction

  function void plan_slot(longint slot);
    int          x;
    bit [1023:0] payload;
    x = upstream_crossing(slot);
    if (slot < first_slot || slot > last_slot) return;
    if (upstream_quiet(x) && !intrude.exists(slot)) return;
    if (crafted.exists(slot)) payload = crafted[slot];
    else payload = random_payload();
    sent_events++;
    for (int l = 0; l < TbLinks; l++) begin
      fault_e fault;
      longint start;
      if (!send_links[l]) continue;
      fault = faults.exists(4 * slot + l) ? faults[4*slot+l] : FaultNone;
      if (fault == FaultAbsent) continue;
      start = base + 4 * slot - 5 - 4 * lead[l];
      if (lead_switch_slot[l] >= 0 && slot >= lead_switch_slot[l])
        start = base + 4 * slot - 5 - 4 * lead_after[l];
      if (start <= cycle) fail($sformatf("slot %0d planned too late for link %0d", slot, l));
      if (fault == FaultLate) start += 4;
      for (int b = 0; b < 4; b++) begin
        beat_t beat;
        beat.valid = 1;
        beat.data = payload[RecordWidth*l+TbLinkWidth*b+:TbLinkWidth];
        beat.beat = 2'(b);
        beat.crossing = 12'(x);
        beat.last = b == 3;
        if (fault == FaultMisalign) beat.crossing = 12'((x + orbit_len / 2) % orbit_len);
        if (fault == FaultSkipBeat && b == 2) continue;
        if (fault == FaultNoLast && b == 3) continue;
        if (fault == FaultBeatOrder && b == 2) beat.beat = 1;
        if (fault == FaultBeatId && b == 1) beat.crossing = 12'((x + 1) % orbit_len);
        if (!links[l].place(start + b, beat))
          fail($sformatf("test plan puts two beats on link %0d at cycle %0d", l, start + b));
      end
    end
  endfunction

  // register setup and model load
  task load_sine();
    if (TbBuild == BuildTower) return;
    for (int i = 0; i < SineEntries; i++)
      post(RegSine + 12'(4 * i), 32'($rtoi(
           $floor(65535.0 * $sin(2.0 * 3.141592653589793 * (4.0 * i + 2.0) / 4096.0) + 0.5))));
    wait_apb_idle();
  endtask

  task load_model(nb_ensemble model);
    int last_row;
    last_row = -2;
    foreach (model.rows[i]) begin
      if (model.rows[i] != last_row + 1) post(RegModelAddr, 32'(model.rows[i] << 4));
      for (int w = 0; w < 16; w++) post(RegModelData, model.data[i][32*w+:32]);
      last_row = model.rows[i];
    end
    wait_apb_idle();
  endtask

  // enable, request a commit and start the run with a pin resync
  task start_run(int resync_phase, bit request_commit);
    bit [31:0] status;
    write(RegCtrl, CtrlEnable);
    if (request_commit) write(RegCtrl, CtrlEnable | CtrlCommit);
    wait_cycles(4);
    while ((cycle + 1) % 4 != resync_phase) wait_cycles(1);
    resync.pulses.push_back(cycle + 1);
    while (!run_known) wait_cycles(1);
    wait (cycle >= base);
  endtask

  // stop right after the read of the last planned slot
  task stop_run();
    wait (cycle >= base + 4 * last_slot);
    post(RegCtrl, 0);
    wait_apb_idle();
    check(cycle < base + 4 * (last_slot + 1), "disable did not land before the next read");
  endtask

  task drain();
    while (board.expected.size() != 0) wait_cycles(1);
    wait_cycles(80);
  endtask

  // STATUS against the value kept for its setup cycle
  task check_status();
    nb_apb_txn txn = new();
    bit [31:0] expected;
    txn.write = 0;
    txn.addr  = RegStatus;
    apb.push(txn);
    wait (txn.done);
    if (!status_at(txn.start_cycle, expected)) begin
      fail($sformatf("no STATUS kept for the setup cycle %0d", txn.start_cycle));
      return;
    end
    check((txn.rdata & 32'hFF1F) == (expected & 32'hFF1F), $sformatf(
          "STATUS 0x%08h set up in cycle %0d, expected 0x%08h",
          txn.rdata,
          txn.start_cycle,
          expected & 32'hFF1F
          ));
  endtask

  // Every cause against the testbench's own record, and the interrupt level, both in the read's
  // completion cycle. A cause set in that cycle shows from the next one.
  task check_causes();
    bit [31:0] value;
    mon_settle();
    read(RegIntCause, value);
    check(value[7:0] == cause_shown, $sformatf(
          "INT_CAUSE 0x%02h, expected 0x%02h", value[7:0], cause_shown));
    check(bus.irq === ((cause_shown & enable_shown) != 0), $sformatf(
          "irq_o %b with causes 0x%02h enabled 0x%02h", bus.irq, cause_shown, enable_shown));
  endtask

  // a refused access, checked against the refusal rules by apb_done
  task refused(bit write, bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
    nb_apb_txn txn = new();
    txn.write = write;
    txn.addr  = addr;
    txn.data  = data;
    txn.strb  = strb;
    check(expect_refusal(txn), $sformatf("access to 0x%03h is not a refusal case", addr));
    apb.push(txn);
    wait (txn.done);
  endtask

  // spy control writes that the block accepted
  function void spy_control(nb_apb_txn txn);
    // a command acts from the next read, which in slot phase 3 is the one of the next cycle
    spy_stop_on_error = txn.data[2];
    if (txn.data & SpyArm) begin
      // an arm before the stop completes abandons it, with no SPY_STOPPED
      spy_ring.delete();
      spy_total = 0;
      spy_capturing = 1;
      spy_stopped = 0;
      spy_stopping = 0;
      spy_last_read = -1;
      spy_capture_change = cycle;
    end
    if ((txn.data & SpyStop) && spy_capturing) begin
      spy_capturing = 0;
      spy_stopping  = 1;
      spy_stop_due  = cycle + 2;
      if (spy_last_read >= 0 && spy_last_read + LatencySpec > spy_stop_due)
        spy_stop_due = spy_last_read + LatencySpec;
      spy_capture_change = cycle;
    end
    if ((txn.data & SpyStop) && play_active) play_end("SPY_CTRL.STOP", 0);
    if (txn.data & SpyRead) begin
      for (int j = 0; j < spy_len; j++) begin
        int index = spy_index(j);
        for (int k = 0; k < SpyBeats; k++) begin
          spy_beat_t beat;
          beat.data  = spy_beat(spy_ring[index], k);
          beat.last  = k == SpyBeats - 1;
          beat.entry = index;
          beat.beat  = k;
          spy_beats.push_back(beat);
        end
      end
      spy_reading = 1;
      spy_read_clear = -1;
    end
    if (txn.data & SpyPlay) begin
      play_queue.delete();
      for (int j = 0; j < spy_len; j++) play_queue.push_back(spy_ring[spy_index(j)]);
      play_first_slot = (txn.done_cycle - base) / 4 + 2;
      play_active = 1;
      spy_playing = 1;
    end
  endfunction

  // algorithms whose counter sets the due bit, prescale 2 and up
  function bit [31:0] prescaled();
    bit [31:0] algos;
    int        value;
    for (int a = 0; a < NumAlgos; a++) begin
      void'(nbm_reg_read(int'(RegPrescale) + 4 * a, value));
      algos[a] = value > 1;
    end
    return algos;
  endfunction

  // position in the ring, from the oldest entry, wrapping at the entries captured
  function int spy_index(int j);
    return (spy_start + j) % spy_ring.size();
  endfunction

  // Entries not yet read are dropped, and every later slot is live. SPY_STATUS.playing clears in
  // the next cycle, or in the second after the access cycle of a write that ends the run.
  function void play_end(string why, bit run_end);
    if (verbose)
      $display(
          "cycle %0d: playback ended by %s, %0d entries dropped", cycle, why, play_queue.size()
      );
    play_queue.delete();
    play_active = 0;
    play_end_cycle = cycle;
    play_clear = cycle + (run_end ? 2 : 1);
    spy_settle_until = cycle + 8;
  endfunction

  // A cause set in cycle at is applied after the accesses of that cycle, so a clear completing
  // in at leaves it set.
  function void cause_later(int cause, longint at);
    cause_at.push_back(at);
    cause_bit.push_back(cause);
    if (cause == IrqSpyStopped) spy_stopped_cycles.push_back(at + 1);
    if (cause == IrqSpyDone) spy_done_cycles.push_back(at + 1);
  endfunction

  // spy status changes of this cycle, ahead of the accesses that complete in it, and the spy
  // causes set in the same cycle
  function void spy_status_step();
    if (spy_stopping && cycle >= spy_stop_due) begin
      spy_stopping = 0;
      spy_stopped  = 1;
      cause_later(IrqSpyStopped, cycle);
    end
    if (spy_reading && spy_read_clear >= 0 && cycle >= spy_read_clear) begin
      spy_reading = 0;
      spy_read_clear = -1;
      cause_later(IrqSpyDone, cycle);
    end
    if (spy_playing && !play_active && cycle >= play_clear) begin
      spy_playing = 0;
      cause_later(IrqSpyDone, cycle);
    end
    spy_flags_prev = spy_flags_now;
    spy_flags_now  = {spy_playing, spy_reading, spy_stopped, spy_capturing};
    // with only the spy causes enabled, irq_o follows them in every cycle
    if (irq_watch && (enable_shown & 8'h3F) == 0)
      check(bus.irq === ((cause_shown & enable_shown) != 0), $sformatf(
            "irq_o %b, the spy causes 0x%02h with 0x%02h enabled give %b",
            bus.irq,
            cause_shown,
            enable_shown,
            (cause_shown & enable_shown) != 0
            ));
  endfunction

  // SPY_STATUS is sampled in the setup cycle, the one before the completion
  function void spy_status_read(nb_apb_txn txn);
    bit [3:0] mask;
    int       total;
    mask = 4'hF;
    // capturing changes in the cycle after an arm, a stop or the errored event that stops it
    if (txn.done_cycle - 1 <= spy_capture_change + 1) mask[0] = 0;
    check((txn.rdata[3:0] & mask) == (spy_flags_prev & mask), $sformatf(
          "SPY_STATUS 0x%08h in cycle %0d (setup %0d), the spy model gives flags %04b (mask %04b)",
          txn.rdata,
          txn.done_cycle,
          txn.done_cycle - 1,
          spy_flags_prev,
          mask
          ));
    if (!spy_total_at(txn.start_cycle, total)) begin
      fail($sformatf("no spy entry count kept for the setup cycle %0d", txn.start_cycle));
      return;
    end
    check(int'(txn.rdata[25:16]) == (total > SpyDepth ? SpyDepth : total), $sformatf(
          "SPY_STATUS 0x%08h set up in cycle %0d counts %0d entries, the spy model %0d",
          txn.rdata,
          txn.start_cycle,
          txn.rdata[25:16],
          total > SpyDepth ? SpyDepth : total
          ));
  endfunction

  // the oldest entry sits at the count modulo the depth once the ring has wrapped
  function void spy_first_read(nb_apb_txn txn);
    int total;
    if (!spy_total_at(txn.start_cycle, total)) begin
      fail($sformatf("no spy entry count kept for the setup cycle %0d", txn.start_cycle));
      return;
    end
    check(int'(txn.rdata[8:0]) == (total > SpyDepth ? total % SpyDepth : 0), $sformatf(
          "SPY_FIRST %0d set up in cycle %0d, the spy model gives %0d",
          txn.rdata[8:0],
          txn.start_cycle,
          total > SpyDepth ? total % SpyDepth : 0
          ));
  endfunction

  // cause bits in beat 16 run framing, missing, misaligned, late, resync, model
  function bit [63:0] spy_beat(spy_entry_t entry, int k);
    bit [63:0] beat;
    if (k < 16) return entry.payload[64*k+:64];
    if (k == 17) return {entry.due, entry.word};
    beat = 0;
    beat[11:0] = entry.crossing;
    beat[16] = entry.cause[CauseFraming];
    beat[17] = entry.cause[CauseMissing];
    beat[18] = entry.cause[CauseMisaligned];
    beat[19] = entry.cause[CauseLate];
    beat[20] = entry.cause[CauseResync];
    beat[21] = entry.cause[CauseModel];
    beat[27:24] = entry.link_error;
    beat[39:32] = entry.epoch;
    beat[40] = entry.accept;
    beat[41] = entry.error;
    return beat;
  endfunction

  // readout beats in order, held while stalled
  function void spy_sample();
    bit        valid;
    spy_beat_t expected;
    valid = bus.spy_tvalid === 1'b1;
    if (spy_hold)
      check(valid && bus.spy_tdata === spy_hold_data && bus.spy_tlast === spy_hold_last,
            "spy beat dropped or changed while spy_tready_i was low");
    spy_hold = 0;
    if (!valid) return;
    if (bus.spy_tready !== 1'b1) begin
      spy_hold = 1;
      spy_hold_data = bus.spy_tdata;
      spy_hold_last = bus.spy_tlast;
      return;
    end
    if (spy_beats.size() == 0) begin
      fail($sformatf("spy beat 0x%016h with no readout running", bus.spy_tdata));
      return;
    end
    expected = spy_beats.pop_front();
    spy_beats_checked++;
    check(bus.spy_tdata === expected.data && bus.spy_tlast === expected.last, $sformatf(
          "spy entry %0d (slot %0d) beat %0d: seen 0x%016h last %b, expected 0x%016h last %b",
          expected.entry,
          spy_ring[expected.entry].slot,
          expected.beat,
          bus.spy_tdata,
          bus.spy_tlast,
          expected.data,
          expected.last
          ));
    // reading clears in the cycle after the last beat
    if (spy_beats.size() == 0) begin
      spy_read_clear   = cycle + 1;
      spy_settle_until = cycle + 4;
    end
  endfunction

  // a replay slot: live records were taken and are dropped
  function void replay(longint slot);
    spy_entry_t        entry;
    expect_t           item;
    bit         [31:0] word;
    bit                accept;
    bit                error;
    int                epoch;
    bit         [71:0] scores;
    bit         [31:0] due;
    entry = play_queue.pop_front();
    // the model of the current epoch with the captured due vector, which equals the original
    // decision while no commit has completed since the arm
    nbm_event(entry.payload, int'(entry.cause), 1, entry.due, word, accept, error, epoch, scores,
              due);
    if (!nbm_spy_committed() && (word != entry.word || accept != entry.accept ||
                                 error != entry.error))
      fail($sformatf(
           "model replay of slot %0d differs from its capture with no commit since", entry.slot));
    if (word != entry.word || accept != entry.accept) replay_changed++;
    item.slot = slot;
    item.read_cycle = cycle;
    item.due = cycle - 2 + LatencySpec + out_delay;
    item.last_beat = -1;
    item.crossing = 12'(crossing_at(slot));
    item.word = word;
    item.accept = accept;
    item.error = error;
    item.epoch = 8'(epoch);
    item.score = scores;
    item.check_score = !error && !bank_unknown;
    item.word_unknown = !error && (bank_unknown || entry.word_unknown);
    item.playback = 1;
    board.push(item);
    if (play_queue.size() == 0) play_end("its last entry", 0);
  endfunction

  // monitor windows: run start, restart, and every mon_length orbit starts
  // A disable leaves the window of the run open, and the next run start ends it like a restart.
  // After reset no window is open, and mon_length is 0, so the first run start takes no snapshot.
  function void mon_slot(longint slot, bit restart_now);
    if (slot == 0 || restart_now) begin
      mon_close(slot);
      mon_open();
      return;
    end
    if (crossing_at(slot) != 0) return;
    mon_orbits++;
    // a stopped monitor starts a window at every orbit start, with no snapshot
    if (mon_length == 0 || mon_orbits == mon_length) begin
      mon_close(slot);
      mon_open();
    end
  endfunction

  function void mon_open();
    mon_length = mon_window;
    mon_orbits = 0;
    nbm_mon_stop(int'(mon_length == 0));
  endfunction

  function void mon_close(longint slot);
    nb_mon_snapshot snap;
    if (mon_length == 0) return;
    nbm_mon_window_end();
    snap = new();
    snap.slot = slot;
    snap.change = cycle + LatencySpec - 1;
    snap.window_orbits = mon_length;
    snap.value[RegMonSeq] = nbm_mon_read(int'(RegMonSeq));
    snap.value[RegMonEvents] = nbm_mon_read(int'(RegMonEvents));
    snap.value[RegMonErrors] = nbm_mon_read(int'(RegMonErrors));
    for (int a = 0; a < NumAlgos; a++) begin
      snap.value[RegMonRaw+12'(4*a)]  = nbm_mon_read(int'(RegMonRaw) + 4 * a);
      snap.value[RegMonPass+12'(4*a)] = nbm_mon_read(int'(RegMonPass) + 4 * a);
    end
    mon_snaps.push_back(snap);
  endfunction

  // keep register reads away from a snapshot change
  task mon_settle();
    foreach (mon_snaps[i])
      if (mon_snaps[i].change > cycle - 4 && mon_snaps[i].change < cycle + 8) begin
        wait (cycle >= mon_snaps[i].change + 4);
        return;
      end
  endtask
endclass
