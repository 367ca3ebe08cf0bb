module tb_tree #(
    parameter int unsigned NumTrees = 8
);
  import nb_pkg::*;
  import nb_model_pkg::*;

  localparam int unsigned NumEngines = NumTrees / SlotCycles;
  localparam int unsigned Latency = LatFsel + LatTree;
  localparam int unsigned RecordWords = TreeRecordWidth / 64;
  localparam int unsigned NumValues = 8;
  localparam longint unsigned WatchdogCycles = 200_000;

  typedef enum int unsigned {
    ModeRandom,
    ModeEqual,
    ModeIndex
  } mode_e;

  typedef struct {
    longint unsigned cycle;
    tag_t            tag;
    int              leaf[SlotCycles][NumEngines];
    int              class_tag[SlotCycles][NumEngines];
    int              leaf_index[SlotCycles][NumEngines];
  } expect_t;

  // clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // dut
  logic                          fv_valid = 1'b0;
  feature_vec_t                  fv = '0;
  tag_t                          fv_tag = '0;
  model_wr_t                     model_wr = '0;
  logic                          leaf_valid;
  phase_t                        leaf_phase;
  leaf_t        [NumEngines-1:0] leaf;
  class_t       [NumEngines-1:0] leaf_class;
  tag_t                          leaf_tag;

  nb_tree #(
      .NumTrees(NumTrees)
  ) u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .fv_valid_i  (fv_valid),
      .fv_i        (fv),
      .fv_tag_i    (fv_tag),
      .model_wr_i  (model_wr),
      .leaf_valid_o(leaf_valid),
      .leaf_phase_o(leaf_phase),
      .leaf_o      (leaf),
      .leaf_class_o(leaf_class),
      .leaf_tag_o  (leaf_tag)
  );

  // random source
  longint unsigned rng_state;

  function automatic longint unsigned rand64();
    rng_state = rng_state ^ (rng_state >> 12);
    rng_state = rng_state ^ (rng_state << 25);
    rng_state = rng_state ^ (rng_state >> 27);
    return rng_state * 64'h2545_F491_4F6C_DD1D;
  endfunction

  function automatic int unsigned rand_below(int unsigned limit);
    return int'(rand64() % longint'(limit));
  endfunction

  // model kept by the testbench, as written to the bus
  bit              [TreeRecordWidth-1:0] record               [ NumTrees];
  feature_t                              values               [NumValues];
  string                                 test_name;
  int unsigned                           errors = 0;
  longint unsigned                       checks = 0;
  longint unsigned                       events = 0;
  longint unsigned                       completed = 0;
  longint unsigned                       event_checks = 0;
  longint unsigned                       resets = 0;
  longint unsigned                       back_to_back = 0;
  longint unsigned                       equal_nodes = 0;
  longint unsigned                       edge_indices = 0;
  longint unsigned                       models = 0;
  bit              [      NumLeaves-1:0] leaves_reached = '0;
  expect_t                               pending              [        $];
  longint unsigned                       last_event_cycle = 0;

  function automatic void fail(string msg);
    $display("%%Error: cycle %0d: %s", cycle, msg);
    $display("TEST FAILED");
    $fatal(1, "%s", msg);
  endfunction

  function automatic void draw_values();
    values[0] = 16'h0000;
    values[1] = 16'h0001;
    values[2] = 16'h7fff;
    values[3] = 16'h8000;
    values[4] = 16'hfffe;
    values[5] = 16'hffff;
    values[6] = feature_t'(rand64());
    values[7] = feature_t'(rand64());
  endfunction

  function automatic row_data_t rand_row();
    row_data_t bits;
    for (int w = 0; w < RowWidth / 64; w++) begin
      bits[64*w+:64] = rand64();
    end
    return bits;
  endfunction

  function automatic bit [TreeRecordWidth-1:0] make_record(mode_e mode);
    bit           [TreeRecordWidth-1:0] bits;
    tree_record_t                       tree;
    for (int w = 0; w < RecordWords; w++) begin
      bits[64*w+:64] = rand64();
    end
    tree = tree_record_t'(bits);
    if (mode == ModeEqual) begin
      for (int n = 0; n < NumNodes; n++) begin
        tree.threshold[n] = values[rand_below(NumValues)];
      end
    end
    if (mode == ModeIndex) begin
      for (int g = 0; g < GatherWidth; g++) begin
        case (rand_below(
            8
        ))
          0, 1, 2: tree.feature_index[g] = '0;
          3, 4, 5: tree.feature_index[g] = '1;
          default: tree.feature_index[g] = feature_index_t'(rand64());
        endcase
      end
    end
    return tree;
  endfunction

  function automatic feature_vec_t make_features(mode_e mode);
    feature_vec_t features;
    for (int j = 0; j < NumFeatures; j++) begin
      if (mode == ModeEqual) begin
        features[j] = values[rand_below(NumValues)];
      end else begin
        features[j] = feature_t'(rand64());
      end
    end
    return features;
  endfunction

  // drivers change the inputs just after a rising edge, like flop outputs, then wait for the next
  task automatic idle(int unsigned count);
    repeat (count) begin
      fv_valid       <= 1'b0;
      fv             <= feature_vec_t'({rand_row(), rand_row()});
      fv_tag         <= tag_t'({rand64(), rand64()});
      model_wr.valid <= 1'b0;
      model_wr.row   <= row_addr_t'(rand64());
      model_wr.data  <= rand_row();
      @(posedge clk);
    end
  endtask

  task automatic write_row(row_addr_t row, row_data_t data);
    fv_valid       <= 1'b0;
    fv_tag         <= tag_t'({rand64(), rand64()});
    model_wr.valid <= 1'b1;
    model_wr.row   <= row;
    model_wr.data  <= data;
    @(posedge clk);
  endtask

  // rows in random order with idle cycles, and rows that no engine owns
  task automatic write_model(mode_e mode, bit mixed);
    int unsigned order[$];
    draw_values();
    for (int t = 0; t < NumTrees; t++) begin
      mode_e tree_mode;
      tree_mode = mixed ? mode_e'(rand_below(3)) : mode;
      record[t] = make_record(tree_mode);
    end
    for (int r = 0; r < ShadowTreeRows; r++) begin
      order.push_back(r);
    end
    for (int r = RowBias; r <= RowLast; r++) begin
      order.push_back(r);
    end
    for (int i = order.size() - 1; i > 0; i--) begin
      int unsigned j;
      int unsigned swap;
      j        = rand_below(i + 1);
      swap     = order[i];
      order[i] = order[j];
      order[j] = swap;
    end
    foreach (order[i]) begin
      row_data_t data;
      data = rand_row();
      if (order[i] < 2 * NumTrees) begin
        data = record[order[i]/2][RowWidth*(order[i]%2)+:RowWidth];
      end
      write_row(row_addr_t'(order[i]), data);
      if (rand_below(16) == 0) idle(1 + rand_below(3));
    end
    models++;
  endtask

  task automatic send_event(feature_vec_t features, int unsigned gap);
    fv_valid       <= 1'b1;
    fv             <= features;
    fv_tag         <= tag_t'({rand64(), rand64()});
    model_wr.valid <= 1'b0;
    model_wr.data  <= rand_row();
    @(posedge clk);
    if (gap > 1) idle(gap - 1);
  endtask

  // the model may be written from the cycle after the last leaves of the last event
  task automatic drain();
    while (pending.size() != 0) idle(1);
    idle(rand_below(3));
  endtask

  task automatic burst(mode_e mode, int unsigned count, int unsigned gap_policy);
    for (int i = 0; i < count; i++) begin
      int unsigned gap;
      case (gap_policy)
        0: gap = SlotCycles;
        1: gap = SlotCycles + 1 + rand_below(12);
        default: gap = rand_below(2) == 0 ? SlotCycles : SlotCycles + 1 + rand_below(8);
      endcase
      send_event(make_features(mode), gap);
    end
  endtask

  // expected leaves at the event's input cycle, from the reference model
  function automatic void expect_event(feature_vec_t features, tag_t tag);
    expect_t entry;
    entry.cycle = cycle;
    entry.tag   = tag;
    for (int p = 0; p < SlotCycles; p++) begin
      for (int e = 0; e < NumEngines; e++) begin
        int unsigned  t;
        tree_record_t tree;
        feature_t     x    [GatherWidth];
        t = p * NumEngines + e;
        entry.leaf[p][e] = nbm_tree_leaf(record[t], features);
        entry.class_tag[p][e] = nbm_tree_class_of(record[t]);
        entry.leaf_index[p][e] = nbm_tree_leaf_index(record[t], features);
        leaves_reached[entry.leaf_index[p][e]%NumLeaves] = 1'b1;
        tree = tree_record_t'(record[t]);
        for (int g = 0; g < GatherWidth; g++) begin
          x[g] = features[tree.feature_index[g]];
          if (tree.feature_index[g] == '0 || tree.feature_index[g] == '1) edge_indices++;
        end
        for (int n = 0; n < NumNodes; n++) begin
          if (x[tree.node_sel[n]] == tree.threshold[n]) equal_nodes++;
        end
      end
    end
    if (events > 0 && cycle - last_event_cycle == SlotCycles) back_to_back++;
    last_event_cycle = cycle;
    events++;
    pending.push_back(entry);
  endfunction

  // checker, sampled mid-cycle
  always @(negedge clk) begin
    if (!rst_n) begin
      if (leaf_valid !== 1'b0) fail("leaf_valid_o high in reset");
      pending.delete();
      event_checks = 0;
    end else begin
      bit expected;
      expected = pending.size() > 0 && cycle >= pending[0].cycle + Latency;
      if (leaf_valid !== expected) begin
        fail($sformatf("leaf_valid_o is %b, expected %b", leaf_valid, expected));
      end
      if (expected) begin
        int unsigned phase;
        phase = int'(cycle - pending[0].cycle - Latency);
        if (leaf_phase !== phase_t'(phase)) begin
          fail($sformatf("leaf_phase_o is %0d, expected %0d", leaf_phase, phase));
        end
        if (leaf_tag !== pending[0].tag) begin
          fail($sformatf("leaf_tag_o is %h, expected %h", leaf_tag, pending[0].tag));
        end
        for (int e = 0; e < NumEngines; e++) begin
          int seen_leaf;
          int seen_class;
          int want_leaf;
          int want_class;
          seen_leaf  = int'($signed(leaf[e]));
          seen_class = int'(leaf_class[e]);
          want_leaf  = pending[0].leaf[phase][e];
          want_class = pending[0].class_tag[phase][e];
          if (seen_leaf != want_leaf || seen_class != want_class) begin
            $display("%%Error: event of cycle %0d, phase %0d, engine %0d, tree %0d, leaf index %0d",
                     pending[0].cycle, phase, e, phase * NumEngines + e,
                     pending[0].leaf_index[phase][e]);
            $display("  record %h", record[phase*NumEngines+e]);
            fail($sformatf(
                 "leaf %0d class %0d, expected leaf %0d class %0d",
                 seen_leaf,
                 seen_class,
                 want_leaf,
                 want_class
                 ));
          end
          event_checks++;
        end
        if (phase == SlotCycles - 1) begin
          void'(pending.pop_front());
          completed++;
          checks += event_checks;
          event_checks = 0;
        end
      end
      if (fv_valid) expect_event(fv, fv_tag);
    end
  end

  // watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    fail("watchdog expired");
  end

  // asserted mid-cycle, released on an edge so that the caller drives the first cycle after it
  task automatic reset_pulse(int unsigned length);
    #2 rst_n = 1'b0;
    fv_valid       <= 1'b0;
    model_wr.valid <= 1'b0;
    repeat (length) @(posedge clk);
    rst_n <= 1'b1;
    resets++;
  endtask

  task automatic require(string name, longint unsigned count, longint unsigned minimum);
    $display("%s: %0d", name, count);
    if (count < minimum) fail($sformatf("%s is %0d, below %0d", name, count, minimum));
  endtask

  initial begin
    longint unsigned seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "full_rate";
    seed = 64'h9e37_79b9_7f4a_7c15 ^ longint'(NumTrees);
    foreach (test_name[i]) seed = seed * 131 + longint'(test_name[i]);
    void'($value$plusargs("seed=%d", seed));
    rng_state = seed | 1;
    nbm_init(int'(BuildObject), int'(NumTrees));
    $display("test %s, %0d trees, seed %0d", test_name, NumTrees, seed);

    @(posedge clk);
    idle(3);
    rst_n <= 1'b1;
    idle(2);

    case (test_name)
      "full_rate": begin
        for (int k = 0; k < 4; k++) begin
          write_model(ModeRandom, 1'b1);
          burst(ModeRandom, 40, 0);
          drain();
        end
        require("back-to-back events", back_to_back, 100);
        require("leaf indices reached", $countones(leaves_reached), NumLeaves);
      end
      "gaps": begin
        for (int k = 0; k < 4; k++) begin
          write_model(ModeRandom, 1'b1);
          burst(ModeRandom, 30, k % 2 + 1);
          drain();
        end
        require("back-to-back events", back_to_back, 10);
        require("leaf indices reached", $countones(leaves_reached), NumLeaves);
      end
      "equal": begin
        for (int k = 0; k < 4; k++) begin
          write_model(ModeEqual, 1'b0);
          burst(ModeEqual, 30, 2);
          drain();
        end
        require("nodes with the feature equal to the threshold", equal_nodes, 1000);
      end
      "index": begin
        for (int k = 0; k < 4; k++) begin
          write_model(ModeIndex, 1'b0);
          burst(ModeRandom, 30, 2);
          drain();
        end
        require("gathers from feature 0 or 63", edge_indices, 1000);
      end
      "reset": begin
        write_model(ModeRandom, 1'b1);
        for (int k = 0; k < 3; k++) begin
          fork
            burst(ModeRandom, 40, 2);
            begin
              repeat (20 + rand_below(30)) @(posedge clk);
              reset_pulse(1 + rand_below(4));
            end
          join_any
          disable fork;
          // a model write and then an event right after reset
          write_model(ModeRandom, 1'b1);
          burst(ModeRandom, 10, 0);
          drain();
        end
        require("resets in traffic", resets, 3);
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    drain();
    require("models written", models, 1);
    require("events", events, 10);
    require("events completed", completed, test_name == "reset" ? events - 2 * resets : events);
    if (checks != completed * SlotCycles * NumEngines) fail("leaf check count does not match");
    require("leaf checks", checks, 1);
    $display("TEST PASSED");
    $finish;
  end

endmodule
