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
  int      bias      [NumClasses];
  expect_t expected  [         $];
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
      exact[c] = bias[c];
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

  // bias row on the model bus, one cycle
  task automatic write_bias(input int values[NumClasses]);
    row_data_t row;
    row = '0;
    for (int c = 0; c < NumClasses; c++) begin
      row[ScoreWidth*c+:ScoreWidth] = score_t'(values[c]);
      bias[c] = values[c];
    end
    model_wr = '{valid: 1'b1, row: row_addr_t'(RowBias), data: row};
    @(negedge clk);
    // unrelated rows and an idle bus must not disturb the biases
    model_wr = '{valid: 1'b0, row: row_addr_t'(RowBias), data: ~row};
    @(negedge clk);
    model_wr = '{valid: 1'b1, row: row_addr_t'(RowCutBase), data: ~row};
    @(negedge clk);
    model_wr = '{valid: 1'b1, row: row_addr_t'(RowBias - 1), data: ~row};
    @(negedge clk);
    model_wr = '0;
  endtask

  function automatic tag_t random_tag();
    tag_t tag;
    tag = tag_t'({$urandom(), $urandom()});
    tag.valid = 1'b1;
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
                               input longint target, input string name);
    event_t ev;
    int values[NumClasses];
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
    write_bias(values);
    ev.tag = random_tag();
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
                            input string name);
    event_t ev;
    int values[NumClasses];
    for (int t = 0; t < NumTrees; t++) begin
      ev.leaf_tag_class[t] = cls;
      ev.leaf_value[t] = (t < NumEngines) ? first : (t < 2 * NumEngines) ? second : 0;
    end
    for (int c = 0; c < NumClasses; c++) begin
      values[c] = (c == cls) ? bias_value : -7;
    end
    write_bias(values);
    ev.tag = random_tag();
    send_event(ev, name);
    idle(3);
  endtask

  task automatic run_directed();
    int classes;
    classes = (Build == BuildTower) ? 1 : NumClasses;
    for (int c = 0; c < classes; c++) begin
      directed_case(c, 2047, 2047, ScoreMax, $sformatf("class %0d exactly max", c));
      directed_case(c, 2047, 2047, ScoreMax + 1, $sformatf("class %0d one above max", c));
      directed_case(c, -2048, -2047, ScoreMin, $sformatf("class %0d exactly min", c));
      directed_case(c, -2048, -2048, ScoreMin - 1, $sformatf("class %0d one below min", c));
      directed_case(c, 2047, 2047, ScoreMax - 1, $sformatf("class %0d one below max", c));
      directed_case(c, -2047, -2047, ScoreMin + 1, $sformatf("class %0d one above min", c));
      directed_case(c, 2047, 2047, longint'(NumTrees) * 2047 + ScoreMax, $sformatf(
                    "class %0d largest sum", c));
      directed_case(c, -2048, -2048, -longint'(NumTrees) * 2048 + ScoreMin, $sformatf(
                    "class %0d smallest sum", c));
      mixed_case(c, 2047, -2048, 100000, $sformatf("class %0d review case", c));
      mixed_case(c, -2048, 2047, -100000, $sformatf("class %0d review case negated", c));
    end
    // leaves alone beyond the range, bias zero, split across classes
    begin
      event_t ev;
      int zero[NumClasses];
      zero = '{default: 0};
      write_bias(zero);
      for (int t = 0; t < NumTrees; t++) begin
        ev.leaf_tag_class[t] = t % 2;
        ev.leaf_value[t] = (t % 2 == 0) ? 2047 : -2048;
      end
      ev.tag = random_tag();
      send_event(ev, "leaves alone saturate");
      idle(3);
    end
  endtask

  task automatic run_random(int events);
    for (int n = 0; n < events; n++) begin
      event_t ev;
      int mode;
      if (n % 250 == 0) begin
        int values[NumClasses];
        idle(3);
        foreach (values[c]) values[c] = random_bias();
        write_bias(values);
      end
      mode = $urandom_range(0, 5);
      for (int t = 0; t < NumTrees; t++) begin
        ev.leaf_value[t] = random_leaf((mode > 3) ? 0 : mode);
        ev.leaf_tag_class[t] = (mode == 5) ? 0 : $urandom_range(0, NumClasses - 1);
      end
      ev.tag = random_tag();
      send_event(ev, $sformatf("random event %0d", n));
      // mostly back to back, sometimes a short gap
      if ($urandom_range(0, 7) == 0) idle($urandom_range(1, 3));
    end
    idle(4);
  endtask

  // reset in mid-event, then leaves and a model write in the first cycle after it
  task automatic run_reset();
    int values[NumClasses];
    longint reset_cycle;
    run_random(40);
    for (int round = 0; round < 6; round++) begin
      event_t ev;
      for (int t = 0; t < NumTrees; t++) begin
        ev.leaf_value[t] = random_leaf(0);
        ev.leaf_tag_class[t] = $urandom_range(0, NumClasses - 1);
      end
      ev.tag = random_tag();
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
      foreach (values[c]) begin
        values[c] = random_bias();
        bias[c]   = values[c];
      end
      for (int t = 0; t < NumTrees; t++) begin
        ev.leaf_value[t] = random_leaf(0);
        ev.leaf_tag_class[t] = $urandom_range(0, NumClasses - 1);
      end
      ev.tag = random_tag();
      fork
        write_bias(values);
        send_event(ev, "first after reset");
      join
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
    bias = '{default: 0};
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    process::self().srandom(32'h5eed_acc0 + BuildSel);
    nbm_init(BuildSel, NumTrees);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    case (test_name)
      "directed": run_directed();
      "random": run_random(3000);
      "reset": run_reset();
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
