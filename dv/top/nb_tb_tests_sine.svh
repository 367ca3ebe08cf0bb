// the sine table read back over APB and rewritten in the quiet window of a running block
class nb_sine_tests extends nb_tests;
  localparam int SineOrbit = 800;
  localparam int SineQuiet = 320;
  localparam int SineTargets = 16;

  // the table that the block holds
  bit [15:0] sine_held[SineEntries];

  function new(nb_env env);
    super.new(env);
  endfunction

  task run_sine(string name);
    case (name)
      "sine_readback": sine_readback();
      default: begin
        $display("TEST FAILED: unknown sine test %s", name);
        $fatal(1, "unknown test");
      end
    endcase
  endtask

  function nb_apb_txn transfer(bit write, bit [11:0] addr, bit [31:0] data = 0);
    nb_apb_txn txn = new();
    txn.write = write;
    txn.addr  = addr;
    txn.data  = data;
    txn.strb  = 4'hF;
    return txn;
  endfunction

  // the model's table, for the feature codes of a table that the block does not hold
  function void model_table(bit [15:0] entries[SineEntries]);
    foreach (entries[i]) nbm_reg_write(int'(RegSine) + 4 * i, int'(entries[i]));
  endfunction

  function void sine_check(nb_apb_txn txn, bit [15:0] expected, string what);
    int modelled;
    void'(nbm_reg_read(int'(txn.addr), modelled));
    env.check(!txn.err && txn.rdata == 32'(expected) && modelled == int'(expected), $sformatf(
              "%s: SINE entry %0d read 0x%08h (pslverr %0d), written 0x%04h, the model 0x%04h",
              what,
              (txn.addr - RegSine) / 4,
              txn.rdata,
              txn.err,
              expected,
              modelled
              ));
  endfunction

  // Pairs of transfers back to back, each a write and a read of the given entries. A read of
  // the written entry returns the new value, and the reserved bits of the write are dropped.
  task sine_pairs(int written[$], bit [31:0] values[$], int read_back[$], string what);
    nb_apb_txn        txns    [$];
    bit        [15:0] expected[$];
    foreach (written[k]) begin
      txns.push_back(transfer(1, RegSine + 12'(4 * written[k]), values[k]));
      sine_held[written[k]] = values[k][15:0];
      txns.push_back(transfer(0, RegSine + 12'(4 * read_back[k])));
      expected.push_back(sine_held[read_back[k]]);
    end
    env.wait_apb_idle();
    foreach (txns[i]) env.apb.push(txns[i]);
    wait (txns[txns.size()-1].done);
    foreach (written[k]) begin
      env.check(!txns[2*k].err && txns[2*k+1].start_cycle == txns[2*k].done_cycle + 1, $sformatf(
                "%s: the read of entry %0d is not set up right after the write of entry %0d",
                what,
                read_back[k],
                written[k]
                ));
      sine_check(txns[2*k+1], expected[k], what);
    end
  endtask

  // reads of every entry, the first and the last entry first
  task sine_all(string what);
    nb_apb_txn txns [$];
    int        order[$];
    order = '{0, SineEntries - 1};
    for (int i = 1; i < SineEntries - 1; i++) order.push_back(i);
    foreach (order[k]) txns.push_back(transfer(0, RegSine + 12'(4 * order[k])));
    env.wait_apb_idle();
    foreach (txns[i]) env.apb.push(txns[i]);
    wait (txns[txns.size()-1].done);
    foreach (order[k]) sine_check(txns[k], sine_held[order[k]], what);
  endtask

  // an event whose objects above HT_THRESHOLD give missing HT well inside the 16-bit range
  function bit [1023:0] sine_target(int threshold);
    bit [1023:0] payload;
    for (int i = 0; i < 16; i++) begin
      bit [63:0] object = {env.rng.word(), env.rng.word()};
      if (i % 4 == 3) object[15:0] = 16'(env.rng.below(threshold + 1));
      else object[15:0] = 16'(threshold + 1 + int'(env.rng.below(3000)));
      payload[64*i+:64] = object;
    end
    return payload;
  endfunction

  // a tree whose path compares missing HT x and y against exactly the codes of its target
  function bit [1023:0] sine_tree(bit [1023:0] features, int t);
    bit [1023:0] record;
    int          node;
    record = builder.random_tree();
    record[5:0] = 6'(FeatMhtX);
    record[11:6] = 6'(FeatMhtY);
    node = 0;
    for (int level = 0; level < 5; level++) begin
      int slot = (level + t) % 2;
      int code = int'(features[16*(FeatMhtX+slot)+:16]);
      bit left = env.rng.chance(50) || code == 0;
      record[48+3*node+:3] = 3'(slot);
      record[141+16*node+:16] = 16'(left ? code : code - 1);
      node = left ? 2 * node + 1 : 2 * node + 2;
    end
    record[1022:1021] = 2'(t % 4);
    return record;
  endfunction

  // SINE written and read back over APB while disabled, then rewritten in the quiet window of a
  // running block. Half of the trees sit on the missing HT codes of targets under the first
  // table, half under the second, and the targets are sent in the orbit of their table.
  task sine_readback();
    bit     [  15:0] table_std   [SineEntries];
    bit     [  15:0] table_first [SineEntries];
    bit     [  15:0] table_second[SineEntries];
    bit     [1023:0] targets     [          2] [$];
    bit     [1023:0] codes       [          2] [$];
    bit     [1023:0] trees       [         ];
    bit     [1023:0] features;
    bit     [  63:0] cuts        [         32];
    int              bias        [          4];
    int              written     [          $];
    int              read_back   [          $];
    bit     [  31:0] values      [          $];
    int              threshold;
    int              separated;
    longint          last_write;
    reset_block(0);
    timing(SineOrbit, 0, SineQuiet, 0, LinkEnAll);
    decision_setup(1);
    void'(nbm_reg_read(int'(RegHtThreshold), threshold));

    // reset value, then the usual table and a random one
    foreach (sine_held[i]) sine_held[i] = 0;
    sine_all("SINE after reset");
    env.load_sine();
    foreach (table_std[i])
      table_std[i] = 16'(
          $rtoi($floor(65535.0 * $sin(2.0 * 3.141592653589793 * (4.0 * i + 2.0) / 4096.0) + 0.5)));
    sine_held = table_std;
    sine_all("SINE with the usual table");
    foreach (sine_held[i]) begin
      sine_held[i] = 16'(env.rng.word());
      env.post(RegSine + 12'(4 * i), {16'(env.rng.word()), sine_held[i]});
    end
    env.wait_apb_idle();
    sine_all("SINE after a full write");

    // a write then a read of the same entry, and of a neighbour, at both ends and inside
    written   = '{0, SineEntries - 1, 1, SineEntries - 2, 127, 128};
    read_back = written;
    for (int k = 0; k < 6; k++) begin
      int entry = int'(env.rng.below(SineEntries));
      written.push_back(entry);
      read_back.push_back(entry);
    end
    values.delete();
    foreach (written[k]) values.push_back(env.rng.word());
    sine_pairs(written, values, read_back, "write and read of one entry");
    written   = '{0, SineEntries - 1, 64, 200};
    read_back = '{1, 0, 63, SineEntries - 1};
    values.delete();
    foreach (written[k]) values.push_back(env.rng.word());
    sine_pairs(written, values, read_back, "write and read of another entry");
    sine_all("SINE after the paired writes");
    table_first = sine_held;

    // feature codes of the targets under the table of their orbit
    foreach (table_second[i]) table_second[i] = 16'(env.rng.word());
    for (int k = 0; k < 2; k++) begin
      if (k == 0) model_table(table_first);
      else model_table(table_second);
      for (int j = 0; j < SineTargets; j++) begin
        targets[k].push_back(sine_target(threshold));
        nbm_features(targets[k][j], features);
        codes[k].push_back(features);
      end
    end
    trees = new[env.num_trees];
    for (int t = 0; t < int'(env.num_trees); t++)
      trees[t] = sine_tree(codes[t%2][(t/2)%SineTargets], t);

    // a tree of the first table leaves its target's leaf under the usual table, and one of the
    // second table under the first
    separated = 0;
    for (int t = 0; t < int'(env.num_trees); t++) begin
      bit [1023:0] target = targets[t%2][(t/2)%SineTargets];
      bit [1023:0] own = codes[t%2][(t/2)%SineTargets];
      if (t % 2 == 0) model_table(table_std);
      else model_table(table_first);
      nbm_features(target, features);
      if (nbm_tree_leaf(trees[t], features) != nbm_tree_leaf(trees[t], own)) separated++;
    end
    model_table(table_first);
    $display("%0d of %0d probe trees change their target's leaf with the table", separated,
             env.num_trees);
    env.check(separated * 5 >= int'(env.num_trees) * 4,
              "the probe trees do not separate the sine tables");
    foreach (bias[c]) bias[c] = int'(env.rng.below(2000)) - 1000;
    builder.random_cuts(cuts, 6000);
    env.load_model(builder.assemble(trees, bias, cuts));

    // targets on even slots of orbit k, random events between them
    env.lead = '{1, 0, 2, 0};
    env.send_links = LinkEnAll;
    env.first_slot = SineQuiet;
    env.last_slot = 2 * SineOrbit - 1;
    env.board.keep = 1;
    for (int k = 0; k < 2; k++)
      for (int s = SineQuiet; s < SineOrbit; s += 2)
        env.crafted[k*SineOrbit+s] = targets[k][(s/2)%SineTargets];
    env.start_run(0, 1);
    model_tests.wait_commits(1);

    // the second table in the window of orbit 1, each entry read right after its write
    wait (env.cycle >= slot_cycle(SineOrbit + 4));
    written.delete();
    values.delete();
    for (int i = 0; i < SineEntries; i++) begin
      written.push_back(i);
      values.push_back({16'(env.rng.word()), table_second[i]});
    end
    sine_pairs(written, values, written, "write and read in the quiet window");
    written = '{0, SineEntries - 1, 100};
    values.delete();
    foreach (written[k]) values.push_back({16'(env.rng.word()), table_second[written[k]]});
    sine_pairs(written, values, written, "the ends in the quiet window");
    last_write = env.cycle;
    foreach (table_second[i])
      env.check(sine_held[i] == table_second[i], $sformatf(
                "SINE entry %0d written in the window is not that of the second table", i));
    env.check(last_write + 32 < slot_cycle(SineOrbit + SineQuiet), $sformatf(
              "the last SINE write in cycle %0d is not 32 cycles before the next event", last_write
              ));
    env.stop_run();
    env.drain();
    print_summary();
    env.check(env.errored_read == 0, "errored events in a clean run");
    env.check(env.board.decisions == 2 * (SineOrbit - SineQuiet), $sformatf(
              "%0d decisions, %0d expected", env.board.decisions, 2 * (SineOrbit - SineQuiet)));
    check_latency();
    counters_check();
  endtask
endclass
