module tb_acc;
  import nb_pkg::*;
  import nb_model_pkg::*;

  parameter int unsigned BuildSel = 0;
  parameter int unsigned NumTrees = 128;

  localparam build_e Build = build_e'(BuildSel);
  localparam int unsigned NumEngines = NumTrees / SlotCycles;
  localparam int unsigned MaxCycles = 200000;
  localparam int unsigned Latency = LatAcc;

  // dut
  logic                        clk;
  logic                        rst_n;
  logic                        leaf_valid;
  phase_t                      leaf_phase;
  leaf_t      [NumEngines-1:0] leaf;
  class_t     [NumEngines-1:0] leaf_class;
  tag_t                        leaf_tag;
  model_wr_t                   model_wr;
  logic                        score_valid;
  score_vec_t                  score;
  tag_t                        score_tag;

  nb_acc #(
      .Build   (Build),
      .NumTrees(NumTrees)
  ) u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .leaf_valid_i (leaf_valid),
      .leaf_phase_i (leaf_phase),
      .leaf_i       (leaf),
      .leaf_class_i (leaf_class),
      .leaf_tag_i   (leaf_tag),
      .model_wr_i   (model_wr),
      .score_valid_o(score_valid),
      .score_o      (score),
      .score_tag_o  (score_tag)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // one event as driven
  typedef struct {
    int   leaf_value[NumTrees];
    int   leaf_tag_class[NumTrees];
    tag_t tag;
  } event_t;

  typedef struct {
    longint     due_cycle;
    score_vec_t score;
    tag_t       tag;
    string      name;
  } expect_t;

  longint  cycle;
  int      checks;
  int      errors;
  int      bias      [NumBanks] [NumClasses];
  expect_t expected  [       $];
  string   test_name;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string message);
    $display("%0t cycle %0d: %s", $time, cycle, message);
    errors++;
    $display("TEST FAILED");
    $fatal(1, "tb_acc: mismatch");
  endfunction

  // expected scores, exact sum in the testbench and saturation by the model
  function automatic score_vec_t expected_score(const ref event_t ev,
                                                output longint exact[NumClasses]);
    score_vec_t result;
    for (int c = 0; c < NumClasses; c++) begin
      exact[c] = bias[ev.tag.bank][c];
    end
    for (int t = 0; t < NumTrees; t++) begin
      int c;
      c = (Build == BuildTower) ? 0 : ev.leaf_tag_class[t];
      exact[c] += ev.leaf_value[t];
    end
    for (int c = 0; c < NumClasses; c++) begin
      if ((Build == BuildTower) && (c != 0)) begin
        result[c] = '0;
      end else begin
        result[c] = score_t'(nbm_sat_score(int'(exact[c])));
      end
    end
    return result;
  endfunction

  // drive the four phases on consecutive cycles, tree p*E+e on engine e in phase p
  task automatic send_event(const ref event_t ev, input string name);
    expect_t exp_entry;
    longint exact[NumClasses];
    exp_entry.score = expected_score(ev, exact);
    exp_entry.tag   = ev.tag;
    exp_entry.name  = name;
    for (int p = 0; p < SlotCycles; p++) begin
      leaf_valid = 1'b1;
      leaf_phase = phase_t'(p);
      leaf_tag   = ev.tag;
      for (int e = 0; e < NumEngines; e++) begin
        leaf[e]       = leaf_t'(ev.leaf_value[p*NumEngines+e]);
        leaf_class[e] = class_t'(ev.leaf_tag_class[p*NumEngines+e]);
      end
      if (p == SlotCycles - 1) begin
        exp_entry.due_cycle = cycle + Latency;
        expected.push_back(exp_entry);
      end
      @(negedge clk);
    end
  endtask

  // the caller ends every run of events with idle
  task automatic idle(int cycles);
    leaf_valid = 1'b0;
    leaf = 'x;
    leaf_class = 'x;
    repeat (cycles) @(negedge clk);
  endtask

  function automatic row_data_t bias_row(input int values[NumClasses]);
    row_data_t row;
    row = '0;
    for (int c = 0; c < NumClasses; c++) begin
      row[ScoreWidth*c+:ScoreWidth] = score_t'(values[c]);
    end
    return row;
  endfunction

  // bias row of one bank on the model bus, then rows and an idle bus that must not disturb it
  task automatic write_bias(input bank_t bank, input int values[NumClasses]);
    row_data_t row;
    row = bias_row(values);
    bias[bank] = values;
    model_wr = '{valid: 1'b1, bank: bank, row: row_addr_t'(RowBias), data: row};
    @(negedge clk);
    model_wr = '{valid: 1'b0, bank: ~bank, row: row_addr_t'(RowBias), data: ~row};
    @(negedge clk);
    model_wr = '{valid: 1'b1, bank: bank, row: row_addr_t'(RowCutBase), data: ~row};
    @(negedge clk);
    model_wr = '{valid: 1'b1, bank: bank, row: row_addr_t'(RowBias - 1), data: ~row};
    @(negedge clk);
    model_wr = '0;
  endtask

  // both banks, the second with other values
  task automatic write_banks(input int values[NumBanks][NumClasses]);
    for (int b = 0; b < NumBanks; b++) begin
      write_bias(bank_t'(b), values[b]);
    end
  endtask

  // the bank is bit 0 of the epoch
  function automatic tag_t random_tag(bank_t bank);
    tag_t tag;
    tag = tag_t'({$urandom(), $urandom()});
    tag.valid = 1'b1;
    tag.bank = bank;
    tag.epoch[0] = bank;
    return tag;
  endfunction

  function automatic int random_leaf(int mode);
    case (mode)
      0: return $signed(12'($urandom()));
      1: return 2047 - int'($urandom_range(0, 3));
      2: return -2048 + int'($urandom_range(0, 3));
      default: return ($urandom_range(0, 1) == 1) ? 2047 : -2048;
    endcase
  endfunction

  function automatic int random_bias();
    case ($urandom_range(
        0, 3
    ))
      0: return ScoreMax - int'($urandom_range(0, 7));
      1: return ScoreMin + int'($urandom_range(0, 7));
      default: return $signed(18'($urandom()));
    endcase
  endfunction

  // every cycle: a score is expected exactly when the queue says so
  always @(negedge clk) begin
    if (rst_n) begin
      if (expected.size() > 0 && expected[0].due_cycle < cycle) begin
        fail($sformatf(
             "score for %s expected at cycle %0d missing", expected[0].name, expected[0].due_cycle
             ));
      end
      if (score_valid) begin
        if (expected.size() == 0 || expected[0].due_cycle != cycle) begin
          fail("unexpected score_valid");
        end else begin
          expect_t    exp_entry;
          score_vec_t want;
          exp_entry = expected.pop_front();
          // copied out because a variable index into a queued struct formats wrongly
          want = exp_entry.score;
          for (int c = 0; c < NumClasses; c++) begin
            if (score[c] !== want[c]) begin
              fail($sformatf(
                   "%s class %0d: expected %0d, seen %0d",
                   exp_entry.name,
                   c,
                   int'($signed(
                       want[c]
                   )),
                   int'($signed(
                       score[c]
                   ))
                   ));
            end
          end
          if (score_tag !== exp_entry.tag) begin
            fail($sformatf("%s: tag expected %h, seen %h", exp_entry.name, exp_entry.tag, score_tag
                 ));
          end
          checks++;
        end
      end
    end
  end

  // directed sums: all trees of one class at one leaf value, bias set for a target sum
  task automatic directed_case(input int cls, input int leaf_value, input int last_leaf,
                               input longint target, input bank_t bank, input string name);
    event_t ev;
    int values[NumClasses];
    int decoy[NumClasses];
    longint sum;
    sum = 0;
    for (int t = 0; t < NumTrees; t++) begin
      ev.leaf_value[t] = (t == NumTrees - 1) ? last_leaf : leaf_value;
      ev.leaf_tag_class[t] = cls;
      sum += ev.leaf_value[t];
    end
    for (int c = 0; c < NumClasses; c++) begin
      values[c] = (c == cls) ? int'(target - sum) : 1000 * (c + 1);
    end
    if (target - sum > ScoreMax || target - sum < ScoreMin) begin
      fail($sformatf("%s: bias %0d out of range", name, target - sum));
    end
    // the other bank holds the complement, so a wrong bank select cannot pass
    foreach (decoy[c]) decoy[c] = -values[c] - 1;
    write_bias(~bank, decoy);
    write_bias(bank, values);
    ev.tag = random_tag(bank);
    send_event(ev, name);
    idle(3);
    if (nbm_sat_score(
            int'(target)
        ) != ((target > ScoreMax) ? ScoreMax : (target < ScoreMin) ? ScoreMin : target)) begin
      fail($sformatf("%s: model saturates %0d to %0d", name, target, nbm_sat_score(int'(target))));
    end
  endtask

  // phase 0 at +2047 and phase 1 at -2048 with a large bias
  task automatic mixed_case(input int cls, input int first, input int second, input int bias_value,
                            input bank_t bank, input string name);
    event_t ev;
    int values[NumClasses];
    int decoy[NumClasses];
    for (int t = 0; t < NumTrees; t++) begin
      ev.leaf_tag_class[t] = cls;
      ev.leaf_value[t] = (t < NumEngines) ? first : (t < 2 * NumEngines) ? second : 0;
    end
    for (int c = 0; c < NumClasses; c++) begin
      values[c] = (c == cls) ? bias_value : -7;
    end
    foreach (decoy[c]) decoy[c] = -values[c] - 1;
    write_bias(~bank, decoy);
    write_bias(bank, values);
    ev.tag = random_tag(bank);
    send_event(ev, name);
    idle(3);
  endtask

  task automatic run_directed();
    int classes;
    classes = (Build == BuildTower) ? 1 : NumClasses;
    // every case in both banks
    for (int b = 0; b < NumBanks; b++) begin
      bank_t bank;
      bank = bank_t'(b);
      for (int c = 0; c < classes; c++) begin
        directed_case(c, 2047, 2047, ScoreMax, bank, $sformatf(
                      "bank %0d class %0d exactly max", b, c));
        directed_case(c, 2047, 2047, ScoreMax + 1, bank, $sformatf(
                      "bank %0d class %0d one above max", b, c));
        directed_case(c, -2048, -2047, ScoreMin, bank, $sformatf(
                      "bank %0d class %0d exactly min", b, c));
        directed_case(c, -2048, -2048, ScoreMin - 1, bank, $sformatf(
                      "bank %0d class %0d one below min", b, c));
        directed_case(c, 2047, 2047, ScoreMax - 1, bank, $sformatf(
                      "bank %0d class %0d one below max", b, c));
        directed_case(c, -2047, -2047, ScoreMin + 1, bank, $sformatf(
                      "bank %0d class %0d one above min", b, c));
        directed_case(c, 2047, 2047, longint'(NumTrees) * 2047 + ScoreMax, bank, $sformatf(
                      "bank %0d class %0d largest sum", b, c));
        directed_case(c, -2048, -2048, -longint'(NumTrees) * 2048 + ScoreMin, bank, $sformatf(
                      "bank %0d class %0d smallest sum", b, c));
        mixed_case(c, 2047, -2048, 100000, bank, $sformatf("bank %0d class %0d review case", b, c));
        mixed_case(c, -2048, 2047, -100000, bank, $sformatf(
                   "bank %0d class %0d review case negated", b, c));
      end
      // leaves alone beyond the range, bias zero, split across classes
      begin
        event_t ev;
        int zero[NumClasses];
        int decoy[NumClasses];
        zero  = '{default: 0};
        decoy = '{default: -1};
        write_bias(~bank, decoy);
        write_bias(bank, zero);
        for (int t = 0; t < NumTrees; t++) begin
          ev.leaf_tag_class[t] = t % 2;
          ev.leaf_value[t] = (t % 2 == 0) ? 2047 : -2048;
        end
        ev.tag = random_tag(bank);
        send_event(ev, $sformatf("bank %0d leaves alone saturate", b));
        idle(3);
      end
    end
  endtask

  function automatic event_t random_event(bank_t bank);
    event_t ev;
    int mode;
    mode = $urandom_range(0, 5);
    for (int t = 0; t < NumTrees; t++) begin
      ev.leaf_value[t] = random_leaf((mode > 3) ? 0 : mode);
      ev.leaf_tag_class[t] = (mode == 5) ? 0 : $urandom_range(0, NumClasses - 1);
    end
    ev.tag = random_tag(bank);
    return ev;
  endfunction

  // random biases, different in every class between the banks
  task automatic random_banks();
    int values[NumBanks][NumClasses];
    foreach (values[b, c]) values[b][c] = random_bias();
    foreach (values[0][c]) begin
      if (values[1][c] == values[0][c]) values[1][c] = -values[0][c] - 1;
    end
    write_banks(values);
  endtask

  // runs of events in one bank, the bank changing now and then
  task automatic run_random(int events);
    bank_t bank;
    bank = bank_t'($urandom());
    for (int n = 0; n < events; n++) begin
      event_t ev;
      if (n % 250 == 0) begin
        idle(3);
        random_banks();
      end
      if ($urandom_range(0, 7) == 0) bank = ~bank;
      ev = random_event(bank);
      send_event(ev, $sformatf("random event %0d", n));
      // mostly back to back, sometimes a short gap
      if ($urandom_range(0, 7) == 0) idle($urandom_range(1, 3));
    end
    idle(4);
  endtask

  // events of both banks back to back, alternating and at random
  task automatic run_banks();
    for (int round = 0; round < 8; round++) begin
      random_banks();
      for (int n = 0; n < 40; n++) begin
        event_t ev;
        ev = random_event(bank_t'(n % 2));
        send_event(ev, $sformatf("round %0d alternating event %0d", round, n));
      end
      for (int n = 0; n < 80; n++) begin
        event_t ev;
        ev = random_event(bank_t'($urandom()));
        send_event(ev, $sformatf("round %0d random bank event %0d", round, n));
        if ($urandom_range(0, 15) == 0) idle($urandom_range(1, 3));
      end
      idle(4);
    end
  endtask

  // The bus writes the inactive bank, bias row among other rows, while events of the active
  // bank run back to back. Their scores must keep the active bias. Then the banks swap.
  task automatic run_bank_write();
    bank_t active;
    int changed;
    active  = 1'b0;
    changed = 0;
    random_banks();
    for (int round = 0; round < 12; round++) begin
      fork
        begin
          for (int n = 0; n < 30; n++) begin
            event_t ev;
            ev = random_event(active);
            send_event(ev, $sformatf("round %0d bank %0d event %0d", round, active, n));
            if ($urandom_range(0, 15) == 0) idle($urandom_range(1, 2));
          end
        end
        begin
          // the last event of this bank leaves first
          repeat ($urandom_range(Latency, Latency + 4)) @(negedge clk);
          for (int w = 0; w < 90; w++) begin
            int values[NumClasses];
            row_addr_t row;
            foreach (values[c]) values[c] = random_bias();
            case ($urandom_range(
                0, 3
            ))
              0: row = row_addr_t'(RowBias);
              1: row = row_addr_t'($urandom_range(0, 2 * NumTrees - 1));
              2: row = row_addr_t'($urandom_range(RowCutBase, RowLast));
              default: row = row_addr_t'(RowBias);
            endcase
            model_wr = '{
                valid: 1'($urandom_range(0, 3) != 0),
                bank: ~active,
                row: row,
                data: bias_row(values)
            };
            if (model_wr.valid && (row == row_addr_t'(RowBias))) begin
              foreach (values[c]) begin
                if (values[c] != bias[~active][c]) changed++;
              end
              bias[~active] = values;
            end
            @(negedge clk);
          end
          model_wr = '0;
        end
      join
      active = ~active;
    end
    idle(4);
    if (changed == 0) fail("no bias changed under traffic");
    $display("%0d bias values changed under traffic", changed);
  endtask

  // reset in mid-event, then leaves and a model write in the first cycle after it
  // The banks keep their rows through the reset. The first event after it reads one bank
  // while the bus writes the other.
  task automatic run_reset();
    int values[NumClasses];
    longint reset_cycle;
    bank_t active;
    run_random(40);
    for (int round = 0; round < 6; round++) begin
      event_t ev;
      active = bank_t'(round % 2);
      for (int t = 0; t < NumTrees; t++) begin
        ev.leaf_value[t] = random_leaf(0);
        ev.leaf_tag_class[t] = $urandom_range(0, NumClasses - 1);
      end
      ev.tag = random_tag(active);
      fork
        begin
          send_event(ev, "cut by reset");
          idle(1);
        end
        begin
          repeat (round) @(negedge clk);
          rst_n = 1'b0;
          reset_cycle = cycle;
        end
      join
      // scores due from the reset edge on are lost
      expected   = expected.find(entry) with (entry.due_cycle < reset_cycle);
      leaf_valid = 1'b0;
      repeat (3) @(negedge clk);
      if (score_valid !== 1'b0) fail("score_valid during reset");
      rst_n = 1'b1;
      foreach (values[c]) values[c] = random_bias();
      for (int t = 0; t < NumTrees; t++) begin
        ev.leaf_value[t] = random_leaf(0);
        ev.leaf_tag_class[t] = $urandom_range(0, NumClasses - 1);
      end
      ev.tag = random_tag(active);
      fork
        write_bias(~active, values);
        send_event(ev, "first after reset");
      join
      idle(2);
      ev = random_event(~active);
      send_event(ev, "first of the written bank");
      run_random(20);
    end
  endtask

  initial begin
    cycle = 0;
    checks = 0;
    errors = 0;
    rst_n = 1'b0;
    leaf_valid = 1'b0;
    leaf_phase = '0;
    leaf = '0;
    leaf_class = '0;
    leaf_tag = '0;
    model_wr = '0;
    bias = '{default: '{default: 0}};
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    process::self().srandom(32'h5eed_acc0 + BuildSel);
    nbm_init(BuildSel, NumTrees);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    case (test_name)
      "directed": run_directed();
      "random": run_random(3000);
      "reset": run_reset();
      "banks": run_banks();
      "bank_write": run_bank_write();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    idle(4);
    if (expected.size() != 0) fail($sformatf("%0d scores never seen", expected.size()));
    if (checks == 0) fail("no score checked");
    $display("%0d scores checked", checks);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #(2 * MaxCycles);
    $display("watchdog: %0d cycles", MaxCycles);
    $display("TEST FAILED");
    $fatal(1, "tb_acc: watchdog");
  end

endmodule
