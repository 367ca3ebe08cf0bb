typedef class nb_link_tests;
typedef class nb_edge_tests;
typedef class nb_spy_tests;
typedef class nb_epoch_tests;
typedef class nb_spy_edge_tests;
typedef class nb_clear_tests;
typedef class nb_status_tests;
typedef class nb_ttc_tests;
typedef class nb_play_start_tests;
typedef class nb_end_clear_tests;
typedef class nb_next_run_tests;
typedef class nb_model_change_tests;
typedef class nb_reg_tests;
typedef class nb_spy_traffic_tests;
typedef class nb_sine_tests;

typedef class nb_window_end_tests;
typedef class nb_prescale_tests;

class nb_tests;
  nb_env                                             env;
  nb_model_builder                                   builder;
  string                                             cases;
  bit                                                apb_hold;
  bit                                                mon_run;
  int                                                mon_checked;
  int                                                mon_early_checked;

  // spy_random counts, taken from the commands and not from the environment
  int                                                spy_outcomes[string];
  int                                                expected_beats;
  int                                                expected_replays;
  longint                                            fault_slots          [$];
  // how an accepted PLAY ends: drawn, at its end, by a STOP at its last entry or before it
  enum {StopDrawn, StopNone, StopAtLast, StopBefore} stop_mode;
  nb_tests_model                                     model_tests;
  // the models of a use-case run, whose raw rates on sample events choose its veto
  nb_ensemble                                        menu_models          [$];
  // each accept value on at least this percentage of the unerrored live decisions
  localparam int AcceptShareMin = 5;

  function new(nb_env env);
    this.env = env;
    builder = new(env.rng, env.num_trees);
    model_tests = new(this);
    // the bench folder comes from the include path, the cases sit beside it under dv
    cases = {parent(parent(BenchFile)), "/tests/cases"};
    void'($value$plusargs("cases=%s", cases));
  endfunction

  function string parent(string path);
    for (int i = path.len() - 1; i > 0; i--) if (path[i] == "/") return path.substr(0, i - 1);
    return ".";
  endfunction

  function nb_ensemble case_model(string name);
    nb_ensemble model = new();
    string path = {cases, "/", name};
    if (!model.load(path)) begin
      $display("TEST FAILED: cannot read ensemble %s", path);
      $fatal(1, "missing case file");
    end
    // a build with fewer trees than the case takes its first trees
    if (model.rows.size() > int'(env.num_rows)) begin
      nb_ensemble cut = new();
      foreach (model.rows[i]) begin
        if (model.rows[i] < 2 * int'(env.num_trees) || model.rows[i] >= RowBias)
          cut.add(model.rows[i], model.data[i]);
      end
      $display("%s cut from %0d to %0d rows for %0d trees", name, model.rows.size(),
               cut.rows.size(), env.num_trees);
      model = cut;
    end
    if (model.rows.size() != int'(env.num_rows)) begin
      $display("TEST FAILED: %s has %0d rows, the build needs %0d", path, model.rows.size(),
               env.num_rows);
      $fatal(1, "case file size");
    end
    return model;
  endfunction

  task run(string name);
    if (nb_window_end_tests::owns(name)) begin
      nb_window_end_tests window_end = new(env);
      window_end.run_window_end(name);
      return;
    end
    if (nb_prescale_tests::owns(name)) begin
      nb_prescale_tests prescale = new(env);
      prescale.run_prescale(name);
      return;
    end
    if (TbBuild == BuildTower && !(name inside {"uc1", "directed", "directed_xinit", "uc2", "uc4",
                                                 "uc3_tower", "commit_resync", "commit_resync_xinit",
                                                 "unmapped", "commit_meet", "spy_phase3",
                                                 "disable_read", "run_start_edge",
                                                 "status_clear_meet", "status_clear_read",
                                                 "beat3_phase", "commit_edges", "enable_resync",
                                                 "spy_random", "spy_cancel", "link_error_meet",
                                                 "spy_stop_timing", "spy_arm_drain",
                                                 "spy_ring_restart", "spy_status_end",
                                                 "spy_play_resync", "scan_reset", "epoch_meet",
                                                 "partial_model", "partial_model_xinit",
                                                 "spy_read_end_meet", "spy_play_end_meet",
                                                 "spy_commit_play_end", "spy_play_run_start",
                                                 "spy_disable_play", "link_clear_set",
                                                 "cause_clear_set", "status_edges",
                                                 "restart_edges", "spy_play_start_cycle",
                                                 "cause_clear_end", "reenable_counters",
                                                 "mon_run_start", "play_link_en",
                                                 "shadow_readback", "commit_window",
                                                 "commit_errored", "epoch_wrap", "model_random",
                                                 "commit_coincide", "restart_copy_read",
                                                 "reg_map", "orbit_regs",
                                                 "spy_stop_error", "spy_stall", "irq_random",
                                                 "mon_random", "spy_play_chain"})) begin
      $display("TEST FAILED: test %s is not written for the tower build", name);
      $fatal(1, "unknown test");
    end
    case (name)
      "uc1": uc1();
      "directed", "directed_xinit": directed();
      "uc2": uc2();
      "uc3": uc3();
      "uc3_random", "uc3_tower", "spy_start", "mon_stop": begin
        nb_link_tests link = new(env);
        link.run_link(name);
      end
      "run_start_edge", "status_clear_meet", "status_clear_read", "beat3_phase", "commit_edges",
          "enable_resync": begin
        nb_edge_tests edges = new(env);
        edges.run_edge(name);
      end
      "spy_stop_timing", "spy_arm_drain", "spy_ring_restart", "spy_status_end",
          "spy_play_resync": begin
        nb_spy_tests spy = new(env);
        spy.run_spy(name);
      end
      "epoch_meet", "partial_model", "partial_model_xinit": begin
        nb_epoch_tests epoch = new(env);
        epoch.run_epoch(name);
      end
      "spy_read_end_meet", "spy_play_end_meet", "spy_commit_play_end", "spy_play_run_start",
          "spy_disable_play": begin
        nb_spy_edge_tests spy_edge = new(env);
        spy_edge.run_spy_edge(name);
      end
      "link_clear_set", "cause_clear_set": begin
        nb_clear_tests clears = new(env);
        clears.run_clear(name);
      end
      "status_edges": begin
        nb_status_tests status = new(env);
        status.run_status(name);
      end
      "sine_readback": begin
        nb_sine_tests sine = new(env);
        sine.run_sine(name);
      end
      "restart_edges": begin
        nb_ttc_tests ttc = new(env);
        ttc.run_ttc(name);
      end
      "spy_play_start_cycle": begin
        nb_play_start_tests play_start = new(env);
        play_start.run_play_start(name);
      end
      "cause_clear_end": begin
        nb_end_clear_tests end_clears = new(env);
        end_clears.run_end_clear(name);
      end
      "mon_run_start", "play_link_en", "reenable_counters": begin
        nb_next_run_tests next_run = new(env);
        next_run.run_next_run(name);
      end
      "shadow_readback", "commit_window", "commit_errored", "epoch_wrap", "model_random",
          "commit_coincide", "restart_copy_read": begin
        nb_model_change_tests model_change = new(env);
        model_change.run_model_change(name);
      end
      "reg_map", "orbit_regs", "irq_random", "mon_random": begin
        nb_reg_tests regs = new(env);
        regs.run_regs(name);
      end
      "spy_stop_error", "spy_stall", "spy_play_chain": begin
        nb_spy_traffic_tests spy_traffic = new(env);
        spy_traffic.run_spy_traffic(name);
      end
      "uc5": uc5();
      "model_cause": model_cause();
      "uc4": uc4();
      "uc4_mon": uc4_mon();
      "spy_cancel": spy_cancel();
      "spy_random": spy_random();
      "link_error_meet": link_error_meet();
      "commit_resync", "commit_resync_xinit": model_tests.commit_resync();
      "commit_traffic", "commit_traffic_xinit": model_tests.commit_traffic();
      "commit_meet": model_tests.commit_meet();
      "uc2_resync": model_tests.uc2_resync();
      "spy_commit": model_tests.spy_commit();
      "reset_ready": model_tests.reset_ready();
      "scan_reset": model_tests.scan_reset();
      "lead3_resync": model_tests.lead3_resync();
      "unmapped": model_tests.unmapped();
      "dr2_shift": model_tests.dr2_shift();
      "spy_phase3": model_tests.spy_phase3();
      "disable_read": model_tests.disable_read();
      default: begin
        $display("TEST FAILED: unknown test %s", name);
        $fatal(1, "unknown test");
      end
    endcase
  endtask

  // reset with an ID read in the first cycle out of reset
  task reset_block(int release_phase, bit scan = 0);
    nb_apb_txn first = new();
    first.write = 0;
    first.addr  = RegId;
    env.apply_reset(6, release_phase, first, scan);
    wait (first.done);
    env.check(first.start_cycle == env.ready_cycle, $sformatf(
              "first access started in cycle %0d, reset ended before cycle %0d",
              first.start_cycle,
              env.ready_cycle
              ));
    env.check(first.rdata == (32'h4E42_0100 | 32'(TbBuild)), $sformatf(
              "ID 0x%08h after reset", first.rdata));
    env.read_check(RegConfig, 32'(env.num_trees) | (TbLinks << 9) | (TbClasses << 12), 32'h7FFF,
                   "CONFIG");
    env.read_check(RegOrbitLen, OrbitLenDefault, 32'hFFFFFFFF, "ORBIT_LEN reset value");
    env.read_check(RegResyncDelay, ResyncDelayDefault, 32'hFFFFFFFF, "RESYNC_DELAY reset value");
    env.read_check(RegLinkEn, 32'(LinkEnAll), 32'hFFFFFFFF, "LINK_EN reset value");
    env.read_check(RegStatus, 0, 32'hFFFFFFFF, "STATUS after reset");
  endtask

  task timing(int orbit_len, int quiet_start, int quiet_len, int out_delay, bit [3:0] link_en);
    env.write(RegOrbitLen, orbit_len);
    env.write(RegResyncDelay, ResyncDelayDefault);
    env.write(RegOutDelay, out_delay);
    env.write(RegLinkEn, link_en);
    env.write(RegQuietStart, quiet_start);
    env.write(RegQuietLen, quiet_len);
  endtask

  task decision_setup(bit random_prescales);
    bit [31:0] mask;
    bit [31:0] veto;
    if (TbBuild == BuildObject) env.write(RegHtThreshold, 16'(env.rng.below(3000)));
    env.write(RegDefaultWord, env.rng.word());
    env.write(RegDefaultAccept, env.rng.below(2));
    mask = env.rng.word() & env.rng.word() & env.rng.word();
    if (menu_models.size() != 0) veto = rare_veto(mask);
    else veto = env.rng.word() & env.rng.word() & env.rng.word() & ~mask;
    env.write(RegMask, mask);
    env.write(RegVeto, veto);
    for (int a = 0; a < 32; a++) begin
      int prescale;
      prescale = 1;
      if (random_prescales)
        case (env.rng.below(
            8
        ))
          0: prescale = 0;
          1: prescale = 2;
          2: prescale = 3;
          3: prescale = 7;
          4: prescale = 1 + env.rng.below(20);
          default: prescale = 1;
        endcase
      env.post(RegPrescale + 12'(4 * a), prescale);
    end
    env.wait_apb_idle();
    env.write(RegIntEnable, 32'h1F);
  endtask

  // class scores of a model's rows for one feature vector, from the leaves of the reference model
  function void model_scores(row_t rows[int], bit [1023:0] features, output int score[4]);
    int sum[4];
    for (int c = 0; c < 4; c++) begin
      sum[c] = rows.exists(RowBias) ? int'(score_t'(rows[RowBias][18*c+:18])) : 0;
    end
    for (int t = 0; t < int'(env.num_trees); t++) begin
      bit [1023:0] record;
      int          c;
      if (!rows.exists(2 * t) || !rows.exists(2 * t + 1)) continue;
      record = {rows[2*t+1], rows[2*t]};
      c = TbBuild == BuildTower ? 0 : nbm_tree_class_of(record);
      sum[c] += nbm_tree_leaf(record, features);
    end
    for (int c = 0; c < 4; c++) begin
      score[c] = TbBuild == BuildTower && c > 0 ? 0 : nbm_sat_score(sum[c]);
    end
  endfunction

  // raw words of a model over feature vectors
  function void sample_raw(nb_ensemble model, bit [1023:0] features[$], ref bit [31:0] raw[$]);
    row_t        rows[int];
    bit   [63:0] cuts[32];
    foreach (model.rows[i]) rows[model.rows[i]] = model.data[i];
    for (int a = 0; a < 32; a++) begin
      cuts[a] = rows.exists(RowCutBase + a / 8) ? rows[RowCutBase+a/8][64*(a%8)+:64] : '0;
    end
    foreach (features[e]) begin
      int        score[4];
      bit [31:0] word;
      model_scores(rows, features[e], score);
      for (int a = 0; a < 32; a++) begin
        bit pass_a;
        bit pass_b;
        pass_a  = score[cuts[a][19:18]] >= int'(score_t'(cuts[a][17:0]));
        pass_b  = !cuts[a][40] || score[cuts[a][39:38]] >= int'(score_t'(cuts[a][37:20]));
        word[a] = pass_a && pass_b;
      end
      raw.push_back(word);
    end
  endfunction

  // The veto takes unmasked algorithms in random order while the share of sample events that
  // it vetoes, under the worst of the run's models, stays within a target drawn from 20 to 60
  // percent, or the rarest alone when none fits. A veto of algorithms at common rates vetoes
  // nearly every event.
  function bit [31:0] rare_veto(bit [31:0] mask, bit [1023:0] payloads[$] = '{});
    int             sample_events;
    nb_rng          run_rng;
    bit    [1023:0] features      [$];
    bit    [  31:0] raw           [$];
    int             candidates    [$];
    int             target;
    int             share;
    bit    [  31:0] veto;
    int             lowest;
    int             lowest_rate;

    // the run's own events, or a sample drawn as the run draws its own from a generator seeded
    // by the run's
    sample_events = payloads.size() != 0 ? payloads.size() : 1000;
    run_rng = env.rng;
    env.rng = new(run_rng.next());
    for (int e = 0; e < sample_events; e++) begin
      bit [1023:0] vector;
      nbm_features(payloads.size() != 0 ? payloads[e] : env.random_payload(), vector);
      features.push_back(vector);
    end
    env.rng = run_rng;
    foreach (menu_models[m]) sample_raw(menu_models[m], features, raw);

    target = 20 + int'(env.rng.below(41));
    for (int a = 0; a < 32; a++) if (!mask[a]) candidates.push_back(a);
    veto = 0;
    lowest = -1;
    lowest_rate = 101;
    while (candidates.size() != 0) begin
      int pick;
      int a;
      int trial;
      int alone;
      pick = int'(env.rng.below(candidates.size()));
      a = candidates[pick];
      candidates.delete(pick);
      trial = veto_share(raw, sample_events, veto | (32'h1 << a));
      if (trial <= target) veto |= 32'h1 << a;
      alone = veto_share(raw, sample_events, 32'h1 << a);
      if (alone < lowest_rate) begin
        lowest = a;
        lowest_rate = alone;
      end
    end
    if (veto == 0 && lowest >= 0) veto = 32'h1 << lowest;
    share = veto_share(raw, sample_events, veto);
    $display("VETO %08h over MASK %08h vetoes %0d %% of %0d sample events (target %0d %%)", veto,
             mask, share, sample_events, target);
    return veto;
  endfunction

  // percentage of sample events with a raw bit in the veto, the largest over the models
  function int veto_share(bit [31:0] raw[$], int events, bit [31:0] veto);
    int largest;
    largest = 0;
    for (int m = 0; m < raw.size() / events; m++) begin
      int hits;
      hits = 0;
      for (int e = 0; e < events; e++) if ((raw[m*events+e] & veto) != 0) hits++;
      if (100 * hits / events > largest) largest = 100 * hits / events;
    end
    return largest;
  endfunction

  // slots and cycles of the run
  function longint now_slot();
    return (env.cycle - env.base) / 4;
  endfunction

  function longint slot_cycle(longint slot);
    return env.base + 4 * slot;
  endfunction

  function void print_summary();
    $display(
        "events read %0d, errored %0d, causes framing %0d missing %0d late %0d misaligned %0d resync %0d model %0d",
        env.total_events, env.total_errored, env.cause_count[0], env.cause_count[1],
        env.cause_count[2], env.cause_count[3], env.cause_count[4], env.cause_count[5]);
    $display("unerrored live decisions compared %0d, accept 1 on %0d", env.board.live_compared,
             env.board.live_accepts);
  endfunction

  // a run whose accept sits at one value almost always cannot tell a stuck accept
  function void check_accepts();
    int compared;
    int accepts;
    compared = env.board.live_compared;
    accepts  = env.board.live_accepts;
    env.check(compared != 0 && 100 * accepts >= AcceptShareMin * compared, $sformatf(
              "accept 1 on %0d of %0d unerrored live decisions, below %0d %%",
              accepts,
              compared,
              AcceptShareMin
              ));
    env.check(100 * (compared - accepts) >= AcceptShareMin * compared, $sformatf(
              "accept 0 on %0d of %0d unerrored live decisions, below %0d %%",
              compared - accepts,
              compared,
              AcceptShareMin
              ));
  endfunction

  // a single bin at L is required
  task check_latency();
    int bin_count;
    int latency;
    env.board.print_histogram();
    bin_count = env.board.histogram.num();
    env.check(bin_count == 1, $sformatf("latency histogram has %0d bins", bin_count));
    if (bin_count != 0) begin
      void'(env.board.histogram.first(latency));
      $display("measured L = %0d cycles (limit %0d)", latency, LatencyLimit);
      env.check(latency <= LatencyLimit, $sformatf("L = %0d above %0d", latency, LatencyLimit));
      env.check(latency == LatencySpec, $sformatf("L = %0d, specified %0d", latency, LatencySpec));
    end
  endtask

  task counters_check();
    env.check_causes();
    env.read_check(RegEventCount, env.events_read, 32'hFFFFFFFF, "EVENT_COUNT");
    env.read_check(RegErrorCount, env.errored_read, 32'hFFFFFFFF, "ERROR_COUNT");
    env.read_check(RegAbortCount, nbm_abort_count(), 32'hFFFF, "ABORT_COUNT");
    env.read_check(RegEpoch, env.commit.dones % 256, 32'hFF, "EPOCH");
  endtask

  // use case 1: 20,000 random events at full rate
  task uc1();
    int orbits = 5;
    void'($value$plusargs("orbits=%d", orbits));
    reset_block(0);
    timing(4080, 0, 80, 0, LinkEnAll);
    env.load_sine();
    menu_models = '{case_model(TbBuild == BuildTower ? "ens_twr_1.hex" : "ens_rand_1.hex")};
    decision_setup(1);
    env.load_model(menu_models[0]);
    env.lead = '{0, 1, 0, 2};
    env.send_links = 4'hF;
    env.first_slot = 80;
    env.last_slot = orbits * 4080 - 1;
    env.start_run(0, 1);
    wait (env.cycle >= env.base + 4 * env.last_slot);
    env.drain();
    print_summary();
    env.check(env.sent_events == orbits * 4000, $sformatf("%0d events sent", env.sent_events));
    env.check(env.errored_read == 0, "errored events in a clean run");
    check_latency();
    check_accepts();
    counters_check();
    env.check_status();
    env.read_check(RegIntCause, 32'h1, 32'h3, "INT_CAUSE commit causes");
  endtask

  // hand-made events around the feature corners
  function void crafted_events(ref bit [1023:0] events[$], input int ht_threshold);
    bit [1023:0] payload;
    int          phis    [8] = '{1023, 1024, 2047, 2048, 3071, 3072, 4095, 0};
    // all pT equal
    payload = 0;
    for (int i = 0; i < 16; i++) payload[64*i+:64] = {env.rng.word(), env.rng.word()};
    for (int i = 0; i < 16; i++) payload[64*i+:16] = 500;
    events.push_back(payload);
    // pairs of equal pT across links
    for (int i = 0; i < 16; i++) payload[64*i+:16] = 16'(300 + 200 * (i % 4));
    events.push_back(payload);
    // delta-phi of exactly -2048, 2047 and 0 among the top four
    payload = 0;
    for (int i = 0; i < 16; i++) payload[64*i+:48] = {env.rng.word(), 16'(env.rng.below(50))};
    payload[64*3+:40]  = {12'd2148, 12'd100, 16'd4000};
    payload[64*6+:40]  = {12'd100, 12'hF00, 16'd3000};
    payload[64*9+:40]  = {12'd101, 12'd0, 16'd2000};
    payload[64*12+:40] = {12'd2148, 12'h100, 16'd1000};
    events.push_back(payload);
    // saturating sums: full pT at phi 0, extreme eta
    payload = 0;
    for (int i = 0; i < 16; i++) payload[64*i+:40] = {12'd0, i % 2 ? 12'h800 : 12'h7FF, 16'hFFFF};
    events.push_back(payload);
    // phi on quadrant edges, pT on the HT threshold
    payload = 0;
    for (int i = 0; i < 16; i++) begin
      payload[64*i+:44] = {
        4'(i), 12'(phis[i%8]), 12'(env.rng.word()), 16'(ht_threshold - 1 + i % 3)
      };
    end
    events.push_back(payload);
    // missing HT in the negative quadrants
    for (int i = 0; i < 16; i++) begin
      payload[64*i+:40] = {12'(3072 + 64 * i), 12'(env.rng.word()), 16'(40000 + 1000 * i)};
    end
    events.push_back(payload);
    // nothing
    events.push_back('0);
    payload = 0;
    for (int i = 0; i < 16; i++) payload[64*i+:64] = env.random_object();
    events.push_back(payload);
  endfunction

  task refusals_disabled();
    bit [31:0] value;
    env.refused(0, 12'h070, 0);
    env.refused(1, 12'h070, 32'hFFFF_FFFF);
    env.refused(0, 12'h0A0, 0);
    if (TbLinks == 1) begin
      env.refused(0, RegLinkStatus + 4, 0);
      env.refused(0, RegLinkErrors + 12, 0);
    end
    env.refused(1, RegOrbitLen, 15);
    env.refused(1, RegOrbitLen, 4097);
    env.refused(1, RegQuietLen, env.orbit_len + 1);
    env.write(RegModelAddr, 300 << 4);
    env.refused(1, RegModelData, 32'h1234_5678);
    env.refused(0, RegModelData, 0);
    env.write(RegModelAddr, (2 * env.num_trees - 1) << 4 | 15);
    env.refused(1, RegModelData, 32'h1234_5678, 4'h7);
    env.read(RegModelAddr, value);
    env.check(value[12:0] == 13'((2 * env.num_trees - 1) << 4 | 15), $sformatf(
              "MODEL_ADDR 0x%0h after refused accesses", value));
  endtask

  task directed_run(int phase, int model_kind, int out_delay, bit [3:0] link_en, int lead[4],
                    bit last);
    bit         [1023:0] events       [$];
    bit         [1023:0] features     [$];
    int                  ht_threshold;
    nb_ensemble          model;
    longint              first;
    reset_block(phase);
    if (phase == 0) refusals_disabled();
    timing(512, 0, 80, out_delay, link_en);
    env.load_sine();
    decision_setup(1);
    ht_threshold = 777;
    if (TbBuild == BuildObject) env.write(RegHtThreshold, ht_threshold);
    crafted_events(events, ht_threshold);
    foreach (events[e]) begin
      bit [1023:0] vector;
      nbm_features(events[e], vector);
      features.push_back(vector);
    end
    case (model_kind)
      0: model = builder.probe(features);
      1: model = TbBuild == BuildTower ? builder.rail(1) : builder.saturation();
      3: model = builder.rail(0);
      default: model = case_model(TbBuild == BuildTower ? "ens_twr_2.hex" : "ens_rand_2.hex");
    endcase
    env.load_model(model);
    env.lead = lead;
    env.send_links = 4'hF;
    env.first_slot = 80;
    env.last_slot = 80 + 400;
    first = 80;
    // crafted events on even slots, cycling through the list
    for (longint slot = first; slot <= env.last_slot; slot += 2)
      env.crafted[slot] = events[(slot/2)%events.size()];
    if (TbBuild == BuildTower) tower_faults();
    // the resync sits at a fixed clock phase, the reset release moves
    env.start_run(1, 1);
    env.refused(1, RegOutDelay, 3);
    env.refused(1, RegQuietLen, 10);
    wait (env.cycle >= env.base + 4 * 200);
    env.check_status();
    wait (env.cycle >= env.base + 4 * 300);
    if (last) begin
      env.stop_run();
      env.drain();
    end
    $display("sub-run with reset phase %0d: %0d decisions so far", phase, env.board.decisions);
  endtask

  // one fault of each kind on the only link, every record before and after them clean
  function void tower_faults();
    fault_e kinds[7] = '{
        FaultAbsent,
        FaultMisalign,
        FaultSkipBeat,
        FaultLate,
        FaultBeatOrder,
        FaultBeatId,
        FaultNoLast
    };
    foreach (kinds[k]) begin
      longint slot = 150 + 20 * k;
      env.faults[4*slot] = kinds[k];
      if (kinds[k] == FaultLate) env.faults[4*(slot+1)] = FaultAbsent;
    end
  endfunction

  task directed();
    int leads[4][4] = '{'{0, 0, 0, 0}, '{1, 0, 3, 2}, '{0, 2, 0, 1}, '{3, 3, 0, 3}};
    if (TbBuild == BuildTower) begin
      directed_tower();
      return;
    end
    directed_run(0, 0, 0, 4'hF, leads[0], 0);
    directed_run(1, 1, 63, 4'hF, leads[1], 0);
    directed_run(2, 2, 63, 4'hB, leads[2], 0);
    directed_run(3, 0, 0, 4'hF, leads[3], 1);
    print_summary();
    check_latency();
    counters_check();
  endtask

  // the reset release moves through the 4 phases, each sub-run resets the last one in mid-traffic
  task directed_tower();
    int leads[4][4] = '{'{0, 0, 0, 0}, '{1, 0, 0, 0}, '{2, 0, 0, 0}, '{3, 0, 0, 0}};
    directed_run(0, 0, 0, 4'h1, leads[0], 0);
    directed_run(1, 1, 63, 4'h1, leads[1], 0);
    directed_run(2, 2, 17, 4'h1, leads[2], 0);
    directed_run(3, 3, 0, 4'h1, leads[3], 1);
    print_summary();
    $display("scores on the rails: %0d high, %0d low", env.board.rail_high, env.board.rail_low);
    env.check(env.board.rail_high != 0, "no score reached the high rail");
    env.check(env.board.rail_low != 0, "no score reached the low rail");
    env.check(env.cause_count[CauseMisaligned] != 0, "no misaligned event");
    env.check(env.cause_count[CauseMissing] != 0, "no missing-record event");
    env.check(env.cause_count[CauseLate] != 0, "no late event");
    env.check(env.cause_count[CauseFraming] != 0, "no framing event");
    check_latency();
    counters_check();
  endtask

  // the longest window in crossings that is too short for the copy
  function int short_window();
    return (int'(env.num_rows) + 1) / 4;
  endfunction

  // use case 2: a new model about every 2,000 events, with short windows
  task uc2();
    string  names           [$];
    int     long_orbits = 5;
    int     next_model;
    longint orbit_slots;
    int     expected_epoch;
    void'($value$plusargs("orbits=%d", long_orbits));
    if (TbBuild == BuildTower) names = '{"ens_twr_2.hex", "ens_twr_1.hex"};
    else
      names = '{
          "ens_rand_2.hex",
          "ens_rand_3.hex",
          "ens_rand_4.hex",
          "ens_rand_5.hex",
          "ens_rand_6.hex",
          "ens_rand_1.hex"
      };
    reset_block(0);
    orbit_slots = 2401;
    timing(2401, 0, 90, 5, LinkEnAll);
    env.load_sine();
    foreach (names[n]) menu_models.push_back(case_model(names[n]));
    decision_setup(1);
    env.load_model(menu_models[names.size()-1]);
    env.lead = '{0, 0, 1, 0};
    env.send_links = 4'hF;
    env.first_slot = 90;
    env.last_slot = long_orbits * orbit_slots - 1;
    env.start_run(0, 1);
    next_model = 0;
    // one new model per orbit, written while events flow
    for (int orbit = 0; orbit < long_orbits - 1; orbit++) begin
      while (env.commit.dones != orbit + 1) env.wait_cycles(1);
      env.load_model(case_model(names[next_model%names.size()]));
      next_model++;
      env.check(env.cycle < env.base + 4 * (orbit_slots * (orbit + 1) - 4),
                "shadow load did not fit in the orbit");
      // the last request completes in the cycle before its window opens
      if (orbit == long_orbits - 2) begin
        longint opens;
        opens = env.base + 4 * orbit_slots * (orbit + 1);
        wait (env.cycle >= opens - 3);
        env.write(RegCtrl, CtrlEnable | CtrlCommit);
        env.check(
            env.commit.pending_from == opens, $sformatf(
            "commit pending from cycle %0d, window opens at %0d", env.commit.pending_from, opens));
      end else env.write(RegCtrl, CtrlEnable | CtrlCommit);
      env.refused(1, RegModelData, 32'hDEAD_BEEF);
      env.check_status();
    end
    env.stop_run();
    env.drain();
    counters_check();
    expected_epoch = env.commit.dones;
    env.check(expected_epoch == long_orbits, $sformatf(
              "%0d commits in %0d orbits", expected_epoch, long_orbits));

    // short windows: the copy never fits, each window closing counts an abort
    env.write(RegQuietLen, short_window());
    env.write(RegIntCause, 32'h1F);
    env.cause_seen = 0;
    env.load_model(case_model(names[next_model%names.size()]));
    next_model++;
    env.first_slot = short_window();
    env.last_slot  = 2 * orbit_slots - 1;
    env.start_run(2, 1);
    env.stop_run();
    env.drain();
    counters_check();
    env.check(env.commit.aborts == 2, $sformatf(
              "%0d aborts expected by the testbench", env.commit.aborts));
    env.read_check(RegIntCause, 32'h2, 32'h3, "INT_CAUSE after short windows");
    env.read_check(RegStatus, 32'h2, 32'h6, "STATUS commit pending after aborts");

    // the pending commit retries in a long window
    env.write(RegQuietLen, 90);
    env.first_slot = 90;
    env.last_slot  = orbit_slots + 500;
    env.start_run(3, 0);
    env.stop_run();
    env.drain();
    counters_check();
    env.check(env.commit.dones == expected_epoch + 1, "retry did not commit");
    env.read_check(RegIntCause, 32'h3, 32'h3, "INT_CAUSE after the retry");
    print_summary();
    check_latency();
    check_accepts();
  endtask

  // use case 3: link faults and a resync in mid-event
  task uc3();
    longint slot;
    reset_block(0);
    timing(1001, 0, 90, 0, 4'hF);
    env.load_sine();
    menu_models = '{case_model("ens_rand_3.hex")};
    decision_setup(1);
    env.load_model(menu_models[0]);
    env.lead = '{0, 1, 0, 2};
    env.send_links = 4'hF;
    env.first_slot = 90;
    env.last_slot = 2600;
    // misaligned crossing IDs, missing beats, framing faults
    env.faults[4*100+0] = FaultMisalign;
    env.faults[4*140+1] = FaultSkipBeat;
    env.faults[4*180+2] = FaultBeatOrder;
    env.faults[4*220+3] = FaultBeatId;
    env.faults[4*260+2] = FaultAbsent;
    // a late link: one record a slot late, the next one not sent
    env.faults[4*300+2] = FaultLate;
    env.faults[4*301+2] = FaultAbsent;
    // a link that moves one slot closer for good and must relock
    env.lead_switch_slot[3] = 400;
    env.lead_after[3] = 1;
    env.clean_from_slot = 1600;
    env.start_run(0, 1);

    // resync pin pulse in mid-record of slot 600, restart five slots later
    slot = 600;
    env.upstream_restarts.push_back(slot + 5);
    env.resync.pulses.push_back(env.base + 4 * slot - 3);
    wait (env.cycle >= env.base + 4 * (slot + 300));

    // a second resync through CTRL.RESYNC, completing 3 cycles before a read
    wait (env.cycle >= env.base + 4 * 1490);
    env.upstream_restarts.push_back(1504);
    wait (env.cycle >= env.base + 4 * 1498 - 1);
    env.write(RegCtrl, CtrlEnable | CtrlResync);
    env.check(env.restart_slot == 1504, $sformatf(
              "CTRL.RESYNC restart at slot %0d", env.restart_slot));
    wait (env.cycle >= env.base + 4 * (env.last_slot - 20));
    for (int l = 0; l < 4; l++)
      env.read_check(RegLinkStatus + 12'(4 * l), env.link_status(l), 32'h371F, $sformatf(
                     "LINK_STATUS %0d sticky bits, phase, lock and lead", l));
    for (int l = 0; l < 4; l++)
      env.read_check(RegLinkErrors + 12'(4 * l), env.link_errors(l), 32'hFFFF, $sformatf(
                     "LINK_ERRORS %0d", l));
    wait (env.cycle >= env.base + 4 * env.last_slot);
    env.post(RegCtrl, 0);
    env.wait_apb_idle();
    env.drain();
    print_summary();
    env.check(env.cause_count[CauseMisaligned] != 0, "no misaligned event");
    env.check(env.cause_count[CauseMissing] != 0, "no missing-record event");
    env.check(env.cause_count[CauseLate] != 0, "no late event");
    env.check(env.cause_count[CauseFraming] != 0, "no framing event");
    env.check(env.cause_count[CauseResync] != 0, "no resync event");
    env.check(env.errored_late == 0, $sformatf(
              "%0d errored events after slot %0d", env.errored_late, env.clean_from_slot));
    counters_check();
    check_latency();
    check_accepts();
  endtask

  // use case 5: the fitted ensemble against its double-precision scores
  task uc5();
    bit         [1023:0] payloads [ $];
    real                 reference[ $]  [4];
    nb_ensemble          model;
    int                  trees_in [ 4];
    int                  bias     [ 4];
    bit         [  63:0] cuts     [32];
    real                 worst    [ 4];
    nb_ensemble          full;
    bit         [1023:0] dropped  [ $];
    row_t                fit_rows [int];
    int                  trees_fit[ 4];
    int                  compared;
    int                  railed;
    int                  flipped;
    bit         [  31:0] veto;
    int                  fd;
    string               path;
    path = {cases, "/evt_fit.txt"};
    fd   = $fopen(path, "r");
    if (fd == 0) begin
      $display("TEST FAILED: cannot read %s", path);
      $fatal(1, "missing case file");
    end
    while (!$feof(
        fd
    )) begin
      string          line;
      bit    [1023:0] payload;
      real            score   [4];
      if ($fgets(line, fd) == 0) break;
      if (line.len() < 2) continue;
      if ($sscanf(
              line, "%h %f %f %f %f", payload, score[0], score[1], score[2], score[3]
          ) != 5) begin
        $display("TEST FAILED: unparsed line %0d of %s", payloads.size() + 1, path);
        $fatal(1, "bad case file");
      end
      payloads.push_back(payload);
      reference.push_back(score);
    end
    $fclose(fd);
    $display("%0d events read from %s", payloads.size(), path);
    env.check(payloads.size() == 2000, $sformatf("%0d events in the event file", payloads.size()));

    // class sizes, bias and cuts from the model rows
    model = case_model("ens_fit.hex");
    full  = new();
    void'(full.load({cases, "/ens_fit.hex"}));
    trees_fit = '{0, 0, 0, 0};
    foreach (full.rows[i]) begin
      int row = full.rows[i];
      if (row < RowBias) fit_rows[row] = full.data[i];
      if (row < RowBias && row % 2 == 1) trees_fit[full.data[i][510:509]]++;
    end
    for (int row = 2 * int'(env.num_trees); row + 1 < RowBias; row += 2)
      if (fit_rows.exists(row) && fit_rows.exists(row + 1))
        dropped.push_back({fit_rows[row+1], fit_rows[row]});
    trees_in = '{0, 0, 0, 0};
    foreach (model.rows[i]) begin
      int row = model.rows[i];
      if (row < 2 * int'(env.num_trees) && row % 2 == 1) trees_in[model.data[i][510:509]]++;
      if (row == RowBias)
        for (int c = 0; c < 4; c++) bias[c] = int'(score_t'(model.data[i][18*c+:18]));
      if (row >= RowCutBase && row <= RowLast)
        for (int a = 0; a < 8; a++) cuts[8*(row-RowCutBase)+a] = model.data[i][64*a+:64];
    end
    $display("trees per class %0d %0d %0d %0d, bias %0d %0d %0d %0d", trees_in[0], trees_in[1],
             trees_in[2], trees_in[3], bias[0], bias[1], bias[2], bias[3]);

    // the settings of the fit, prescales 1, no mask and a veto of rare algorithms on these events
    reset_block(0);
    timing(4080, 0, 80, 0, 4'hF);
    env.load_sine();
    env.write(RegHtThreshold, 100);
    env.write(RegDr2Shift, 6);
    env.write(RegDefaultWord, env.rng.word());
    env.write(RegDefaultAccept, 1);
    env.write(RegMask, 0);
    menu_models = '{model};
    veto = rare_veto(0, payloads);
    env.write(RegVeto, veto);
    for (int a = 0; a < 32; a++) env.post(RegPrescale + 12'(4 * a), 1);
    env.wait_apb_idle();
    env.write(RegIntEnable, 32'h1F);
    env.load_model(model);

    // The floating-point scores are those of the whole fit. A smaller build is compared with them
    // less the quantized leaves of the trees it lacks, each within 0.5 of its unquantized leaf,
    // so the bound is that of the whole fit.
    if (dropped.size() != 0) begin
      foreach (payloads[e]) begin
        bit [1023:0] features;
        nbm_features(payloads[e], features);
        foreach (dropped[t]) begin
          reference[e][nbm_tree_class_of(dropped[t])] -= nbm_tree_leaf(dropped[t], features);
        end
      end
      $display("reference scores less the leaves of %0d trees beyond the build", dropped.size());
    end

    env.lead = '{0, 1, 0, 2};
    env.send_links = 4'hF;
    env.first_slot = 80;
    env.last_slot = 80 + payloads.size() - 1;
    foreach (payloads[e]) env.crafted[80+e] = payloads[e];
    env.board.keep = 1;
    env.start_run(0, 1);
    env.stop_run();
    env.drain();
    print_summary();
    env.check(env.errored_read == 0, "errored events in a clean run");
    check_latency();
    counters_check();

    // bound on every class score, and decisions against the unquantized ones
    worst = '{0.0, 0.0, 0.0, 0.0};
    compared = 0;
    railed = 0;
    flipped = 0;
    $display("events whose decision differs from the floating-point decision:");
    foreach (payloads[e]) begin
      observed_t        seen;
      int               score        [4];
      bit        [31:0] float_word;
      bit               float_accept;
      string            detail;
      if (!env.board.kept.exists(80 + e)) begin
        env.fail($sformatf("event %0d has no decision to compare", e));
        continue;
      end
      seen = env.board.kept[80+e];
      for (int c = 0; c < 4; c++) begin
        real bound;
        real error;
        score[c] = int'(score_t'(seen.score[18*c+:18]));
        bound = 0.5 * trees_fit[c];
        env.checks++;
        compared++;
        // A railed score stands for every sum past its rail, so the float score must lie past
        // that rail or inside it by no more than the bound.
        if (score[c] == ScoreMax || score[c] == ScoreMin) begin
          railed++;
          if (score[c] == ScoreMax) error = ScoreMax - reference[e][c];
          else error = reference[e][c] - ScoreMin;
          if (error > bound)
            env.fail($sformatf(
                     "event %0d class %0d: score %0d on a rail, float %f, inside by %f, bound %f",
                     e,
                     c,
                     score[c],
                     reference[e][c],
                     error,
                     bound
                     ));
          continue;
        end
        error = score[c] - reference[e][c];
        if (error < 0.0) error = -error;
        if (error / bound > worst[c]) worst[c] = error / bound;
        if (error > bound)
          env.fail($sformatf(
                   "event %0d class %0d: score %0d, float %f, off by %f, bound %f",
                   e,
                   c,
                   score[c],
                   reference[e][c],
                   error,
                   bound
                   ));
      end
      for (int a = 0; a < 32; a++) begin
        bit pass_a;
        bit pass_b;
        pass_a = reference[e][cuts[a][19:18]] >= real'(int'(score_t'(cuts[a][17:0])));
        pass_b = !cuts[a][40] || reference[e][cuts[a][39:38]] >= real'(int'(score_t'(cuts[a][37:20])));
        float_word[a] = pass_a && pass_b;
      end
      float_accept = (float_word & ~veto) != 0 && (float_word & veto) == 0;
      if (float_word == seen.word && float_accept == seen.accept) continue;
      flipped++;
      detail = "";
      for (int a = 0; a < 32; a++) begin
        if (float_word[a] == seen.word[a]) continue;
        for (int k = 0; k < 2; k++) begin
          int  class_index;
          int  cut_value;
          real distance;
          if (k == 1 && !cuts[a][40]) continue;
          class_index = k == 0 ? int'(cuts[a][19:18]) : int'(cuts[a][39:38]);
          cut_value   = k == 0 ? int'(score_t'(cuts[a][17:0])) : int'(score_t'(cuts[a][37:20]));
          if ((score[class_index] >= cut_value) == (reference[e][class_index] >= real'(cut_value)))
            continue;
          distance = reference[e][class_index] - cut_value;
          detail = {
            detail,
            $sformatf(
                " algo %0d class %0d cut %0d: float %.3f, distance %.3f units, block %0d;",
                a,
                class_index,
                cut_value,
                reference[e][class_index],
                distance,
                score[class_index]
            )
          };
        end
      end
      $display("  event %0d crossing %0d word %08h float %08h accept %0d float %0d:%s", e,
               env.crossing_at(80 + e), seen.word, float_word, seen.accept, float_accept, detail);
    end
    $display("%0d events differ from the floating-point decision", flipped);
    $display("%0d class scores compared, %0d on a rail", compared, railed);
    for (int c = 0; c < 4; c++)
      $display(
          "class %0d: %0d trees, bound %.1f units, largest error %.3f of the bound",
          c,
          trees_in[c],
          0.5 * trees_fit[c],
          worst[c]
      );
    env.check(compared == 4 * payloads.size(), $sformatf("%0d scores compared", compared));
    check_accepts();
  endtask

  // the model cause before the first commit, and none for events read during a later copy
  task model_cause();
    int orbit_slots = 2400;
    int window_start = 40;
    int expected_model;
    int last_old;
    int first_busy;
    int busy_slots;
    // The first copy starts as the window opens and the epoch changes num_rows + 2 cycles later,
    // after the read of window slot last_old (65 at 128 trees). Window slots from first_busy to
    // last_old + 3 carry events, then 3 slots stay empty and the rest carry events again.
    last_old   = (int'(env.num_rows) + 2) / 4;
    first_busy = last_old > 65 ? last_old - 59 : (last_old > 6 ? 6 : 1);
    busy_slots = last_old + 4 - first_busy + 80 - (last_old + 7);
    reset_block(0);
    timing(orbit_slots, window_start, 80, 0, 4'hF);
    env.load_sine();
    decision_setup(1);
    env.load_model(case_model("ens_rand_5.hex"));
    env.lead = '{0, 1, 0, 2};
    env.send_links = 4'hF;
    env.first_slot = 4;
    env.last_slot = 2 * orbit_slots + 30;
    for (int orbit = 0; orbit < 2; orbit++) begin
      longint opens = orbit * orbit_slots + window_start;
      for (int k = first_busy; k <= last_old + 3; k++) env.intrude[opens+k] = 1;
      for (int k = last_old + 7; k < 80; k++) env.intrude[opens+k] = 1;
    end
    expected_model = window_start + last_old - first_busy + 1;
    env.start_run(0, 1);
    while (env.commit.dones != 1) env.wait_cycles(1);
    env.check(env.cause_count[CauseModel] == expected_model, $sformatf(
              "%0d events with the model cause after the first copy", env.cause_count[CauseModel]));
    env.load_model(case_model("ens_rand_6.hex"));
    env.write(RegCtrl, CtrlEnable | CtrlCommit);
    env.check(env.cycle < env.base + 4 * (orbit_slots + window_start - 4),
              "shadow load did not fit in the orbit");
    env.stop_run();
    env.drain();
    print_summary();
    env.check(env.commit.dones == 2, $sformatf("%0d commits", env.commit.dones));
    env.check(
        env.cause_count[CauseModel] == expected_model, $sformatf(
        "%0d events with the model cause, %0d planned", env.cause_count[CauseModel], expected_model
        ));
    env.check(env.sent_events == env.last_slot - 4 + 1 - 2 * 80 + 2 * busy_slots, $sformatf(
              "%0d events sent", env.sent_events));
    check_latency();
    counters_check();
  endtask

  // a write that completes in a chosen cycle, with the monitor reads held off
  task command_at(bit [11:0] addr, bit [31:0] data, longint slot, int phase);
    longint target;
    target = env.base + 4 * slot + phase;
    env.check(env.cycle < target - 12, $sformatf(
              "command 0x%03h for slot %0d planned too late", addr, slot));
    wait (env.cycle >= target - 12);
    apb_hold = 1;
    env.wait_apb_idle();
    wait (env.cycle >= target - 2);
    env.write(addr, data);
    apb_hold = 0;
    env.check(env.cycle == target, $sformatf(
              "command 0x%03h completed in cycle %0d, planned %0d", addr, env.cycle, target));
  endtask

  task read_free(bit [11:0] addr, output bit [31:0] data, output longint done);
    wait (!apb_hold);
    env.read(addr, data);
    done = env.cycle;
  endtask

  // poll a status bit until it reads the wanted value
  task poll(bit [11:0] addr, int bit_index, bit value, int limit, string what);
    bit [31:0] data;
    longint    start;
    start = env.cycle;
    forever begin
      wait (!apb_hold);
      env.read(addr, data);
      if (data[bit_index] == value) break;
      if (env.cycle > start + limit) begin
        env.fail($sformatf(
                 "%s: bit %0d of 0x%03h still %0d after %0d cycles",
                 what,
                 bit_index,
                 addr,
                 data[bit_index],
                 limit
                 ));
        break;
      end
      env.wait_cycles(4);
    end
    env.checks++;
  endtask

  // every snapshot register after each window end, against the model's snapshot
  task mon_checker();
    int index;
    index = 0;
    while (mon_run) begin
      nb_mon_snapshot        snap;
      bit             [31:0] data;
      longint                done;
      int                    seq_before;
      if (env.mon_snaps.size() <= index) begin
        env.wait_cycles(1);
        continue;
      end
      snap = env.mon_snaps[index];
      seq_before = (snap.value[RegMonSeq] + 65535) % 65536;
      if (env.cycle + 8 < snap.change) begin
        read_free(RegMonSeq, data, done);
        if (done + 3 <= snap.change) begin
          env.check(data[15:0] == 16'(seq_before), $sformatf(
                    "MON_SEQ 0x%04h before the snapshot of slot %0d, expected 0x%04h",
                    data[15:0],
                    snap.slot,
                    seq_before
                    ));
          mon_early_checked++;
        end
      end
      wait (env.cycle >= snap.change + 3);
      foreach (snap.value[addr]) begin
        read_free(addr, data, done);
        env.check(data == snap.value[addr], $sformatf(
                  "snapshot of slot %0d (window of %0d orbits): 0x%03h reads 0x%08h, model 0x%08h",
                  snap.slot,
                  snap.window_orbits,
                  addr,
                  data,
                  snap.value[addr]
                  ));
      end
      read_free(RegMonSeq, data, done);
      env.check(data == snap.value[RegMonSeq], $sformatf(
                "MON_SEQ 0x%08h after the snapshot reads", data));
      if (env.mon_snaps.size() > index + 1)
        env.check(done + 3 <= env.mon_snaps[index+1].change, $sformatf(
                  "snapshot of slot %0d read too late to compare, adjust the test", snap.slot));
      mon_checked++;
      index++;
    end
  endtask

  function void fault_at(longint slot, int link, fault_e kind);
    link = link % TbLinks;
    env.faults[4*slot+link] = kind;
    if (kind == FaultLate) env.faults[4*(slot+1)+link] = FaultAbsent;
  endfunction

  // one row at a time so that the monitor reads are not held up
  task load_model_paced(nb_ensemble model);
    int last_row;
    last_row = -2;
    foreach (model.rows[i]) begin
      wait (!apb_hold);
      if (model.rows[i] != last_row + 1) env.post(RegModelAddr, 32'(model.rows[i] << 4));
      for (int w = 0; w < 16; w++) env.post(RegModelData, model.data[i][32*w+:32]);
      last_row = model.rows[i];
      env.wait_apb_idle();
    end
  endtask

  // the spy model sets stopped at its cycle, and the read compares it
  task spy_stopped_wait(int limit, string what);
    longint start;
    start = env.cycle;
    while ((env.spy_capturing || env.spy_stopping) && env.cycle < start + limit) env.wait_cycles(1);
    env.check(env.spy_stopped, $sformatf("%s: the spy model is not stopped", what));
    wait (!apb_hold);
    env.read_check(RegSpyStatus, 32'h2, 32'h3, what);
  endtask

  // stream a range out and wait for its last beat
  task spy_readout(int start, int length, int ready_percent);
    longint limit;
    env.write(RegSpyStart, start);
    env.write(RegSpyLen, length);
    env.read_check(RegSpyStart, start, 32'h1FF, "SPY_START");
    env.read_check(RegSpyLen, length, 32'h3FF, "SPY_LEN");
    env.spy_ready_percent = ready_percent;
    env.write(RegSpyCtrl, SpyRead | (env.spy_stop_on_error ? SpyStopOnError : 0));
    env.check(env.spy_reading, "readout was refused");
    env.read_check(RegSpyStatus, 32'h6, 32'hF, "SPY_STATUS while reading");
    limit = env.cycle + 40 + 200 * SpyBeats * length / ready_percent;
    while (env.spy_beats.size() != 0 && env.cycle < limit) env.wait_cycles(1);
    env.check(env.spy_beats.size() == 0, $sformatf("%0d readout beats missing", env.spy_beats.size()
              ));
    env.spy_ready_percent = 100;
    poll(RegSpyStatus, 2, 0, 100, "readout end");
    env.read_check(RegIntCause, 32'h80, 32'h80, "SPY_DONE after the readout");
    env.write(RegIntCause, 32'h80);
  endtask

  // spy status bits 3:0, the committed bit and the entry count
  task spy_status_check(bit [3:0] flags, string what);
    int entries;
    entries = env.spy_ring.size();
    env.read_check(RegSpyStatus, 32'(entries) << 16 | 32'(nbm_spy_committed()) << 4 | 32'(flags),
                   32'h03FF_001F, what);
  endtask

  // use case 4: capture, readout and playback, with a commit held back by the playback
  task uc4();
    int            orbit_slots = 400;
    longint        arm_orbit;
    longint        play_orbit;
    longint        soe_fault;
    bit     [31:0] data;
    int            errored_in_range;
    int            aborts_before;
    int            dones_before;
    int            entries;
    int            leads             [4] = '{0, 1, 0, 2};
    reset_block(0);

    // nothing captured yet
    env.read_check(RegSpyCtrl, SpyStopOnError, 32'h1F, "SPY_CTRL after reset");
    env.read_check(RegSpyStatus, 0, 32'h03FF_000F, "SPY_STATUS after reset");
    env.refused(1, RegSpyCtrl, SpyRead | SpyStopOnError);
    env.refused(1, RegSpyCtrl, SpyPlay | SpyStopOnError);

    timing(orbit_slots, 0, 80, 7, LinkEnAll);
    env.load_sine();
    menu_models = '{
        case_model(TbBuild == BuildTower ? "ens_twr_1.hex" : "ens_rand_1.hex"),
        case_model(TbBuild == BuildTower ? "ens_twr_2.hex" : "ens_rand_2.hex")
    };
    decision_setup(1);
    env.write(RegIntEnable, 32'hFF);
    env.write(RegMonWindow, 1);
    env.load_model(menu_models[0]);
    env.lead = leads;
    env.send_links = 4'hF;
    env.first_slot = 80;
    env.last_slot = 60 * orbit_slots;

    // link faults: the first falls out of the ring when it wraps, the others stay in it
    arm_orbit = 8;
    fault_at(arm_orbit * orbit_slots + 150, 0, FaultMisalign);
    fault_at(arm_orbit * orbit_slots + 300, 1, FaultSkipBeat);
    fault_at((arm_orbit + 1) * orbit_slots + 120, 2, FaultAbsent);
    fault_at((arm_orbit + 1) * orbit_slots + 200, 3, FaultLate);
    fault_at((arm_orbit + 1) * orbit_slots + 250, 0, FaultBeatId);

    env.start_run(0, 1);
    mon_run = 1;
    fork
      mon_checker();
    join_none
    while (env.commit.dones != 1) env.wait_cycles(1);
    load_model_paced(menu_models[1]);

    // capture across a ring wrap, stopped by SPY_CTRL.STOP
    command_at(RegSpyCtrl, SpyArm, arm_orbit * orbit_slots + 100, 2);
    env.read_check(RegSpyFirst, 0, 32'h1FF, "SPY_FIRST after the first arm");
    env.read_check(RegSpyCtrl, 0, 32'h1F, "SPY_CTRL with STOP_ON_ERROR cleared");
    env.read_check(RegSpyStatus, 32'h1, 32'hF, "SPY_STATUS while capturing");
    env.refused(1, RegSpyCtrl, SpyRead);
    env.refused(1, RegSpyCtrl, SpyPlay);
    command_at(RegSpyCtrl, SpyStop, (arm_orbit + 1) * orbit_slots + 360, 2);
    spy_stopped_wait(400, "capture stop");
    $display("cycle %0d: capture stopped, %0d events captured, %0d kept", env.cycle, env.spy_total,
             env.spy_ring.size());
    env.check(env.spy_total > SpyDepth, $sformatf("only %0d events captured", env.spy_total));
    spy_status_check(4'h2, "SPY_STATUS after the stop");
    env.read_check(RegSpyFirst, (env.spy_total - SpyDepth) % SpyDepth, 32'h1FF,
                   "SPY_FIRST after the ring wrapped");
    env.read_check(RegIntCause, 32'h40, 32'hC0, "SPY_STOPPED");
    env.write(RegIntCause, 32'h40);

    // every entry with random backpressure, with refusals while it streams
    env.write(RegSpyStart, 0);
    env.write(RegSpyLen, SpyDepth);
    env.spy_ready_percent = 60;
    env.write(RegSpyCtrl, SpyRead);
    env.check(env.spy_reading, "readout was refused");
    env.wait_cycles(50);
    env.refused(1, RegSpyCtrl, SpyArm);
    env.refused(1, RegSpyCtrl, SpyRead);
    env.refused(1, RegSpyCtrl, SpyPlay);
    spy_status_check(4'h6, "SPY_STATUS while reading");
    while (env.spy_beats.size() != 0 && env.cycle < env.watchdog) env.wait_cycles(1);
    env.spy_ready_percent = 100;
    poll(RegSpyStatus, 2, 0, 100, "readout end");
    env.read_check(RegIntCause, 32'h80, 32'h80, "SPY_DONE after the readout");
    env.write(RegIntCause, 32'h80);
    // a range that wraps around the ring
    spy_readout(SpyDepth - 12, 30, 30);

    // commit pending, then a playback across the next quiet window
    for (int j = 300; j < 500; j++) if (env.spy_ring[j].error) errored_in_range++;
    env.check(errored_in_range != 0, "no errored event in the playback range");
    play_orbit = (env.cycle - env.base) / (4 * orbit_slots) + 2;
    env.write(RegSpyStart, 300);
    env.write(RegSpyLen, 200);
    aborts_before = env.commit.aborts;
    dones_before  = env.commit.dones;
    command_at(RegCtrl, CtrlEnable | CtrlCommit, play_orbit * orbit_slots + 290, 2);
    command_at(RegSpyCtrl, SpyPlay, play_orbit * orbit_slots + 298, 2);
    env.check(env.play_active, "playback was refused");
    spy_status_check(4'hA, "SPY_STATUS while playing");
    env.refused(1, RegSpyCtrl, SpyArm);
    env.refused(1, RegSpyCtrl, SpyRead);
    while (env.play_active) env.wait_cycles(1);
    $display("cycle %0d: playback read its last entry", env.cycle);
    poll(RegSpyStatus, 3, 0, 100, "playback end");
    env.check(env.commit.pending && env.commit.dones == dones_before,
              "commit did not wait for the playback");
    env.check(env.commit.aborts == aborts_before + 1, $sformatf(
              "%0d aborts during the playback", env.commit.aborts - aborts_before));
    env.read_check(RegIntCause, 32'h82, 32'h82, "SPY_DONE and COMMIT_ABORT after the playback");
    env.check_status();
    while (env.commit.dones == dones_before) env.wait_cycles(1);
    env.check(env.cycle > env.play_end_cycle + 4 * (orbit_slots - 200),
              "commit completed in the window of the playback");
    env.check_status();

    // second capture, ended by STOP_ON_ERROR
    soe_fault = (play_orbit + 2) * orbit_slots + 260;
    fault_at(soe_fault, 1, FaultMisalign);
    command_at(RegSpyCtrl, SpyArm | SpyStopOnError, (play_orbit + 2) * orbit_slots + 150, 2);
    env.read_check(RegSpyCtrl, SpyStopOnError, 32'h1F, "SPY_CTRL with STOP_ON_ERROR set");
    spy_stopped_wait(int'(env.base + 4 * soe_fault - env.cycle) + 400, "stop on error");
    entries = env.spy_ring.size();
    env.check(
        entries == 110 && env.spy_ring[entries-1].slot == soe_fault &&
              env.spy_ring[entries-1].error,
        $sformatf("%0d entries, last from slot %0d", entries, env.spy_ring[entries-1].slot));
    spy_status_check(4'h2, "SPY_STATUS after the stop on error");
    env.read(RegSpyFirst, data);
    $display("SPY_FIRST %0d after the second arm, not compared", data[8:0]);
    spy_readout(0, entries, 50);
    // replay the last entries, the errored one among them
    play_orbit = (env.cycle - env.base) / (4 * orbit_slots) + 1;
    env.last_slot = play_orbit * orbit_slots + 300;
    env.write(RegSpyStart, entries - 8);
    env.write(RegSpyLen, 8);
    command_at(RegSpyCtrl, SpyPlay | SpyStopOnError, play_orbit * orbit_slots + 200, 1);
    while (env.play_active) env.wait_cycles(1);
    poll(RegSpyStatus, 3, 0, 100, "second playback end");

    mon_run = 0;
    env.stop_run();
    env.drain();
    print_summary();
    $display("%0d replayed decisions, %0d spy beats, %0d snapshots compared (%0d checked early)",
             env.board.replayed, env.spy_beats_checked, mon_checked, mon_early_checked);
    env.check(env.board.replayed == 208, $sformatf("%0d replayed decisions", env.board.replayed));
    env.check(env.spy_beats_checked == SpyBeats * (SpyDepth + 30 + entries), $sformatf(
              "%0d spy beats", env.spy_beats_checked));
    env.check(mon_checked >= int'(env.mon_snaps.size()) - 1 && mon_checked > 10, $sformatf(
              "%0d of %0d snapshots compared", mon_checked, env.mon_snaps.size()));
    check_latency();
    check_accepts();
    counters_check();
  endtask

  // monitor windows of 1 and 2 orbits, a restart in mid-window, faults on every link
  task uc4_mon();
    int     orbit_slots = 200;
    longint restart;
    int     injected;
    reset_block(0);
    env.read_check(RegMonWindow, 0, 32'hFFFF, "MON_WINDOW after reset");
    timing(orbit_slots, 100, 80, 0, LinkEnAll);
    env.load_sine();
    menu_models = '{case_model("ens_rand_3.hex")};
    decision_setup(1);
    env.write(RegIntEnable, 32'hFF);
    env.write(RegMonWindow, 1);
    env.load_model(menu_models[0]);
    env.lead = '{1, 0, 0, 2};
    env.send_links = 4'hF;
    env.first_slot = 4;
    restart = 9 * orbit_slots + 60;
    env.last_slot = restart + 3 * orbit_slots + 150;
    for (longint slot = 8; slot < env.last_slot - 20; slot++) begin
      fault_e kinds[4] = '{FaultAbsent, FaultMisalign, FaultSkipBeat, FaultLate};
      int crossing;
      crossing = int'(slot < restart ? slot % orbit_slots : (slot - restart) % orbit_slots);
      if (!(crossing inside {[2 : 96], [182 : 196]})) continue;
      if (slot > restart - 10 && slot < restart + 10) continue;
      if (!env.rng.chance(2)) continue;
      fault_at(slot, env.rng.below(4), kinds[env.rng.below(4)]);
      slot++;
      injected++;
    end
    env.start_run(0, 1);
    mon_run = 1;
    fork
      mon_checker();
    join_none

    // two-orbit windows from the window that starts at orbit 5
    wait (env.cycle >= env.base + 4 * (4 * orbit_slots + 50));
    env.write(RegMonWindow, 2);

    // a CTRL.RESYNC restart ends the window that started at orbit 9 after 60 slots
    env.upstream_restarts.push_back(restart);
    command_at(RegCtrl, CtrlEnable | CtrlResync, restart - 6, 1);
    env.check(env.restart_slot == restart, $sformatf(
              "CTRL.RESYNC restart at slot %0d", env.restart_slot));
    wait (env.cycle >= env.base + 4 * (restart + orbit_slots + 50));
    env.write(RegMonWindow, 1);

    wait (env.cycle >= env.base + 4 * (env.last_slot - 10));
    mon_run = 0;
    env.stop_run();
    env.drain();
    print_summary();
    $display("%0d faults injected, %0d snapshots taken, %0d compared (%0d checked early)",
             injected, env.mon_snaps.size(), mon_checked, mon_early_checked);
    foreach (env.mon_snaps[i])
      $display(
          "  snapshot %0d: window ended at slot %0d, %0d orbits, %0d events, %0d errored",
          i,
          env.mon_snaps[i].slot,
          env.mon_snaps[i].window_orbits,
          env.mon_snaps[i].value[RegMonEvents],
          env.mon_snaps[i].value[RegMonErrors]
      );
    env.check(env.mon_snaps.size() == 10, $sformatf("%0d snapshots", env.mon_snaps.size()));
    env.check(mon_checked == env.mon_snaps.size(), $sformatf(
              "%0d of %0d snapshots compared", mon_checked, env.mon_snaps.size()));
    env.check(env.errored_read != 0, "no errored event");
    check_latency();
    check_accepts();
    counters_check();
  endtask

  // playbacks ended early by SPY_CTRL.STOP and by the end of the run
  task spy_cancel();
    int            orbit_slots = 400;
    longint        play_slot;
    longint        stop_slot;
    longint        last_slot;
    longint        done;
    longint        limit;
    int            dones_before;
    bit     [31:0] data;
    reset_block(0);
    timing(orbit_slots, 0, 80, 5, LinkEnAll);
    env.load_sine();
    decision_setup(1);
    env.write(RegIntEnable, 32'hFF);
    env.load_model(case_model(TbBuild == BuildTower ? "ens_twr_2.hex" : "ens_rand_4.hex"));
    env.lead = '{1, 0, 2, 0};
    env.send_links = 4'hF;
    env.first_slot = 80;
    env.last_slot = 3 * orbit_slots;
    env.board.keep = 1;
    env.start_run(0, 1);
    while (env.commit.dones != 1) env.wait_cycles(1);

    command_at(RegSpyCtrl, SpyArm, orbit_slots + 100, 1);
    command_at(RegSpyCtrl, SpyStop, orbit_slots + 160, 1);
    spy_stopped_wait(400, "capture stop");
    env.check(env.spy_ring.size() == 60, $sformatf("%0d entries", env.spy_ring.size()));

    // a stop in slot phase 1 keeps the entry of its slot, the next slot is live
    env.write(RegSpyStart, 10);
    env.write(RegSpyLen, 40);
    play_slot = (env.cycle - env.base) / 4 + 8;
    stop_slot = play_slot + 12;
    env.check(!env.window_open(play_slot) && !env.window_open(stop_slot + 2),
              "the playback runs into a quiet window");
    command_at(RegSpyCtrl, SpyPlay, play_slot, 1);
    env.check(env.play_active && env.play_first_slot == play_slot + 2,
              "PLAY in phase 1 was refused or misplaced");
    dones_before = env.commit.dones;
    command_at(RegCtrl, CtrlEnable | CtrlCommit, play_slot + 5, 2);
    spy_status_check(4'hA, "SPY_STATUS while playing");
    command_at(RegSpyCtrl, SpyStop, stop_slot, 1);
    env.wait_cycles(8);
    env.check(!env.play_active, "playback model still active after the stop");
    env.read_check(RegSpyStatus, 32'h2, 32'hF, "SPY_STATUS after the stop");
    env.read_check(RegIntCause, 32'h80, 32'h80, "SPY_DONE after the stop");
    env.write(RegIntCause, 32'h80);
    env.check(env.commit.pending, "commit not pending after the playback");
    limit = env.cycle + 8 * orbit_slots;
    while (env.commit.dones == dones_before && env.cycle < limit) env.wait_cycles(1);
    env.check(env.commit.dones == dones_before + 1, "commit did not complete after the playback");
    env.check_status();

    // the end of the run ends a playback, and the spy takes commands again
    env.write(RegSpyStart, 0);
    env.write(RegSpyLen, 60);
    play_slot = (env.cycle - env.base) / 4 + 8;
    while (env.window_open(play_slot) || env.window_open(play_slot + 10)) play_slot++;
    last_slot = play_slot + 10;
    env.check(!env.window_open(play_slot) && !env.window_open(last_slot),
              "the playback runs into a quiet window");
    env.last_slot = last_slot;
    command_at(RegSpyCtrl, SpyPlay, play_slot, 1);
    command_at(RegCtrl, 0, last_slot, 1);
    // the status is sampled in the setup phase, a cycle before the read completes
    env.wait_cycles(2);
    read_free(RegSpyStatus, data, done);
    env.check(
        done >= env.base + 4 * last_slot + 5 && done <= env.base + 4 * last_slot + 7
              && data[3] == 0,
        $sformatf(
        "SPY_STATUS 0x%08h in cycle %0d, %0d cycles after the disable",
        data,
        done,
        done - (env.base + 4 * last_slot + 1)
        ));
    env.read_check(RegIntCause, 32'h80, 32'h80, "SPY_DONE after the end of the run");
    env.write(RegSpyCtrl, SpyArm);
    env.read_check(RegSpyStatus, 32'h1, 32'hF, "SPY_STATUS after an arm");
    env.drain();
    print_summary();
    env.check(env.board.replayed == 11 + 9, $sformatf("%0d replayed decisions", env.board.replayed
              ));
    check_latency();
    counters_check();
  endtask

  // the rule that decides a SPY_CTRL write, named for the outcome counts
  function string spy_case(bit [31:0] data);
    int    commands;
    int    entries;
    string name;
    commands = int'(data[0]) + int'(data[1]) + int'(data[3]) + int'(data[4]);
    entries  = env.spy_ring.size();
    if (commands > 1) return "several commands";
    if (commands == 0) return "no command";
    if (data & SpyArm) return env.spy_reading || env.play_active ? "ARM while busy" : "ARM";
    if (data & SpyStop) begin
      if (env.spy_capturing) return "STOP of a capture";
      if (env.spy_reading) return "STOP in a readout";
      return env.play_active ? "STOP of a playback" : "STOP while idle";
    end
    name = (data & SpyRead) ? "READ" : "PLAY";
    if (!env.spy_stopped) return {name, " while not stopped"};
    if (env.spy_reading || env.play_active) return {name, " while busy"};
    if ((data & SpyPlay) && !env.running) return "PLAY with the run stopped";
    if (env.spy_len == 0) return {name, " with SPY_LEN 0"};
    if (env.spy_start >= entries) return {name, " with SPY_START past the entries"};
    if (env.spy_len > entries) return {name, " with SPY_LEN above the entries"};
    if (env.spy_start + env.spy_len > entries)
      return {
        name, entries == SpyDepth ? " wrapping a full ring" : " wrapping a partly filled ring"
      };
    return {name, entries == SpyDepth ? " in a full ring" : " in a partly filled ring"};
  endfunction

  function void spy_count(string what);
    if (spy_outcomes.exists(what)) spy_outcomes[what]++;
    else spy_outcomes[what] = 1;
  endfunction

  // a write whose outcome apb_done checks against the refusal rules
  task spy_write(bit [11:0] addr, bit [31:0] data, string what, output bit refused);
    nb_apb_txn txn = new();
    txn.write = 1;
    txn.addr  = addr;
    txn.data  = data;
    txn.strb  = 4'hF;
    env.apb.push(txn);
    wait (txn.done);
    refused = txn.err;
    spy_count({what, refused ? " refused" : " accepted"});
  endtask

  function bit fault_near(longint slot);
    if (!env.spy_capturing) return 0;
    foreach (fault_slots[i]) if (fault_slots[i] >= slot - 1 && fault_slots[i] <= slot + 3) return 1;
    return 0;
  endfunction

  // Commands wait while a capture stop, a readout end, a playback end or an errored event in a
  // capture is a few cycles away, because the specification leaves the cycle of those changes
  // free and a command meeting one has two outcomes.
  task spy_settle();
    forever begin
      bit near;
      near = env.play_active && env.play_queue.size() <= 3;
      near |= env.spy_reading && env.spy_beats.size() <= 24;
      near |= env.cycle < env.spy_settle_until;
      near |= fault_near((env.cycle - env.base) / 4);
      if (env.spy_stopping) spy_stopped_wait(1000, "capture stop");
      else if (near) env.wait_cycles(1);
      else break;
    end
  endtask

  // non-quiet slots from first to last, which a playback reads one entry each
  function int play_slots(longint first, longint last);
    int count;
    count = 0;
    for (longint s = first; s <= last; s++) if (!env.window_open(s)) count++;
    return count;
  endfunction

  function longint play_last_slot(longint first, int length);
    longint slot;
    int     count;
    slot  = first;
    count = 0;
    forever begin
      if (!env.window_open(slot)) count++;
      if (count == length) return slot;
      slot++;
    end
  endfunction

  // range registers, with the edges of the entry count drawn often
  task spy_range_write();
    int        entries;
    int        most;
    bit [31:0] start;
    bit [31:0] length;
    bit        refused;
    entries = env.spy_ring.size();
    most = entries == 0 ? 1 : entries;
    case (env.rng.below(
        10
    ))
      0: start = entries;
      1: start = entries + env.rng.below(SpyDepth - entries + 1);
      2: start = env.rng.word();
      3, 4: start = most - 1 - env.rng.below(most < 12 ? most : 12);
      default: start = env.rng.below(most);
    endcase
    case (env.rng.below(
        14
    ))
      0: length = 0;
      1: length = 513 + env.rng.below(511);
      2: length = entries + 1;
      3: length = most > 48 ? 48 : most;
      4: length = 32'h400 | (1 + env.rng.below(most < 24 ? most : 24));
      5: length = env.rng.word() & 32'hFFFF_FC3F;
      6: length = 32'h400;
      default: length = 1 + env.rng.below(most < 24 ? most : 24);
    endcase
    spy_write(RegSpyStart, start, "SPY_START", refused);
    if (length[9:0] == 0) spy_write(RegSpyLen, length, "SPY_LEN of 0", refused);
    else if (length[9:0] > SpyDepth) spy_write(RegSpyLen, length, "SPY_LEN above 512", refused);
    else if (length[31:10] != 0) spy_write(RegSpyLen, length, "SPY_LEN with high bits", refused);
    else spy_write(RegSpyLen, length, "SPY_LEN", refused);
    env.read_check(RegSpyStart, env.spy_start, 32'hFFFF_FFFF, "SPY_START");
    env.read_check(RegSpyLen, env.spy_len, 32'hFFFF_FFFF, "SPY_LEN");
  endtask

  // a SPY_CTRL write and its effect on the counts of this test
  task spy_control(bit [31:0] data);
    string  what;
    int     length;
    bit     refused;
    longint first;
    longint last;
    longint stop_slot;
    int     stop_phase;
    what   = spy_case(data);
    length = env.spy_len;
    // long readouts run at full rate to keep the test short
    if (data & SpyRead)
      env.spy_ready_percent = length > 64 || env.rng.chance(40) ? 100 : 25 + env.rng.below(75);
    spy_write(RegSpyCtrl, data, what, refused);
    first = (env.cycle - env.base) / 4 + 2;
    env.read_check(RegSpyCtrl, 32'(env.spy_stop_on_error) << 2, 32'hFFFF_FFFF, "SPY_CTRL");
    if (refused) return;
    if (data & SpyRead) expected_beats += SpyBeats * length;
    if (!(data & SpyPlay)) return;

    // a playback runs to its end or is stopped at a drawn slot and phase
    last = play_last_slot(first, length);
    if (stop_mode == StopNone || stop_mode == StopDrawn && !env.rng.chance(
            40
        ) || last < first + 6) begin
      expected_replays += length;
      return;
    end
    stop_slot  = first + 4 + env.rng.below(int'(last - first - 2));
    stop_phase = env.rng.below(4);
    if (stop_mode == StopBefore) stop_slot = first + 4 + env.rng.below(int'(last - first - 4));
    if (stop_mode == StopAtLast || stop_mode == StopDrawn && env.rng.chance(25)) begin
      stop_slot  = last;
      stop_phase = 0;
    end
    command_at(RegSpyCtrl, SpyStop | (env.spy_stop_on_error ? SpyStopOnError : 0), stop_slot,
               stop_phase);
    expected_replays += stop_slot >= last ? length : play_slots(first, stop_slot);
    spy_count(stop_slot >= last ? "STOP as the last entry is read" : "STOP in a playback");
    env.check(!env.play_active, $sformatf("playback still runs after a STOP in slot %0d", stop_slot
              ));
  endtask

  function bit [31:0] several_commands();
    bit [31:0] commands[4] = '{SpyArm, SpyStop, SpyRead, SpyPlay};
    bit [31:0] data;
    int        count;
    data  = 0;
    count = 0;
    while (count < 2) begin
      data |= env.rng.chance(50) ? commands[env.rng.below(4)] : env.rng.word() & 32'h1B;
      count = $countones(data);
    end
    return data | (env.rng.chance(50) ? SpyStopOnError : 0);
  endfunction

  // SPY_STATUS and the SPY causes whenever no change is due
  task spy_state_check();
    bit [3:0] flags;
    if (env.spy_capturing || env.commit.copying || env.cycle < env.commit.epoch_change + 8) return;
    flags = {env.play_active, env.spy_reading, env.spy_stopped, env.spy_capturing};
    spy_status_check(flags, "SPY_STATUS");
    env.read_check(RegIntCause, 32'(env.cause_seen & 8'hC0), 32'hC0, "SPY causes");
    env.write(RegIntCause, 32'hC0);
  endtask

  // LINK_ERROR rises in the cycle after the flag cycle of a record, which is the cycle after its
  // last beat, and a clear completing in that cycle leaves it set
  task link_error_clear(int extra);
    int     link;
    longint slot;
    longint flag;
    longint clear;
    link = TbLinks - 1;
    slot = (env.cycle - env.base) / 4 + 30;
    while (env.window_open(slot)) slot++;
    env.write(RegLinkStatus + 12'(4 * link), 32'h1F);
    env.write(RegIntCause, 32'h04);
    fault_at(slot, link, FaultMisalign);
    flag  = env.base + 4 * slot - 1 - 4 * env.lead[link];
    clear = flag + extra;
    command_at(RegIntCause, 32'h04, (clear - env.base) / 4, int'((clear - env.base) % 4));
    wait (env.cycle >= flag + 3);
    env.check(env.cause_seen[IrqLinkError] == (extra <= 1) && env.link_error_last == flag,
              $sformatf(
              "model LINK_ERROR %0d after a clear %0d cycles after the flag cycle, flagged in %0d",
              env.cause_seen[IrqLinkError],
              extra,
              env.link_error_last
              ));
    env.wait_cycles(2);
    env.read_check(RegIntCause, 32'(env.cause_seen[IrqLinkError]) << 2, 32'h04, $sformatf(
                   "LINK_ERROR after a clear %0d cycles after the flag cycle", extra));
  endtask

  // INT_CAUSE clears one cycle before, in, and one and two cycles after a LINK_ERROR flag cycle
  task link_error_meet();
    int orbit_slots = 400;
    reset_block(0);
    timing(orbit_slots, 0, 80, 0, LinkEnAll);
    env.load_sine();
    decision_setup(0);
    env.write(RegIntEnable, 32'hFF);
    env.load_model(case_model(TbBuild == BuildTower ? "ens_twr_1.hex" : "ens_rand_2.hex"));
    env.lead = '{1, 0, 2, 0};
    if (TbBuild == BuildTower) env.lead[0] = 1;
    env.send_links = 4'hF;
    env.first_slot = 80;
    env.last_slot  = 2 * orbit_slots;
    env.start_run(0, 1);
    while (env.commit.dones != 1) env.wait_cycles(1);
    for (int extra = -1; extra <= 2; extra++) link_error_clear(extra);
    env.stop_run();
    env.drain();
    print_summary();
    check_latency();
    counters_check();
  endtask

  // random SPY_CTRL commands and ranges with traffic, every outcome against the model
  task spy_random();
    int            orbit_slots = 400;
    longint        end_slot;
    longint        play_slot;
    longint        stop_slot;
    longint        first;
    longint        last;
    longint        done;
    int            stop_phase;
    int            length;
    int            steps;
    bit            refused;
    bit     [31:0] data;
    string         required          [$];
    int            entries;
    int            ranges            [8];
    reset_block(0);

    // refusals with nothing captured and SPY_LEN at its reset value
    env.read_check(RegSpyLen, 0, 32'hFFFF_FFFF, "SPY_LEN after reset");
    env.read_check(RegSpyCtrl, SpyStopOnError, 32'hFFFF_FFFF, "SPY_CTRL after reset");
    spy_control(SpyRead);
    spy_control(SpyPlay | SpyStopOnError);
    spy_control(SpyArm | SpyStop);
    spy_control(SpyStop);
    spy_control(0);
    spy_control(SpyStopOnError);
    spy_write(RegSpyLen, 0, "SPY_LEN of 0", refused);
    spy_write(RegSpyLen, 32'h201, "SPY_LEN above 512", refused);
    env.read_check(RegSpyLen, 0, 32'hFFFF_FFFF, "SPY_LEN after refused writes");

    timing(orbit_slots, 0, 80, env.rng.below(64), LinkEnAll);
    env.load_sine();
    decision_setup(1);
    env.write(RegIntEnable, 32'hFF);
    env.load_model(case_model(TbBuild == BuildTower ? "ens_twr_1.hex" : "ens_rand_2.hex"));
    env.lead = '{1, 0, 2, 0};
    if (TbBuild == BuildTower) env.lead[0] = 1;
    env.send_links = 4'hF;
    env.first_slot = 80;
    end_slot = 7 * orbit_slots;
    env.last_slot = end_slot + 2 * orbit_slots;
    env.start_run(0, 1);
    while (env.commit.dones != 1) env.wait_cycles(1);

    // faults from orbit 2 on, some of them stopping a capture
    for (longint slot = 2 * orbit_slots; slot < end_slot; slot++) begin
      if (env.window_open(slot) || env.rng.below(1000) >= 3) continue;
      fault_at(slot, env.rng.below(TbLinks), env.rng.chance(50) ? FaultMisalign : FaultSkipBeat);
      fault_slots.push_back(slot);
    end

    // a first capture stopped with SPY_LEN still 0, then ranges at the entry count
    spy_control(SpyArm);
    while (env.spy_ring.size() < 20) env.wait_cycles(4);
    spy_settle();
    spy_control(SpyStop);
    spy_settle();
    spy_control(SpyRead);
    spy_control(SpyPlay);
    entries = env.spy_ring.size();
    ranges  = '{entries, 32'h401, entries + 3, 1, 0, entries + 1, entries - 3, 7};
    for (int i = 0; i < 8; i += 2) begin
      env.write(RegSpyStart, ranges[i]);
      spy_write(RegSpyLen, ranges[i+1], ranges[i+1] > 1023 ? "SPY_LEN with high bits" : "SPY_LEN",
                refused);
      spy_settle();
      spy_control(SpyRead);
      while (env.spy_reading) env.wait_cycles(1);
      spy_settle();
      stop_mode = StopNone;
      spy_control(SpyPlay);
      stop_mode = StopDrawn;
      while (env.play_active) env.wait_cycles(1);
    end

    // a capture past a ring wrap, read and replayed across the wrap
    spy_control(SpyArm);
    while (env.spy_total <= SpyDepth + 20) env.wait_cycles(4);
    spy_settle();
    spy_control(SpyStop);
    spy_settle();
    env.write(RegSpyStart, SpyDepth - 5);
    env.write(RegSpyLen, 12);
    spy_control(SpyRead);
    spy_control(SpyArm);
    spy_control(SpyRead);
    spy_control(SpyPlay);
    spy_control(SpyStop);
    while (env.spy_reading) env.wait_cycles(1);
    env.write(RegSpyLen, 40);
    spy_settle();
    stop_mode = StopNone;
    spy_control(SpyPlay);
    spy_control(SpyArm);
    spy_control(SpyRead);
    spy_control(SpyPlay);
    stop_mode = StopDrawn;
    while (env.play_active) env.wait_cycles(1);
    env.write(RegSpyStart, SpyDepth - 20);
    env.write(RegSpyLen, 30);
    spy_settle();
    stop_mode = StopAtLast;
    spy_control(SpyPlay);
    env.write(RegSpyStart, 3);
    env.write(RegSpyLen, 40);
    spy_settle();
    stop_mode = StopBefore;
    spy_control(SpyPlay);
    stop_mode = StopDrawn;

    while ((env.cycle - env.base) / 4 < end_slot) begin
      int pick;
      steps++;
      spy_settle();
      pick = env.rng.below(100);
      if (pick < 10) spy_control(SpyArm | (env.rng.chance(50) ? SpyStopOnError : 0));
      else if (pick < 18) begin
        if (!env.play_active) spy_control(SpyStop | (env.spy_stop_on_error ? SpyStopOnError : 0));
      end else if (pick < 36) spy_range_write();
      else if (pick < 50) spy_control(SpyRead | (env.spy_stop_on_error ? SpyStopOnError : 0));
      else if (pick < 62) spy_control(SpyPlay | (env.spy_stop_on_error ? SpyStopOnError : 0));
      else if (pick < 68) spy_control(several_commands());
      else if (pick < 72) spy_control(env.rng.chance(50) ? SpyStopOnError : 0);
      else if (pick < 74) env.write(RegCtrl, CtrlEnable | CtrlCommit);
      else if (pick < 80) spy_state_check();
      else if (pick < 84) env.wait_cycles(400 + env.rng.below(800));
      else env.wait_cycles(env.rng.below(200));
    end

    // a playback of a fresh capture, ended by the end of the run
    spy_settle();
    while (env.spy_reading || env.play_active) begin
      env.wait_cycles(1);
      spy_settle();
    end
    spy_control(SpyArm);
    while (env.spy_ring.size() <= 40) env.wait_cycles(4);
    spy_settle();
    spy_control(SpyStop);
    spy_settle();
    env.check(env.spy_stopped && env.spy_ring.size() > 40, $sformatf(
              "%0d entries captured for the last playback", env.spy_ring.size()));
    length = 2 + env.rng.below(38);
    env.write(RegSpyStart, env.rng.below(env.spy_ring.size()));
    env.write(RegSpyLen, length);
    play_slot = (env.cycle - env.base) / 4 + 8;
    while (env.window_open(play_slot) || env.window_open(play_slot + length + 2)) play_slot++;
    first = play_slot + 2;
    last = play_last_slot(first, length);
    stop_slot = play_slot + 4 + env.rng.below(int'(last - play_slot - 2));
    stop_phase = env.rng.below(4);
    env.last_slot = stop_slot;
    command_at(RegSpyCtrl, SpyPlay, play_slot, env.rng.below(4));
    env.check(env.play_active, "last playback refused");
    command_at(RegCtrl, 0, stop_slot, stop_phase);
    expected_replays += stop_slot >= last ? length : play_slots(first, stop_slot);
    env.check(!env.play_active, "playback still runs after the end of the run");
    // the status is sampled in the setup phase, a cycle before the read completes
    env.wait_cycles(2);
    read_free(RegSpyStatus, data, done);
    env.check(done >= env.base + 4 * stop_slot + stop_phase + 4 && data[3] == 0, $sformatf(
              "SPY_STATUS 0x%08h in cycle %0d, %0d cycles after the disable",
              data,
              done,
              done - (env.base + 4 * stop_slot + stop_phase)
              ));
    env.wait_cycles(8);
    env.read_check(RegIntCause, 32'h80, 32'h80, "SPY_DONE after the end of the run");

    // with the run stopped, PLAY is refused and READ is not
    env.write(RegSpyStart, 0);
    env.write(RegSpyLen, 1);
    spy_control(SpyPlay);
    spy_control(SpyRead);
    spy_settle();
    while (env.spy_reading) env.wait_cycles(1);
    env.wait_cycles(8);
    spy_control(SpyArm);
    env.drain();

    print_summary();
    foreach (spy_outcomes[what]) $display("  %-50s %0d", what, spy_outcomes[what]);
    $display("%0d steps, %0d replayed decisions, %0d spy beats", steps, env.board.replayed,
             env.spy_beats_checked);
    env.check(env.board.replayed == expected_replays, $sformatf(
              "%0d replayed decisions, the commands give %0d", env.board.replayed, expected_replays
              ));
    env.check(env.spy_beats_checked == expected_beats, $sformatf(
              "%0d spy beats, the commands give %0d", env.spy_beats_checked, expected_beats));
    required = '{
        "several commands refused",
        "no command accepted",
        "ARM accepted",
        "ARM while busy refused",
        "STOP of a capture accepted",
        "STOP while idle accepted",
        "STOP in a readout accepted",
        "STOP in a playback",
        "STOP as the last entry is read",
        "READ while not stopped refused",
        "READ while busy refused",
        "READ with SPY_LEN 0 refused",
        "READ with SPY_START past the entries refused",
        "READ with SPY_LEN above the entries refused",
        "READ wrapping a partly filled ring accepted",
        "READ wrapping a full ring accepted",
        "PLAY while not stopped refused",
        "PLAY while busy refused",
        "PLAY with SPY_LEN 0 refused",
        "PLAY with SPY_START past the entries refused",
        "PLAY with SPY_LEN above the entries refused",
        "PLAY with the run stopped refused",
        "PLAY wrapping a partly filled ring accepted",
        "PLAY wrapping a full ring accepted",
        "SPY_LEN of 0 refused",
        "SPY_LEN above 512 refused",
        "SPY_LEN with high bits accepted"
    };
    foreach (required[i])
      env.check(spy_outcomes.exists(required[i]), $sformatf("no case of %s", required[i]));
    check_latency();
    counters_check();
  endtask
endclass
