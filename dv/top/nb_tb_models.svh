// hand-built ensembles for the directed cases
class nb_model_builder;
  nb_rng                rng;
  int unsigned          num_trees;
  bit          [1023:0] work;

  function new(nb_rng rng, int unsigned num_trees);
    this.rng = rng;
    this.num_trees = num_trees;
  endfunction

  function bit [1023:0] random_tree();
    bit [1023:0] record;
    for (int w = 0; w < 32; w++) record[32*w+:32] = rng.word();
    for (int g = 0; g < 8; g++) record[6*g+:6] = 6'(rng.below(48));
    return record;
  endfunction

  function void set_node(int node, int slot, int threshold);
    work[48+3*node+:3] = 3'(slot);
    work[141+16*node+:16] = 16'(threshold);
  endfunction

  function void set_leaf(int leaf, int value);
    work[637+12*leaf+:12] = 12'(value);
  endfunction

  function void set_class(int class_index);
    work[1022:1021] = 2'(class_index);
  endfunction

  function bit [63:0] cut(int cut_a, int class_a, bit use_b, int cut_b, int class_b);
    bit [63:0] value;
    value = 0;
    value[17:0] = 18'(cut_a);
    value[19:18] = 2'(class_a);
    value[37:20] = 18'(cut_b);
    value[39:38] = 2'(class_b);
    value[40] = use_b;
    return value;
  endfunction

  function nb_ensemble assemble(bit [1023:0] trees[], int bias[4], bit [63:0] cuts[32]);
    nb_ensemble model = new();
    row_t row;
    for (int t = 0; t < int'(num_trees); t++) begin
      model.add(2 * t, trees[t][511:0]);
      model.add(2 * t + 1, trees[t][1023:512]);
    end
    row = 0;
    for (int c = 0; c < 4; c++) row[18*c+:18] = 18'(bias[c]);
    model.add(RowBias, row);
    for (int r = 0; r < 4; r++) begin
      row = 0;
      for (int a = 0; a < 8; a++) row[64*a+:64] = cuts[8*r+a];
      model.add(RowCutBase + r, row);
    end
    return model;
  endfunction

  function void random_cuts(ref bit [63:0] cuts[32], input int spread);
    foreach (cuts[a]) begin
      int cut_a = int'(rng.below(2 * spread)) - spread;
      int class_a = rng.below(4);
      bit use_b = rng.chance(30);
      int cut_b = int'(rng.below(2 * spread)) - spread;
      int class_b = rng.below(4);
      cuts[a] = cut(cut_a, class_a, use_b, cut_b, class_b);
    end
  endfunction

  // Each tree sits on the feature values of one target event: its path nodes compare a feature
  // against exactly its value (goes left) or its value minus one (goes right), so an error of
  // one code in a feature changes the leaf.
  function nb_ensemble probe(bit [1023:0] features[$]);
    bit [1023:0] trees     [];
    int          bias      [4 ];
    bit [  63:0] cuts      [32];
    int          path_left [5 ] = '{0, 1, 4, 9, 20};
    int          path_right[5 ] = '{0, 2, 5, 12, 25};
    trees = new[num_trees];
    for (int t = 0; t < int'(num_trees); t++) begin
      int target;
      int group;
      bit start_left;
      work   = random_tree();
      target = t % features.size();
      group  = t / features.size();
      for (int g = 0; g < 8; g++) work[6*g+:6] = 6'((group * 8 + g * 5 + t) % 48);
      if (group % 4 == 3) work[6*7+:6] = 6'(48 + group % 16);
      start_left = (t / features.size()) % 2 == 0;
      for (int j = 0; j < 5; j++) begin
        int node;
        int slot;
        int value;
        bit go_left;
        node = start_left ? path_left[j] : path_right[j];
        go_left = start_left ? (j % 2 == 0) : (j % 2 == 1);
        slot = (j + t) % 8;
        value = int'(features[target][16*int'(work[6*slot+:6])+:16]);
        if (!go_left) value = value == 0 ? 0 : value - 1;
        set_node(node, slot, value);
      end
      set_class(t % 4);
      trees[t] = work;
    end
    foreach (bias[c]) bias[c] = int'(rng.below(2000)) - 1000;
    random_cuts(cuts, 6000);
    return assemble(trees, bias, cuts);
  endfunction

  // class 0 sums back into range, class 1 saturates high, class 2 low, class 3 is a bare bias
  function nb_ensemble saturation();
    bit [1023:0] trees   [];
    int          bias    [4 ];
    bit [  63:0] cuts    [32];
    int          quarter;
    int          start;
    trees   = new[num_trees];
    quarter = num_trees / 4;
    // Class 0 must pass the high rail after its positive quarter of trees (phase 0) and end in
    // range, so a small build starts it closer to the rail.
    start   = 132072 - 2047 * quarter;
    if (start < 100000) start = 100000;
    for (int t = 0; t < int'(num_trees); t++) begin
      int value;
      int class_index;
      work = random_tree();
      if (t < quarter) begin
        class_index = 0;
        value = 2047;
      end else if (t < 2 * quarter) begin
        class_index = 0;
        value = -2048;
      end else if (t < 3 * quarter) begin
        class_index = 1;
        value = 2047;
      end else begin
        class_index = 2;
        value = -2048;
      end
      for (int m = 0; m < 32; m++) set_leaf(m, value);
      set_class(class_index);
      trees[t] = work;
    end
    bias = '{start, 131071, -131067, 131071};
    random_cuts(cuts, 131072);
    cuts[0] = cut(131071, 1, 0, 0, 0);
    cuts[1] = cut(-131072, 2, 1, 131071, 3);
    cuts[2] = cut(start - quarter, 0, 1, start + 1 - quarter, 0);
    cuts[3] = cut(start - quarter, 0, 0, 0, 0);
    cuts[4] = cut(-131071, 2, 0, 0, 0);
    return assemble(trees, bias, cuts);
  endfunction

  // tower build: half the trees and the bias sit on one rail, the other half decide whether the
  // sum clamps
  function nb_ensemble rail(bit high);
    bit [1023:0] trees[];
    int          bias [4 ];
    bit [  63:0] cuts [32];
    int          leaf;
    trees = new[num_trees];
    leaf  = high ? 2047 : -2048;
    for (int t = 0; t < int'(num_trees); t++) begin
      work = random_tree();
      if (t < int'(num_trees) / 2) for (int m = 0; m < 32; m++) set_leaf(m, leaf);
      set_class(t % 4);
      trees[t] = work;
    end
    // the bias stands in for the fixed trees that a build below 128 trees lacks
    bias = '{(64 - int'(num_trees) / 2) * leaf, 0, 0, 0};
    random_cuts(cuts, 131072);
    cuts[0] = cut(131071, 0, 0, 0, 0);
    cuts[1] = cut(-131071, 0, 0, 0, 0);
    cuts[2] = cut(high ? 131000 : -131072, 0, 1, high ? 131071 : -131000, 0);
    return assemble(trees, bias, cuts);
  endfunction
endclass
