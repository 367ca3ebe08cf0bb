module tb_dec;
  import nb_pkg::*;
  import nb_model_pkg::*;

  localparam int unsigned Latency = LatDec;
  localparam int unsigned PrescaleMax = (1 << PrescaleWidth) - 1;
  localparam int unsigned NumCutRows = NumAlgos / CutsPerRow;
  // The unit is built for the object build by default. An event is read in the cycle after the
  // record write of its beat 3, and its scores arrive LatDec cycles before its decision.
  localparam int unsigned ReadToScores = LatencyObj - LatDec - (LatLnk - 1);
  localparam int unsigned ResyncDelayMin = 17;

  // register addresses
  localparam int AddrCtrl = 'h008;
  localparam int AddrDefaultWord = 'h02C;
  localparam int AddrDefaultAccept = 'h030;
  localparam int AddrMask = 'h034;
  localparam int AddrVeto = 'h038;
  localparam int AddrModelAddr = 'h060;
  localparam int AddrModelData = 'h064;
  localparam int AddrPrescale = 'h100;
  localparam int AddrMonRaw = 'h900;
  localparam int AddrMonPass = 'h980;

  // dut
  logic                                              clk;
  logic                                              rst_n;
  logic                                              score_valid;
  score_vec_t                                        score;
  tag_t                                              score_tag;
  model_wr_t                                         model_wr;
  logic       [     NumAlgos-1:0][PrescaleWidth-1:0] prescale;
  logic       [     NumAlgos-1:0]                    prescale_clear;
  logic                                              counter_clear;
  algo_vec_t                                         mask;
  algo_vec_t                                         veto;
  algo_vec_t                                         default_word;
  logic                                              default_accept;
  logic       [OutDelayWidth-1:0]                    out_delay;
  decision_t                                         early;
  algo_vec_t                                         due;
  algo_vec_t                                         raw;
  algo_vec_t                                         pass;
  logic                                              playback_due_valid;
  algo_vec_t                                         playback_due;
  decision_t                                         dec;

  nb_dec u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .score_valid_i       (score_valid),
      .score_i             (score),
      .score_tag_i         (score_tag),
      .model_wr_i          (model_wr),
      .prescale_i          (prescale),
      .prescale_clear_i    (prescale_clear),
      .counter_clear_i     (counter_clear),
      .mask_i              (mask),
      .veto_i              (veto),
      .default_word_i      (default_word),
      .default_accept_i    (default_accept),
      .out_delay_i         (out_delay),
      .playback_due_valid_i(playback_due_valid),
      .playback_due_i      (playback_due),
      .early_o             (early),
      .due_o               (due),
      .raw_o               (raw),
      .pass_o              (pass),
      .dec_o               (dec)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  typedef struct {
    longint    due_cycle;
    decision_t record;
    algo_vec_t due;
    bit        with_vectors;
    algo_vec_t raw;
    algo_vec_t pass;
    string     name;
  } expect_t;

  typedef logic [NumAlgos-1:0][PrescaleWidth-1:0] counts_t;

  // one cycle of a planned window, driven at its negative edge
  typedef struct {
    bit          event_valid;
    score_vec_t  value;
    tag_t        tag;
    string       name;
    int          write_algo;
    int unsigned write_value;
  } cycle_plan_t;

  longint   cycle;
  longint   max_cycles;
  int       checks;
  int       events;
  int       passes;
  int       vetoed;
  expect_t  early_queue   [       $];
  expect_t  dec_queue     [       $];
  expect_t  dec_sent      [       $];
  expect_t  dec_stale     [       $];
  longint   stale_until;
  int       stale_seen;
  cut_def_t cuts          [NumBanks] [NumAlgos];
  int       model_bank;
  bank_t    traffic_bank;
  int       bank_differs;
  bit       compare_banks;
  longint   first_pass    [NumAlgos];
  string    test_name;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string message);
    $display("%0t cycle %0d: %s", $time, cycle, message);
    $display("TEST FAILED");
    $fatal(1, "tb_dec: mismatch");
  endfunction

  // checker: every cycle, both outputs against their queues
  function automatic void check_port(string port, decision_t seen, algo_vec_t seen_due,
                                     algo_vec_t seen_raw, algo_vec_t seen_pass,
                                     ref expect_t queue[$], input bit with_due);
    if (queue.size() > 0 && queue[0].due_cycle < cycle) begin
      fail($sformatf("%s: %s expected at cycle %0d missing", port, queue[0].name, queue[0].due_cycle
           ));
    end
    if (seen.valid === 1'b1) begin
      expect_t entry;
      if (queue.size() == 0 || queue[0].due_cycle != cycle) begin
        fail($sformatf("%s: unexpected decision, crossing %0d", port, seen.crossing));
      end
      entry = queue.pop_front();
      if (seen !== entry.record) begin
        fail($sformatf(
             "%s: %s expected word %h accept %0d error %0d playback %0d crossing %0d epoch %0d scores %h, seen word %h accept %0d error %0d playback %0d crossing %0d epoch %0d scores %h",
             port,
             entry.name,
             entry.record.word,
             entry.record.accept,
             entry.record.error,
             entry.record.playback,
             entry.record.crossing,
             entry.record.epoch,
             entry.record.score,
             seen.word,
             seen.accept,
             seen.error,
             seen.playback,
             seen.crossing,
             seen.epoch,
             seen.score
             ));
      end
      if (with_due && (seen_due !== entry.due)) begin
        fail($sformatf("%s: %s due expected %h, seen %h", port, entry.name, entry.due, seen_due));
      end
      if (with_due && entry.with_vectors && (seen_raw !== entry.raw)) begin
        fail($sformatf("%s: %s raw expected %h, seen %h", port, entry.name, entry.raw, seen_raw));
      end
      if (with_due && entry.with_vectors && (seen_pass !== entry.pass)) begin
        fail($sformatf("%s: %s pass expected %h, seen %h", port, entry.name, entry.pass, seen_pass
             ));
      end
      checks++;
    end else if (seen.valid !== 1'b0) begin
      fail($sformatf("%s: valid is %b", port, seen.valid));
    end
  endfunction

  // A record that was in the delay line when OUT_DELAY changed may leave late, again or not at
  // all. It is taken as such only in a cycle in which no record is due.
  function automatic bit stale_record(decision_t seen);
    if (seen.valid !== 1'b1 || cycle > stale_until) return 1'b0;
    if (dec_queue.size() > 0 && dec_queue[0].due_cycle == cycle) return 1'b0;
    foreach (dec_stale[i]) begin
      if (seen === dec_stale[i].record) return 1'b1;
    end
    return 1'b0;
  endfunction

  always @(negedge clk) begin
    if (rst_n) begin
      check_port("early_o", early, due, raw, pass, early_queue, 1'b1);
      if (stale_record(dec)) begin
        stale_seen++;
      end else begin
        check_port("dec_o", dec, '0, '0, '0, dec_queue, 1'b0);
      end
    end
    if (cycle > max_cycles) begin
      $display("watchdog: %0d cycles", max_cycles);
      $display("TEST FAILED");
      $fatal(1, "tb_dec: watchdog");
    end
  end

  // clears that meet an event in its cut stage, by kind of event
  int clear_meets[3];

  always @(posedge clk) begin
    if (rst_n && u_dut.cut_valid_q) begin
      for (int a = 0; a < NumAlgos; a++) begin
        if (prescale_clear[a]) begin
          if (u_dut.cut_errored_q) clear_meets[1]++;
          else if (u_dut.cut_playback_q) clear_meets[2]++;
          else if (u_dut.raw_q[a]) clear_meets[0]++;
        end
      end
    end
  end

  // Stimulus and test sequences are class methods, because Verilator inlines module tasks
  // into their callers and the bench would compile as one very large C++ function. Class
  // methods stay separate functions, which compile in parallel.
  class dec_tests;

    task automatic idle(int cycles);
      score_valid = 1'b0;
      score = 'x;
      repeat (cycles) @(negedge clk);
    endtask

    // no event left in the two stages
    task automatic quiesce();
      idle(Latency + 1);
    endtask

    // registers, driven on the port and mirrored in the model
    task automatic write_prescale(int algo, int unsigned value);
      prescale[algo] = PrescaleWidth'(value);
      prescale_clear[algo] = 1'b1;
      nbm_reg_write(AddrPrescale + 4 * algo, int'(value));
      @(negedge clk);
      prescale_clear = '0;
    endtask

    // A 0-to-1 write of ENABLE. Its strobe comes in the cycle after its access cycle, the old
    // run was read up to the access cycle of the disabling write two or more cycles earlier, and
    // the new run reads nothing until RESYNC_DELAY cycles after the access cycle. The last events
    // of the old run, the last one as late as these rules allow, reach the unit around the
    // strobe, and the model clears its counters after them. The task returns in the first cycle
    // in which an event of the new run can arrive.
    task automatic clear_counters(int tail = 0);
      longint strobe_cycle;
      longint last_old;
      longint first_new;
      longint next_event;
      longint tail_cycles;
      tail_cycles  = (tail > 0) ? longint'(SlotCycles) * (tail - 1) : 0;
      strobe_cycle = cycle;
      if (tail_cycles > longint'(ReadToScores) - 3) begin
        strobe_cycle = cycle + tail_cycles - (longint'(ReadToScores) - 3);
      end
      last_old   = strobe_cycle - 3 + ReadToScores;
      first_new  = strobe_cycle - 1 + ResyncDelayMin + ReadToScores;
      next_event = last_old - tail_cycles;
      while (cycle < first_new) begin
        counter_clear = (cycle == strobe_cycle);
        if ((tail > 0) && (cycle == next_event)) begin
          send_event(random_scores(), random_tag(
                     $urandom_range(0, 7) == 0, $urandom_range(0, 7) == 0, traffic_bank), $sformatf(
                     "old run event %0d", events));
          next_event += SlotCycles;
          tail--;
        end else begin
          idle(1);
        end
      end
      counter_clear = 1'b0;
      nbm_reg_write(AddrCtrl, 0);
      nbm_reg_write(AddrCtrl, 1);
    endtask

    task automatic write_masks(algo_vec_t mask_value, algo_vec_t veto_value,
                               algo_vec_t default_value, bit accept_value);
      mask = mask_value;
      veto = veto_value;
      default_word = default_value;
      default_accept = accept_value;
      nbm_reg_write(AddrMask, int'(mask_value));
      nbm_reg_write(AddrVeto, int'(veto_value));
      nbm_reg_write(AddrDefaultWord, int'(default_value));
      nbm_reg_write(AddrDefaultAccept, int'({31'(0), accept_value}));
      @(negedge clk);
    endtask

    function automatic row_data_t cut_row(bank_t bank, int r);
      row_data_t row;
      for (int s = 0; s < CutsPerRow; s++) begin
        row[CutSlotWidth*s+:CutSlotWidth] = cuts[bank][CutsPerRow*r+s];
      end
      return row;
    endfunction

    // The reference model holds one model, so it is given the cut rows of the bank an event
    // reads before that event is decided. Its prescale counters stay as they are.
    task automatic mirror_bank(bank_t bank);
      if (model_bank == int'(bank)) return;
      for (int r = 0; r < NumCutRows; r++) begin
        nbm_shadow_row_write(RowCutBase + r, cut_row(bank, r));
      end
      nbm_commit();
      model_bank = int'(bank);
    endtask

    // cut rows of one bank on the model bus
    task automatic load_cuts(bank_t bank);
      for (int r = 0; r < NumCutRows; r++) begin
        row_data_t row;
        row = cut_row(bank, r);
        model_wr = '{valid: 1'b1, bank: bank, row: row_addr_t'(RowCutBase + r), data: row};
        @(negedge clk);
        // rows outside the cut rows and an idle bus change nothing
        model_wr = '{valid: 1'b1, bank: bank, row: row_addr_t'(RowBias), data: ~row};
        @(negedge clk);
        model_wr = '{valid: 1'b0, bank: ~bank, row: row_addr_t'(RowCutBase + r), data: ~row};
        @(negedge clk);
      end
      model_wr = '{valid: 1'b1, bank: bank, row: row_addr_t'(RowLast + 1), data: '1};
      @(negedge clk);
      model_wr = '0;
      if (model_bank == int'(bank)) model_bank = -1;
    endtask

    // both banks, with other cuts in each
    task automatic load_banks(int always_true_percent);
      for (int b = 0; b < NumBanks; b++) begin
        foreach (cuts[b][a]) cuts[b][a] = random_cut(always_true_percent);
        load_cuts(bank_t'(b));
      end
    endtask

    // raw results of one bank, only to show that the banks decide differently
    function automatic algo_vec_t raw_of(bank_t bank, score_vec_t value);
      algo_vec_t raw_bits;
      for (int a = 0; a < NumAlgos; a++) begin
        cut_def_t cut;
        cut = cuts[bank][a];
        raw_bits[a] = ($signed(value[cut.class_a]) >= $signed(cut.cut_a)) &&
            (!cut.use_b || ($signed(value[cut.class_b]) >= $signed(cut.cut_b)));
      end
      return raw_bits;
    endfunction

    function automatic cut_def_t random_cut(int always_true_percent);
      cut_def_t cut;
      cut = cut_def_t'({$urandom(), $urandom()});
      if ($urandom_range(0, 99) < always_true_percent) begin
        cut.cut_a = score_t'(ScoreMin);
        cut.use_b = 1'b0;
      end else if ($urandom_range(0, 3) == 0) begin
        cut.cut_a = score_t'(ScoreMin);
        cut.use_b = 1'b1;
        cut.cut_b = score_t'(ScoreMin);
      end else if ($urandom_range(0, 1) == 0) begin
        cut.cut_a = score_t'($signed(11'($urandom())));
        cut.cut_b = score_t'($signed(11'($urandom())));
      end
      return cut;
    endfunction

    // scores at, above and below the cuts, and at the ends of the range
    function automatic score_vec_t random_scores();
      score_vec_t value;
      for (int c = 0; c < NumClasses; c++) begin
        cut_def_t cut;
        cut = cuts[$urandom_range(0, NumBanks-1)][$urandom_range(0, NumAlgos-1)];
        case ($urandom_range(
            0, 7
        ))
          0: value[c] = cut.cut_a;
          1: value[c] = cut.cut_a - 1;
          2: value[c] = cut.cut_b;
          3: value[c] = cut.cut_b + 1;
          4: value[c] = score_t'(ScoreMax);
          5: value[c] = score_t'(ScoreMin);
          6: value[c] = score_t'($signed(11'($urandom())));
          default: value[c] = score_t'($urandom());
        endcase
      end
      return value;
    endfunction

    // the bank is bit 0 of the epoch
    function automatic tag_t random_tag(bit errored, bit playback, bank_t bank);
      tag_t tag;
      tag = tag_t'({$urandom(), $urandom()});
      tag.valid = 1'b1;
      tag.playback = playback;
      tag.bank = bank;
      tag.epoch[0] = bank;
      if (!errored) begin
        tag.cause = '0;
      end else if (tag.cause == '0) begin
        tag.cause[$urandom_range(0, $bits(err_cause_t)-1)] = 1'b1;
      end
      return tag;
    endfunction

    // One event presented to the model, with its scores due at the unit in score_cycle. With
    // vectors, the raw and pass vectors of an unerrored event are expected as well.
    task automatic predict_event(score_vec_t value, tag_t tag, string name, longint score_cycle,
                                 int distance, bit vectors, output algo_vec_t stored_due);
      expect_t        entry;
      bit      [31:0] word;
      bit             accept;
      bit      [31:0] due_vector;
      bit      [31:0] live_due;
      bit             errored;
      errored  = (tag.cause != '0);
      live_due = '0;
      if (tag.playback) begin
        // a replayed event brings the due vector that was captured with it
        live_due = $urandom();
      end
      mirror_bank(tag.bank);
      if (vectors && !errored && !tag.playback) nbm_mon_window_end();
      nbm_decide(value, int'(errored), int'(tag.playback), live_due, word, accept, due_vector);
      if (compare_banks && (raw_of(1'b0, value) != raw_of(1'b1, value))) bank_differs++;
      entry.record = '{
          valid: 1'b1,
          word: word,
          accept: accept,
          error: errored,
          playback: tag.playback,
          crossing: tag.crossing,
          epoch: tag.epoch,
          score: value
      };
      entry.due = due_vector;
      entry.with_vectors = vectors && !errored;
      entry.raw = '0;
      entry.pass = '0;
      if (entry.with_vectors) begin
        if (tag.playback) begin
          // the model counts no replayed event, so its raw results come from the cuts here
          entry.raw  = raw_of(tag.bank, value);
          entry.pass = entry.raw & due_vector;
        end else begin
          // a live event alone in a monitor window gives its raw and pass bits
          nbm_mon_window_end();
          for (int a = 0; a < NumAlgos; a++) begin
            entry.raw[a]  = (nbm_mon_read(AddrMonRaw + 4 * a) != 0);
            entry.pass[a] = (nbm_mon_read(AddrMonPass + 4 * a) != 0);
          end
          if (entry.raw != raw_of(tag.bank, value)) begin
            fail($sformatf(
                 "%s: model raw %h, cuts give %h", name, entry.raw, raw_of(tag.bank, value)));
          end
        end
      end
      entry.name = name;
      entry.due_cycle = score_cycle + Latency;
      early_queue.push_back(entry);
      entry.due_cycle = score_cycle + Latency + ((distance < 0) ? int'(out_delay) : distance);
      dec_queue.push_back(entry);
      // records of the last two line lengths, by the cycle in which they were sent
      entry.due_cycle = score_cycle;
      dec_sent.push_back(entry);
      while (dec_sent[0].due_cycle + 2 * OutDelayDepth < cycle) dec_sent.delete(0);
      for (int a = 0; a < NumAlgos; a++) begin
        if (word[a] && !errored && (first_pass[a] < 0)) first_pass[a] = events;
      end
      if (!errored && (word != '0)) passes++;
      if (!errored && (word != '0) && !accept) vetoed++;
      events++;
      stored_due = live_due;
    endtask

    task automatic drive_event(score_vec_t value, tag_t tag, algo_vec_t stored_due);
      score_valid = 1'b1;
      score = value;
      score_tag = tag;
      playback_due_valid = tag.playback;
      playback_due = stored_due;
    endtask

    // one event into the dut, expected values from the model
    task automatic send_event(score_vec_t value, tag_t tag, string name, int distance = -1);
      algo_vec_t stored_due;
      predict_event(value, tag, name, cycle, distance, 1'b0, stored_due);
      drive_event(value, tag, stored_due);
      @(negedge clk);
      playback_due_valid = 1'b0;
    endtask

    // counters of the dut against the model's, read when no event is in flight
    task automatic compare_counters();
      for (int a = 0; a < NumAlgos; a++) begin
        if (int'(u_dut.count_q[a]) != nbm_prescale_counter(a)) begin
          fail($sformatf(
               "algorithm %0d counter %0d, model %0d", a, u_dut.count_q[a], nbm_prescale_counter(a)
               ));
        end
        checks++;
      end
    endtask

    // a run of events at the slot rate with random gaps, the bank changing now and then
    task automatic traffic(int count, int errored_percent, int playback_percent, int gap_max);
      for (int n = 0; n < count; n++) begin
        bit errored;
        bit playback;
        errored  = ($urandom_range(0, 99) < errored_percent);
        playback = ($urandom_range(0, 99) < playback_percent);
        if ($urandom_range(0, 7) == 0) traffic_bank = ~traffic_bank;
        send_event(random_scores(), random_tag(errored, playback, traffic_bank), $sformatf(
                   "event %0d", events));
        idle(SlotCycles - 1 + $urandom_range(0, gap_max));
      end
      quiesce();
      compare_counters();
    endtask

    task automatic random_masks();
      algo_vec_t values[3];
      foreach (values[i]) begin
        case ($urandom_range(
            0, 5
        ))
          0: values[i] = '0;
          1: values[i] = '1;
          2: values[i] = algo_vec_t'(1) << $urandom_range(0, NumAlgos - 1);
          default: values[i] = $urandom();
        endcase
      end
      write_masks(values[0], values[1], values[2], 1'($urandom()));
    endtask

    task automatic setup(int always_true_percent);
      load_banks(always_true_percent);
      for (int a = 0; a < NumAlgos; a++) begin
        write_prescale(a, 1);
      end
      write_masks('0, '0, '0, 1'b0);
      clear_counters();
    endtask

    // prescale values at the edges, counters driven to their pass points
    task automatic run_prescale_edges();
      int unsigned values[] = '{0, 1, 2, 3, PrescaleMax, PrescaleMax - 1, 5, 16, 1000, 2};
      setup(70);
      for (int a = 0; a < NumAlgos; a++) begin
        write_prescale(a, values[a%values.size()]);
      end
      traffic(600, 0, 0, 0);
      // mask a few and repeat
      write_masks(32'h0000_00F0, 32'h0000_0000, 32'hFFFF_0000, 1'b1);
      traffic(200, 5, 0, 2);
    endtask

    // 2^24-1 reaches its pass point after 2^24-2 raw accepts; events here come every cycle
    task automatic run_prescale_max();
      setup(0);
      for (int a = 0; a < NumAlgos; a++) begin
        cuts[0][a].cut_a = score_t'(ScoreMin);
        cuts[0][a].use_b = 1'b0;
      end
      load_cuts(1'b0);
      write_prescale(0, PrescaleMax);
      write_prescale(1, PrescaleMax - 1);
      write_prescale(2, 0);
      for (int a = 3; a < NumAlgos; a++) begin
        write_prescale(a, a);
      end
      max_cycles = 64'd40_000_000;
      foreach (first_pass[a]) first_pass[a] = -1;
      events = 0;
      for (int n = 0; n < PrescaleMax + 3; n++) begin
        send_event(random_scores(), random_tag(0, 0, 1'b0), "long run");
        if (n % (1 << 22) == 0) $display("%0d events", n);
      end
      quiesce();
      compare_counters();
      // the n-th raw accept is the first to pass, counting events from 0
      if (first_pass[0] != PrescaleMax - 1 || first_pass[1] != PrescaleMax - 2
          || first_pass[2] != -1 || first_pass[5] != 4) begin
        fail($sformatf(
             "first passes at events %0d, %0d, %0d and %0d",
             first_pass[0],
             first_pass[1],
             first_pass[2],
             first_pass[5]
             ));
      end
    endtask

    // prescale writes and enable clear the counters
    task automatic run_prescale_write();
      setup(70);
      for (int round = 0; round < 30; round++) begin
        for (int a = 0; a < NumAlgos; a++) begin
          if ($urandom_range(0, 3) == 0) begin
            write_prescale(a, $urandom_range(0, 6));
          end
        end
        // the same value written again still clears
        if (round % 3 == 0) write_prescale(7, prescale[7]);
        if (round % 5 == 4) clear_counters($urandom_range(1, 6));
        compare_counters();
        traffic(40, 5, 5, 1);
      end
    endtask

    task automatic run_mask_veto();
      setup(50);
      for (int a = 0; a < NumAlgos; a++) write_prescale(a, $urandom_range(1, 3));
      for (int round = 0; round < 40; round++) begin
        random_masks();
        traffic(40, 0, 0, 1);
      end
      write_masks('1, '1, '0, 1'b0);
      traffic(20, 0, 0, 0);
      write_masks('0, '1, '0, 1'b0);
      traffic(20, 0, 0, 0);
      write_masks(32'h0F0F_0F0F, 32'h00FF_00FF, '0, 1'b0);
      traffic(40, 0, 0, 0);
    endtask

    task automatic run_errored();
      setup(60);
      for (int a = 0; a < NumAlgos; a++) write_prescale(a, $urandom_range(1, 4));
      for (int round = 0; round < 20; round++) begin
        random_masks();
        traffic(50, 35, 0, 1);
      end
    endtask

    task automatic run_playback();
      setup(60);
      for (int a = 0; a < NumAlgos; a++) write_prescale(a, $urandom_range(1, 4));
      for (int round = 0; round < 20; round++) begin
        random_masks();
        traffic(50, 10, 35, 1);
      end
    endtask

    task automatic run_delay(int distance);
      out_delay = OutDelayWidth'(distance);
      @(negedge clk);
      setup(50);
      for (int a = 0; a < NumAlgos; a++) write_prescale(a, $urandom_range(0, 5));
      for (int round = 0; round < 10; round++) begin
        random_masks();
        traffic(60, 10, 10, 3);
      end
      idle(OutDelayDepth + 4);
    endtask

    // Reset for a few cycles, dropping the decisions due from the reset edge on. Counters
    // restart from zero and the cut banks keep their rows.
    task automatic apply_reset();
      longint reset_cycle;
      rst_n = 1'b0;
      reset_cycle = cycle;
      early_queue = early_queue.find(entry) with (entry.due_cycle < reset_cycle);
      dec_queue = dec_queue.find(entry) with (entry.due_cycle < reset_cycle);
      idle(3);
      if (early.valid !== 1'b0 || dec.valid !== 1'b0) fail("decision during reset");
      rst_n = 1'b1;
      nbm_init(0, 128);
      model_bank = -1;
      for (int a = 0; a < NumAlgos; a++) nbm_reg_write(AddrPrescale + 4 * a, int'(prescale[a]));
      nbm_reg_write(AddrMask, int'(mask));
      nbm_reg_write(AddrVeto, int'(veto));
      nbm_reg_write(AddrDefaultWord, int'(default_word));
      nbm_reg_write(AddrDefaultAccept, int'({31'(0), default_accept}));
    endtask

    // reset in mid-traffic with records in the delay line, an event right after it
    task automatic run_reset();
      out_delay = 6'd63;
      @(negedge clk);
      setup(50);
      for (int round = 0; round < 4; round++) begin
        for (int a = 0; a < NumAlgos; a++) write_prescale(a, $urandom_range(1, 5));
        random_masks();
        for (int n = 0; n < 30 + round; n++) begin
          send_event(random_scores(), random_tag(0, 0, bank_t'(n % 3 == 0)), $sformatf(
                     "event %0d", events));
          idle(SlotCycles - 1);
        end
        apply_reset();
        send_event(random_scores(), random_tag(0, 0, bank_t'(round % 2)), "first after reset");
        idle(SlotCycles - 1);
        traffic(20, 10, 10, 1);
        idle(OutDelayDepth + 4);
        if (round == 1) begin
          out_delay = 6'd1;
          @(negedge clk);
        end
      end
    endtask

    // events of both banks back to back, every cycle and at the slot rate
    task automatic run_banks();
      compare_banks = 1'b1;
      setup(30);
      for (int a = 0; a < NumAlgos; a++) write_prescale(a, $urandom_range(1, 4));
      for (int round = 0; round < 10; round++) begin
        random_masks();
        for (int n = 0; n < 64; n++) begin
          bank_t bank;
          bank = (round % 2 == 0) ? bank_t'(n % 2) : bank_t'($urandom());
          send_event(random_scores(), random_tag(
                     $urandom_range(0, 9) == 0, $urandom_range(0, 9) == 0, bank), $sformatf(
                     "event %0d", events));
          if ($urandom_range(0, 7) == 0) idle($urandom_range(1, SlotCycles));
        end
        traffic(30, 5, 5, 1);
        if (round % 3 == 2) load_banks(30);
      end
      if (bank_differs == 0) fail("the banks never decided differently");
      $display("%0d events decided differently by the two banks", bank_differs);
    endtask

    // The bus rewrites the cut rows of the inactive bank while events of the active bank run
    // back to back. Their decisions must keep the active cuts. Then the banks swap.
    task automatic run_bank_write();
      bank_t active;
      compare_banks = 1'b1;
      setup(30);
      for (int a = 0; a < NumAlgos; a++) write_prescale(a, $urandom_range(1, 3));
      random_masks();
      active = 1'b0;
      for (int round = 0; round < 16; round++) begin
        fork
          begin
            for (int n = 0; n < 60; n++) begin
              send_event(random_scores(), random_tag($urandom_range(0, 9) == 0, 1'b0, active),
                         $sformatf("round %0d bank %0d event %0d", round, active, n));
              if ($urandom_range(0, 3) == 0) idle($urandom_range(1, SlotCycles));
            end
          end
          begin
            // the last event of this bank leaves first
            repeat ($urandom_range(Latency, Latency + 4)) @(negedge clk);
            for (int w = 0; w < 24; w++) begin
              int r;
              r = $urandom_range(0, NumCutRows - 1);
              for (int s = 0; s < CutsPerRow; s++) begin
                cuts[~active][CutsPerRow*r+s] = random_cut(30);
              end
              if (model_bank == int'(~active)) model_bank = -1;
              model_wr = '{
                  valid: 1'b1,
                  bank: ~active,
                  row: row_addr_t'(RowCutBase + r),
                  data: cut_row(~active, r)
              };
              @(negedge clk);
              model_wr = '0;
              repeat ($urandom_range(0, 2)) @(negedge clk);
            end
          end
        join
        active = ~active;
      end
      if (bank_differs == 0) fail("the banks never decided differently");
      $display("%0d events decided differently by the two banks", bank_differs);
    endtask

    // Every OUT_DELAY with decisions back to back, a reset while records are in the line and
    // decisions from the first cycle after it. Prescales of 0 and 1 keep the counters simple
    // across the reset.
    task automatic run_delay_sweep();
      setup(40);
      for (int distance = 0; distance < OutDelayDepth; distance++) begin
        out_delay = OutDelayWidth'(distance);
        @(negedge clk);
        for (int a = 0; a < NumAlgos; a++) write_prescale(a, $urandom_range(0, 1));
        random_masks();
        for (int n = 0; n < 80; n++) begin
          send_event(random_scores(), random_tag(
                     $urandom_range(0, 7) == 0, $urandom_range(0, 7) == 0, bank_t'($urandom())),
                     $sformatf("delay %0d event %0d", distance, n));
          if ($urandom_range(0, 15) == 0) idle($urandom_range(1, 3));
        end
        idle($urandom_range(0, distance + 2));
        apply_reset();
        for (int n = 0; n < 70; n++) begin
          send_event(random_scores(), random_tag(
                     $urandom_range(0, 7) == 0, $urandom_range(0, 7) == 0, bank_t'($urandom())),
                     $sformatf("delay %0d event %0d after reset", distance, n));
        end
        idle(OutDelayDepth + 4);
      end
    endtask

    // A new OUT_DELAY in the cycle in which a record enters the line, 64 cycles after the last
    // record at the old one, so none is left in the line. Every record from the change on takes
    // the new distance, and none of the old ones leaves again.
    task automatic run_delay_change();
      int distances[] = '{3, 2, 63, 0, 63, 1, 3, 62, 2, 0, 4, 63, 3, 1, 62, 0, 2, 63};
      setup(40);
      for (int a = 0; a < NumAlgos; a++) write_prescale(a, $urandom_range(1, 2));
      for (int step = 0; step < distances.size() + 12; step++) begin
        int distance;
        distance = (step < distances.size()) ? distances[step] :
            $urandom_range(0, OutDelayDepth - 1);
        write_masks($urandom() & $urandom(), $urandom() & $urandom() & $urandom(), $urandom(),
                    1'($urandom()));
        for (int n = 0; n < 70; n++) begin
          send_event(random_scores(), random_tag(
                     $urandom_range(0, 7) == 0, $urandom_range(0, 7) == 0, bank_t'($urandom())),
                     $sformatf("delay %0d event %0d", out_delay, n));
        end
        // the last record entered the line in this cycle, the next one enters 64 cycles later
        idle(OutDelayDepth - 1);
        send_event(random_scores(), random_tag(0, 0, bank_t'($urandom())), $sformatf(
                   "first at delay %0d", distance), distance);
        out_delay = OutDelayWidth'(distance);
        for (int n = 0; n < 5; n++) begin
          send_event(random_scores(), random_tag(0, $urandom_range(0, 3) == 0, bank_t'($urandom())),
                     $sformatf("delay %0d event %0d after the change", distance, n));
        end
        idle(1);
      end
      idle(OutDelayDepth + 4);
    endtask

    // A new OUT_DELAY while records are in the line. The records that entered the line in the
    // last line length before the change may leave again at any cycle or not at all, and every
    // record that enters the line from the change on must leave at the new distance.
    task automatic run_delay_in_flight();
      int distances[] = '{0, 63, 2, 3, 1, 62, 0, 3, 2, 63, 4, 1};
      int changes;
      setup(40);
      for (int a = 0; a < NumAlgos; a++) write_prescale(a, $urandom_range(1, 2));
      changes = 0;
      for (int step = 0; step < distances.size() + 40; step++) begin
        int distance;
        distance = (step < distances.size()) ? distances[step] :
            $urandom_range(0, OutDelayDepth - 1);
        if (cycle > stale_until) dec_stale.delete();
        for (int n = $urandom_range(1, 24); n > 0; n--) begin
          send_event(random_scores(), random_tag(
                     $urandom_range(0, 7) == 0, $urandom_range(0, 7) == 0, bank_t'($urandom())),
                     $sformatf("delay %0d event %0d", out_delay, n));
          if ($urandom_range(0, 3) == 0) idle($urandom_range(1, 3));
        end
        // the last record enters the line in this cycle, before the change
        idle(1);
        if (dec_queue.size() != 0) changes++;
        foreach (dec_sent[i]) dec_stale.push_back(dec_sent[i]);
        dec_queue.delete();
        stale_until = cycle + OutDelayDepth + Latency + 2;
        out_delay   = OutDelayWidth'(distance);
        for (int n = $urandom_range(0, 30); n > 0; n--) begin
          send_event(random_scores(), random_tag(
                     $urandom_range(0, 7) == 0, $urandom_range(0, 7) == 0, bank_t'($urandom())),
                     $sformatf("delay %0d event %0d after the change", distance, n));
          if ($urandom_range(0, 3) == 0) idle($urandom_range(1, 3));
        end
      end
      idle(OutDelayDepth + 4);
      if (changes == 0) fail("no change with records in the line");
      $display("%0d changes with records in the line, %0d stale records left the line", changes,
               stale_seen);
    endtask

    // Mask, veto and the default decision change in every cycle while events come back to back.
    // Each event is decided with the values at the ports in its compare stage, the cycle after
    // its scores.
    task automatic run_register_change();
      algo_vec_t mask_next;
      algo_vec_t veto_next;
      algo_vec_t default_next;
      bit        accept_next;
      setup(50);
      for (int a = 0; a < NumAlgos; a++) write_prescale(a, $urandom_range(1, 3));
      for (int n = 0; n < 3000; n++) begin
        mask_next = ($urandom_range(0, 3) == 0) ? '0 : $urandom();
        veto_next = ($urandom_range(0, 3) == 0) ? '0 : ($urandom() & $urandom());
        default_next = $urandom();
        accept_next = 1'($urandom());
        nbm_reg_write(AddrMask, int'(mask_next));
        nbm_reg_write(AddrVeto, int'(veto_next));
        nbm_reg_write(AddrDefaultWord, int'(default_next));
        nbm_reg_write(AddrDefaultAccept, int'({31'(0), accept_next}));
        if ($urandom_range(0, 7) == 0) begin
          idle(1);
        end else begin
          send_event(random_scores(), random_tag(
                     $urandom_range(0, 5) == 0, $urandom_range(0, 7) == 0, bank_t'($urandom())),
                     $sformatf("event %0d", events));
        end
        mask = mask_next;
        veto = veto_next;
        default_word = default_next;
        default_accept = accept_next;
      end
      idle(Latency + 1);
      compare_counters();
    endtask

    task automatic run_random();
      out_delay = OutDelayWidth'($urandom_range(0, OutDelayDepth - 1));
      @(negedge clk);
      setup(40);
      for (int round = 0; round < 30; round++) begin
        for (int a = 0; a < NumAlgos; a++) begin
          if ($urandom_range(0, 3) == 0) write_prescale(a, $urandom_range(0, 8));
        end
        if ($urandom_range(0, 3) == 0) begin
          bank_t bank;
          bank = bank_t'($urandom());
          foreach (cuts[bank][a]) cuts[bank][a] = random_cut(30);
          load_cuts(bank);
        end
        random_masks();
        traffic(50, 15, 15, 3);
      end
      idle(OutDelayDepth + 4);
    endtask

    function automatic counts_t model_counts();
      counts_t counts;
      for (int a = 0; a < NumAlgos; a++) counts[a] = PrescaleWidth'(nbm_prescale_counter(a));
      return counts;
    endfunction

    function automatic void check_counts(counts_t expected, string where);
      for (int a = 0; a < NumAlgos; a++) begin
        if (u_dut.count_q[a] !== expected[a]) begin
          fail($sformatf(
               "%s: algorithm %0d counter %0d, model %0d", where, a, u_dut.count_q[a], expected[a]
               ));
        end
      end
      checks++;
    endfunction

    // The plan is driven from this cycle on, one entry per cycle. The model takes its writes and
    // events in the order of the unit, in which a write goes before the event whose cut stage
    // meets its clear, one cycle after that event's scores. The counters are checked in every
    // cycle against the model's after the writes and events that the unit has taken by then.
    task automatic run_window(cycle_plan_t plan[$]);
      longint    start;
      algo_vec_t stored_due[$];
      counts_t   expected  [$];
      algo_vec_t due_in;
      start = cycle;
      expected.push_back(model_counts());
      for (int k = 0; k <= plan.size(); k++) begin
        if (k < plan.size() && plan[k].write_algo >= 0) begin
          nbm_reg_write(AddrPrescale + 4 * plan[k].write_algo, int'(plan[k].write_value));
        end
        if (k > 0) begin
          due_in = '0;
          if (plan[k-1].event_valid) begin
            predict_event(plan[k-1].value, plan[k-1].tag, plan[k-1].name, start + k - 1, -1, 1'b1,
                          due_in);
          end
          stored_due.push_back(due_in);
        end
        expected.push_back(model_counts());
      end

      foreach (expected[i]) begin
        if (cycle != start + i) fail("window out of step");
        check_counts(expected[i], $sformatf("window cycle %0d", i));
        prescale_clear = '0;
        score_valid = 1'b0;
        score = 'x;
        playback_due_valid = 1'b0;
        if (i < plan.size()) begin
          if (plan[i].write_algo >= 0) begin
            prescale[plan[i].write_algo] = PrescaleWidth'(plan[i].write_value);
            prescale_clear[plan[i].write_algo] = 1'b1;
          end
          if (plan[i].event_valid) drive_event(plan[i].value, plan[i].tag, stored_due[i]);
        end
        @(negedge clk);
      end
      prescale_clear = '0;
      idle(1);
    endtask

    // every algorithm but each fourth passes every score
    function automatic bit always_raw(int algo);
      return (algo % 4) != 3;
    endfunction

    function automatic int unsigned prescale_value();
      case ($urandom_range(
          0, 9
      ))
        0: return 0;
        1: return 1;
        2: return 2;
        3: return 3;
        4: return PrescaleMax;
        default: return $urandom_range(1, 8);
      endcase
    endfunction

    // the old value again, a neighbour of it, or any value
    function automatic int unsigned next_prescale(int unsigned old_value);
      case ($urandom_range(
          0, 3
      ))
        0: return old_value;
        1: return (old_value == PrescaleMax) ? old_value - 1 : old_value + 1;
        default: return prescale_value();
      endcase
    endfunction

    // live, errored, replayed, or any of them
    function automatic tag_t kind_tag(int kind);
      case (kind)
        0: return random_tag(1'b0, 1'b0, bank_t'($urandom()));
        1: return random_tag(1'b1, 1'b0, bank_t'($urandom()));
        2: return random_tag(1'b0, 1'b1, bank_t'($urandom()));
        default:
        return random_tag(
            $urandom_range(0, 3) == 0, $urandom_range(0, 3) == 0, bank_t'($urandom())
        );
      endcase
    endfunction

    // Live events at the slot rate until the counter reaches the pass point, the point before it
    // or another count. An algorithm that does not pass every score, or whose prescale is 0 or
    // large, gets a few events.
    task automatic approach(int algo, int unsigned value);
      int target;
      if (always_raw(algo) && value >= 1 && value <= 8) begin
        case ($urandom_range(
            0, 3
        ))
          0, 1: target = value - 1;
          2: target = (value >= 2) ? value - 2 : 0;
          default: target = $urandom_range(0, value - 1);
        endcase
        for (int n = 0; n < 2 * value + 2 && nbm_prescale_counter(algo) != target; n++) begin
          send_event(random_scores(), kind_tag(0), $sformatf("approach %0d event %0d", algo, n));
          idle(SlotCycles - 1);
        end
        if (nbm_prescale_counter(algo) != target) begin
          fail($sformatf("algorithm %0d counter never reached %0d", algo, target));
        end
      end else begin
        repeat ($urandom_range(
            0, 3
        )) begin
          send_event(random_scores(), kind_tag(0), $sformatf("approach %0d", algo));
          idle(SlotCycles - 1);
        end
      end
      quiesce();
    endtask

    function automatic void plan_event(ref cycle_plan_t plan[$], input int index, input int kind,
                                       input string name);
      plan[index].event_valid = 1'b1;
      plan[index].value = random_scores();
      plan[index].tag = kind_tag(kind);
      plan[index].name = name;
    endfunction

    // A PRESCALE write at offset cycles from the scores of one event, with its neighbours by
    // pattern: none, one each side, a run in every cycle, or one slot each side. One window in
    // three gets a second write at least two cycles from the first, as APB allows.
    task automatic write_around_event(int algo, int offset, int kind, int pattern);
      int unsigned old_value;
      int unsigned new_value;
      cycle_plan_t plan      [$];
      cycle_plan_t empty;
      int          main;
      int          count;
      string       name;
      main  = 6;
      empty = '{event_valid: 1'b0, value: '0, tag: '0, name: "", write_algo: -1, write_value: 0};
      repeat (main + 10) plan.push_back(empty);
      old_value = prescale_value();
      write_prescale(algo, old_value);
      approach(algo, old_value);
      new_value = next_prescale(old_value);
      count = nbm_prescale_counter(algo);
      name = $sformatf(
          "write %0d of algorithm %0d from %0d to %0d at %0d, counter %0d",
          events,
          algo,
          old_value,
          new_value,
          offset,
          count
      );

      plan_event(plan, main, kind, {name, ", event"});
      case (pattern)
        0: ;
        1: begin
          plan_event(plan, main - 1, 3, {name, ", event before"});
          plan_event(plan, main + 1, 3, {name, ", event after"});
        end
        2: begin
          for (int i = main - 3; i <= main + 4; i++) begin
            if (i != main) plan_event(plan, i, 3, $sformatf("%s, event at %0d", name, i - main));
          end
        end
        default: begin
          plan_event(plan, main - SlotCycles, 3, {name, ", slot before"});
          plan_event(plan, main + SlotCycles, 3, {name, ", slot after"});
        end
      endcase

      plan[main+offset].write_algo  = algo;
      plan[main+offset].write_value = new_value;
      if ($urandom_range(0, 2) == 0) begin
        int second;
        second = main + offset + ($urandom_range(0, 1) ? 1 : -1) * $urandom_range(2, 4);
        if (second >= 0 && second < plan.size()) begin
          plan[second].write_algo  = $urandom_range(0, 1) ? algo : $urandom_range(0, NumAlgos - 1);
          plan[second].write_value = $urandom_range(0, 1) ? new_value : prescale_value();
        end
      end
      run_window(plan);
      quiesce();
      compare_counters();
    endtask

    // A PRESCALE write in every cycle from four cycles before an event's scores to four after
    // its cut stage, for live, errored and replayed events
    task automatic run_prescale_write_event();
      int windows;
      out_delay = OutDelayWidth'($urandom_range(0, OutDelayDepth - 1));
      @(negedge clk);
      setup(40);
      for (int b = 0; b < NumBanks; b++) begin
        for (int a = 0; a < NumAlgos; a++) begin
          if (always_raw(a)) begin
            cuts[b][a].cut_a = score_t'(ScoreMin);
            cuts[b][a].use_b = 1'b0;
          end
        end
        load_cuts(bank_t'(b));
      end
      for (int a = 0; a < NumAlgos; a++) write_prescale(a, $urandom_range(1, 4));
      windows = 0;
      for (int round = 0; round < 8; round++) begin
        // vetoes only on algorithms that do not pass every score, so that accept takes both values
        if (round == 0) begin
          write_masks('0, '0, '0, 1'b0);
        end else begin
          write_masks($urandom() & $urandom(), $urandom() & 32'h8888_8888, $urandom(),
                      1'($urandom()));
        end
        for (int offset = -4; offset <= 5; offset++) begin
          for (int kind = 0; kind < 3; kind++) begin
            for (int pattern = 0; pattern < 4; pattern++) begin
              write_around_event(windows % NumAlgos, offset, kind, pattern);
              windows++;
            end
          end
        end
      end
      $display(
          "%0d windows, clears in the cut stage of %0d live raw, %0d errored and %0d replayed events",
          windows, clear_meets[0], clear_meets[1], clear_meets[2]);
      if (clear_meets[0] == 0 || clear_meets[1] == 0 || clear_meets[2] == 0) begin
        fail("a kind of event never met a clear in its cut stage");
      end
    endtask

  endclass

  initial begin
    int unsigned seed;
    dec_tests    tests;
    cycle = 0;
    max_cycles = 200000;
    checks = 0;
    events = 0;
    passes = 0;
    vetoed = 0;
    foreach (first_pass[a]) first_pass[a] = -1;
    model_bank = -1;
    traffic_bank = 1'b0;
    bank_differs = 0;
    compare_banks = 1'b0;
    rst_n = 1'b0;
    score_valid = 1'b0;
    score = '0;
    score_tag = '0;
    model_wr = '0;
    prescale = '0;
    prescale_clear = '0;
    counter_clear = 1'b0;
    mask = '0;
    veto = '0;
    default_word = '0;
    default_accept = 1'b0;
    out_delay = '0;
    stale_until = -1;
    stale_seen = 0;
    clear_meets = '{default: 0};
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    seed = 32'hdec0_0001;
    foreach (test_name[i]) seed = seed * 31 + test_name[i];
    tests = new;
    process::self().srandom(seed);
    nbm_init(0, 128);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    case (test_name)
      "prescale_edges": tests.run_prescale_edges();
      "prescale_max": tests.run_prescale_max();
      "prescale_write": tests.run_prescale_write();
      "mask_veto": tests.run_mask_veto();
      "errored": tests.run_errored();
      "playback": tests.run_playback();
      "delay_0": tests.run_delay(0);
      "delay_1": tests.run_delay(1);
      "delay_37": tests.run_delay(37);
      "delay_63": tests.run_delay(63);
      "reset": tests.run_reset();
      "random": tests.run_random();
      "banks": tests.run_banks();
      "bank_write": tests.run_bank_write();
      "delay_sweep": tests.run_delay_sweep();
      "delay_change": tests.run_delay_change();
      "delay_in_flight": tests.run_delay_in_flight();
      "register_change": tests.run_register_change();
      "prescale_write_event": tests.run_prescale_write_event();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    tests.idle(OutDelayDepth + 4);
    if (early_queue.size() != 0 || dec_queue.size() != 0) begin
      fail($sformatf(
           "%0d early and %0d delayed decisions never seen", early_queue.size(), dec_queue.size()));
    end
    if (checks == 0 || events == 0) fail("nothing checked");
    $display("%0d events, %0d checks, %0d with a trigger word, %0d of them vetoed", events, checks,
             passes, vetoed);
    $display("TEST PASSED");
    $finish;
  end

endmodule
