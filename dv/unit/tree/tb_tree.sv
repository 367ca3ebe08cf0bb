module tb_tree #(
    parameter int unsigned NumTrees = 8
);
  import nb_pkg::*;
  import nb_model_pkg::*;

  localparam int unsigned NumEngines = NumTrees / SlotCycles;
  localparam int unsigned Latency = LatFsel + LatTree;
  localparam int unsigned ReadStages = Latency - 1;
  localparam int unsigned NumSlices = NumBanks * SlotCycles;
  localparam int unsigned NumFields = 5;
  localparam int unsigned RecordWords = TreeRecordWidth / 64;
  localparam int unsigned NumValues = 8;
  localparam longint unsigned WatchdogCycles = 400_000;

  typedef enum int unsigned {
    ModeRandom,
    ModeEqual,
    ModeIndex
  } mode_e;

  typedef enum int unsigned {
    FieldIndex,
    FieldNodeSel,
    FieldThreshold,
    FieldLeaf,
    FieldClass
  } field_e;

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
  logic                          features_valid = 1'b0;
  feature_vec_t                  feature_vector = '0;
  tag_t                          features_tag = '0;
  model_wr_t                     model_wr = '0;
  logic                          leaf_valid;
  phase_t                        leaf_phase;
  leaf_t        [NumEngines-1:0] leaf;
  class_t       [NumEngines-1:0] leaf_class;
  tag_t                          leaf_tag;

  nb_tree #(
      .NumTrees(NumTrees)
  ) u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .engine_rst_ni({NumEngines{rst_n}}),
      .test_mode_i  (1'b0),
      .features_valid_i   (features_valid),
      .features_i         (feature_vector),
      .features_tag_i     (features_tag),
      .model_wr_i   (model_wr),
      .leaf_valid_o (leaf_valid),
      .leaf_phase_o (leaf_phase),
      .leaf_o       (leaf),
      .leaf_class_o (leaf_class),
      .leaf_tag_o   (leaf_tag)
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

  // both banks of the model as written to the bus
  bit              [TreeRecordWidth-1:0] record               [ NumBanks] [NumTrees];
  feature_t                              values               [NumValues];
  string                                 test_name;
  int unsigned                           errors = 0;
  longint unsigned                       checks = 0;
  longint unsigned                       events = 0;
  longint unsigned                       completed = 0;
  longint unsigned                       event_checks = 0;
  longint unsigned                       resets = 0;
  longint unsigned                       back_to_back = 0;
  longint unsigned                       bank_changes = 0;
  longint unsigned                       mixed_cycles = 0;
  longint unsigned                       rows_in_flight = 0;
  longint unsigned                       equal_nodes = 0;
  longint unsigned                       edge_indices = 0;
  longint unsigned                       models = 0;
  longint unsigned                       events_of_bank       [ NumBanks];
  longint unsigned                       mix_total            [NumFields];
  longint unsigned                       mix_seen             [NumFields];
  bit                                    check_mix = 1'b0;
  bit              [      NumLeaves-1:0] leaves_reached = '0;
  expect_t                               pending              [        $];
  longint unsigned                       last_event_cycle = 0;
  bank_t                                 last_event_bank = '0;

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

  // Every slice of an engine gathers its own 8 features and has leaf codes and a class of its
  // own, so a field taken from another phase or bank changes the result.
  function automatic bit [TreeRecordWidth-1:0] make_distinct_record(
      int unsigned engine, int unsigned bank, int unsigned phase);
    tree_record_t tree;
    int unsigned  slice;
    tree  = tree_record_t'(make_record(ModeRandom));
    slice = SlotCycles * bank + phase;
    for (int g = 0; g < GatherWidth; g++) begin
      tree.feature_index[g] = feature_index_t'(GatherWidth * slice + g + engine);
    end
    for (int m = 0; m < NumLeaves; m++) begin
      tree.leaf[m] = leaf_t'(((engine % 16) << 8) | (slice << 5) | m);
    end
    tree.class_tag = class_t'(phase + 2 * bank + engine);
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

  // distinct values in a random order
  function automatic feature_vec_t make_distinct_features();
    feature_vec_t features;
    int unsigned  offset;
    offset = rand_below(1000);
    for (int j = 0; j < NumFeatures; j++) begin
      features[j] = feature_t'(1021 * j + offset);
    end
    for (int j = NumFeatures - 1; j > 0; j--) begin
      int unsigned k;
      feature_t    swap;
      k           = rand_below(j + 1);
      swap        = features[j];
      features[j] = features[k];
      features[k] = swap;
    end
    return features;
  endfunction

  // an event tag carries its bank as bit 0 of the epoch
  function automatic tag_t make_tag(bank_t bank);
    tag_t tag;
    tag          = tag_t'({rand64(), rand64()});
    tag.bank     = bank;
    tag.epoch[0] = bank;
    return tag;
  endfunction

  function automatic bit bank_pending(bank_t bank);
    foreach (pending[i]) begin
      if (pending[i].tag.bank == bank) return 1'b1;
    end
    return 1'b0;
  endfunction

  // drivers change the inputs just after a rising edge, like flop outputs, then wait for the next
  task automatic event_idle(int unsigned count);
    repeat (count) begin
      features_valid <= 1'b0;
      feature_vector       <= feature_vec_t'({rand_row(), rand_row()});
      features_tag   <= tag_t'({rand64(), rand64()});
      @(posedge clk);
    end
  endtask

  task automatic bus_idle(int unsigned count);
    repeat (count) begin
      model_wr <= '{
          valid: 1'b0,
          bank: bank_t'(rand64()),
          row: row_addr_t'(rand64()),
          data: rand_row()
      };
      @(posedge clk);
    end
  endtask

  task automatic idle(int unsigned count);
    fork
      event_idle(count);
      bus_idle(count);
    join
  endtask

  task automatic write_row(bank_t bank, row_addr_t row, row_data_t data);
    model_wr <= '{valid: 1'b1, bank: bank, row: row, data: data};
    if (row < 2 * NumTrees) begin
      if (bank_pending(bank)) fail("testbench writes a bank in use");
      if (bank_pending(!bank)) rows_in_flight++;
      record[bank][row/2][RowWidth*(row%2)+:RowWidth] = data;
    end
    @(posedge clk);
  endtask

  // Rows go in random order with idle cycles, and rows that no engine owns go to either bank
  // because the banks of the other units hold them.
  task automatic write_records(bank_t bank, bit [TreeRecordWidth-1:0] next[NumTrees]);
    int unsigned order[$];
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
      if (order[i] < 2 * NumTrees) begin
        write_row(bank, row_addr_t'(order[i]), next[order[i]/2][RowWidth*(order[i]%2)+:RowWidth]);
      end else begin
        write_row(bank_t'(rand64()), row_addr_t'(order[i]), rand_row());
      end
      if (rand_below(16) == 0) bus_idle(1 + rand_below(3));
    end
    model_wr <= '{
        valid: 1'b0,
        bank: bank_t'(rand64()),
        row: row_addr_t'(rand64()),
        data: rand_row()
    };
    models++;
  endtask

  task automatic write_model(bank_t bank, mode_e mode, bit mixed);
    bit [TreeRecordWidth-1:0] next[NumTrees];
    draw_values();
    for (int t = 0; t < NumTrees; t++) begin
      mode_e tree_mode;
      tree_mode = mixed ? mode_e'(rand_below(3)) : mode;
      next[t]   = make_record(tree_mode);
    end
    write_records(bank, next);
  endtask

  task automatic write_distinct_model(bank_t bank);
    bit [TreeRecordWidth-1:0] next[NumTrees];
    for (int t = 0; t < NumTrees; t++) begin
      next[t] = make_distinct_record(t % NumEngines, bank, t / NumEngines);
    end
    write_records(bank, next);
  endtask

  task automatic send_event(bank_t bank, feature_vec_t features, int unsigned gap);
    features_valid <= 1'b1;
    feature_vector       <= features;
    features_tag   <= make_tag(bank);
    @(posedge clk);
    event_idle(gap - 1);
  endtask

  // the model may be written from the cycle after the last leaves of the last event
  task automatic drain();
    while (pending.size() != 0) idle(1);
    idle(rand_below(3));
  endtask

  function automatic int unsigned draw_gap(int unsigned gap_policy);
    case (gap_policy)
      0: return SlotCycles;
      1: return SlotCycles + 1 + rand_below(12);
      default: return rand_below(2) == 0 ? SlotCycles : SlotCycles + 1 + rand_below(8);
    endcase
  endfunction

  task automatic burst(bank_t bank, mode_e mode, int unsigned count, int unsigned gap_policy);
    for (int i = 0; i < count; i++) begin
      send_event(bank, make_features(mode), draw_gap(gap_policy));
    end
  endtask

  // bank policy 0 alternates, 1 draws each event's bank
  task automatic mixed_burst(int unsigned count, int unsigned bank_policy, bit distinct,
                             int unsigned gap_policy);
    for (int i = 0; i < count; i++) begin
      bank_t        bank;
      feature_vec_t features;
      bank     = bank_policy == 0 ? bank_t'(i % 2) : bank_t'(rand64());
      features = distinct ? make_distinct_features() : make_features(ModeRandom);
      send_event(bank, features, draw_gap(gap_policy));
    end
  endtask

  // Each field of a slice is replaced by the same field of every other slice of the engine, as a
  // wrong phase or bank select would do, and the reference model says whether the result moves.
  function automatic void count_mix(feature_vec_t features, bank_t bank, int unsigned engine);
    for (int p = 0; p < SlotCycles; p++) begin
      tree_record_t own;
      int           own_leaf;
      int           own_class;
      own       = tree_record_t'(record[bank][p*NumEngines+engine]);
      own_leaf  = nbm_tree_leaf(own, features);
      own_class = nbm_tree_class_of(own);
      for (int s = 0; s < NumSlices; s++) begin
        tree_record_t other;
        if (s == SlotCycles * bank + p) continue;
        other = tree_record_t'(record[s/SlotCycles][(s%SlotCycles)*NumEngines+engine]);
        for (int f = 0; f < NumFields; f++) begin
          tree_record_t mixed;
          mixed = own;
          case (field_e'(f))
            FieldIndex: mixed.feature_index = other.feature_index;
            FieldNodeSel: mixed.node_sel = other.node_sel;
            FieldThreshold: mixed.threshold = other.threshold;
            FieldLeaf: mixed.leaf = other.leaf;
            default: mixed.class_tag = other.class_tag;
          endcase
          mix_total[f]++;
          if (nbm_tree_leaf(
                  mixed, features
              ) != own_leaf || nbm_tree_class_of(
                  mixed
              ) != own_class) begin
            mix_seen[f]++;
          end
        end
      end
    end
  endfunction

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
        entry.leaf[p][e] = nbm_tree_leaf(record[tag.bank][t], features);
        entry.class_tag[p][e] = nbm_tree_class_of(record[tag.bank][t]);
        entry.leaf_index[p][e] = nbm_tree_leaf_index(record[tag.bank][t], features);
        leaves_reached[entry.leaf_index[p][e]%NumLeaves] = 1'b1;
        tree = tree_record_t'(record[tag.bank][t]);
        for (int g = 0; g < GatherWidth; g++) begin
          x[g] = features[tree.feature_index[g]];
          if (tree.feature_index[g] == '0 || tree.feature_index[g] == '1) edge_indices++;
        end
        for (int n = 0; n < NumNodes; n++) begin
          if (x[tree.node_sel[n]] == tree.threshold[n]) equal_nodes++;
        end
      end
    end
    if (check_mix) begin
      for (int e = 0; e < NumEngines; e++) count_mix(features, tag.bank, e);
    end
    if (events > 0 && cycle - last_event_cycle == SlotCycles) begin
      back_to_back++;
      if (tag.bank != last_event_bank) bank_changes++;
    end
    last_event_cycle = cycle;
    last_event_bank  = tag.bank;
    events_of_bank[tag.bank]++;
    events++;
    pending.push_back(entry);
  endfunction

  // slices in the stages that read the records, from the input cycle on
  function automatic void count_mixed_cycle();
    bit [NumBanks-1:0] seen;
    seen = '0;
    foreach (pending[i]) begin
      if (cycle > pending[i].cycle && cycle <= pending[i].cycle + ReadStages + SlotCycles - 1) begin
        seen[pending[i].tag.bank] = 1'b1;
      end
    end
    if (&seen) mixed_cycles++;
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
        bank_t       bank;
        phase = int'(cycle - pending[0].cycle - Latency);
        bank  = pending[0].tag.bank;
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
            $display(
                "%%Error: event of cycle %0d, bank %0d, phase %0d, engine %0d, tree %0d, leaf index %0d",
                pending[0].cycle, bank, phase, e, phase * NumEngines + e,
                pending[0].leaf_index[phase][e]);
            $display("  record %h", record[bank][phase*NumEngines+e]);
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
      if (features_valid) expect_event(feature_vector, features_tag);
      count_mixed_cycle();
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
    features_valid <= 1'b0;
    model_wr <= '{valid: 1'b0, bank: '0, row: '0, data: '0};
    repeat (length) @(posedge clk);
    rst_n <= 1'b1;
    resets++;
  endtask

  task automatic require(string name, longint unsigned count, longint unsigned minimum);
    $display("%s: %0d", name, count);
    if (count < minimum) fail($sformatf("%s is %0d, below %0d", name, count, minimum));
  endtask

  // every engine holds 8 different records across its two banks
  task automatic require_distinct_slices();
    longint unsigned same;
    same = 0;
    for (int e = 0; e < NumEngines; e++) begin
      for (int s = 0; s < NumSlices; s++) begin
        for (int r = s + 1; r < NumSlices; r++) begin
          tree_record_t one;
          tree_record_t two;
          one = tree_record_t'(record[s/SlotCycles][(s%SlotCycles)*NumEngines+e]);
          two = tree_record_t'(record[r/SlotCycles][(r%SlotCycles)*NumEngines+e]);
          if (one.leaf == two.leaf) same++;
        end
      end
    end
    $display("slice pairs with equal leaves: %0d", same);
    if (same != 0) fail("an engine holds two slices with the same leaves");
  endtask

  // Events of the active bank run while the other bank is written. When the write ends the
  // events move to the new bank, and the writer waits for the last event of the old bank to leave
  // before it writes that bank.
  task automatic swap_rounds(int unsigned rounds);
    bank_t active;
    active = '0;
    write_model(active, ModeRandom, 1'b1);
    for (int k = 0; k < rounds; k++) begin
      bit written;
      written = 1'b0;
      fork
        begin
          while (!written) begin
            send_event(active, make_features(ModeRandom), draw_gap(k % 2 == 0 ? 0 : 2));
          end
        end
        begin
          while (bank_pending(!active)) bus_idle(1);
          write_model(!active, ModeRandom, 1'b1);
          written = 1'b1;
        end
      join
      active = !active;
    end
    burst(active, ModeRandom, 20, 0);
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
    foreach (events_of_bank[b]) events_of_bank[b] = 0;
    foreach (mix_total[f]) begin
      mix_total[f] = 0;
      mix_seen[f]  = 0;
    end

    @(posedge clk);
    idle(3);
    rst_n <= 1'b1;
    idle(2);

    case (test_name)
      "full_rate": begin
        for (int k = 0; k < 4; k++) begin
          write_model(bank_t'(k % 2), ModeRandom, 1'b1);
          burst(bank_t'(k % 2), ModeRandom, 40, 0);
          drain();
        end
        require("back-to-back events", back_to_back, 100);
        require("leaf indices reached", $countones(leaves_reached), NumLeaves);
      end
      "gaps": begin
        for (int k = 0; k < 4; k++) begin
          write_model(bank_t'(k % 2), ModeRandom, 1'b1);
          burst(bank_t'(k % 2), ModeRandom, 30, k % 2 + 1);
          drain();
        end
        require("back-to-back events", back_to_back, 10);
        require("leaf indices reached", $countones(leaves_reached), NumLeaves);
      end
      "equal": begin
        for (int k = 0; k < 4; k++) begin
          write_model(bank_t'(k % 2), ModeEqual, 1'b0);
          burst(bank_t'(k % 2), ModeEqual, 30, 2);
          drain();
        end
        require("nodes with the feature equal to the threshold", equal_nodes, 1000);
      end
      "index": begin
        for (int k = 0; k < 4; k++) begin
          write_model(bank_t'(k % 2), ModeIndex, 1'b0);
          burst(bank_t'(k % 2), ModeRandom, 30, 2);
          drain();
        end
        require("gathers from feature 0 or 63", edge_indices, 1000);
      end
      "reset": begin
        write_model(1'b0, ModeRandom, 1'b1);
        for (int k = 0; k < 3; k++) begin
          fork
            burst(bank_t'(k % 2), ModeRandom, 40, 2);
            begin
              repeat (20 + rand_below(30)) @(posedge clk);
              reset_pulse(1 + rand_below(4));
            end
          join_any
          disable fork;
          features_valid <= 1'b0;
          // a model write and then an event right after reset
          write_model(bank_t'((k + 1) % 2), ModeRandom, 1'b1);
          burst(bank_t'((k + 1) % 2), ModeRandom, 10, 0);
          drain();
        end
        require("resets in traffic", resets, 3);
      end
      "banks": begin
        for (int k = 0; k < 3; k++) begin
          write_model(1'b0, ModeRandom, 1'b1);
          write_model(1'b1, ModeRandom, 1'b1);
          require_distinct_slices();
          mixed_burst(40, 0, 1'b0, 0);
          mixed_burst(40, 1, 1'b0, 2);
          drain();
        end
        require("back-to-back events with a bank change", bank_changes, 100);
        require("cycles with both banks in the engines", mixed_cycles, 300);
        require("leaf indices reached", $countones(leaves_reached), NumLeaves);
      end
      "write_inactive": begin
        swap_rounds(6);
        require("tree rows written with events of the other bank in flight", rows_in_flight,
                6 * NumTrees);
        require("events of bank 0", events_of_bank[0], 100);
        require("events of bank 1", events_of_bank[1], 100);
      end
      "phase_distinct": begin
        check_mix = 1'b1;
        for (int k = 0; k < 2; k++) begin
          write_distinct_model(1'b0);
          write_distinct_model(1'b1);
          require_distinct_slices();
          mixed_burst(40, 0, 1'b1, 0);
          mixed_burst(20, 1, 1'b1, 2);
          drain();
        end
        require("back-to-back events with a bank change", bank_changes, 60);
        require("cycles with both banks in the engines", mixed_cycles, 200);
        for (int f = 0; f < NumFields; f++) begin
          field_e field;
          field = field_e'(f);
          $display("%s of another slice: %0d of %0d results change", field.name(), mix_seen[f],
                   mix_total[f]);
          if (2 * mix_seen[f] < mix_total[f]) begin
            fail($sformatf("%s of another slice changes too few results", field.name()));
          end
        end
        require("results changed by the leaves of another slice", mix_seen[FieldLeaf],
                mix_total[FieldLeaf]);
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
