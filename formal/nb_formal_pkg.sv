// reference functions of the datapath, written from the specification
package nb_formal_pkg;
  import nb_pkg::*;

  // serial walk from the root, in which a node sends x <= threshold left
  // The node of a level is its heap offset plus the decisions taken so far, which keeps the
  // indices narrow.
  function automatic leaf_t tree_walk(tree_record_t record, feature_vec_t features);
    logic     [LeafIndexWidth-1:0] index;
    logic     [LeafIndexWidth-1:0] node;
    feature_t                      x;
    logic                          left;
    index = '0;
    for (int level = 0; level < TreeDepth; level++) begin
      node  = LeafIndexWidth'((1 << level) - 1) + index;
      x     = features[record.feature_index[record.node_sel[node]]];
      left  = x <= record.threshold[node];
      index = {index[LeafIndexWidth-2:0], !left};
    end
    return leaf_t'(record.leaf[index]);
  endfunction

  // steps of the same walk on a record taken apart at the bit positions of the interface
  // specification, without the package's record layout
  localparam int unsigned RecordBits = 1024;
  localparam int unsigned SelectBase = 48;
  localparam int unsigned ThresholdBase = 141;
  localparam int unsigned LeafBase = 637;
  localparam int unsigned ClassBase = 1021;

  typedef logic [RecordBits-1:0] record_bits_t;

  typedef logic [30:0] decisions_t;
  typedef logic [LeafIndexWidth-1:0] leaf_index_t;

  // the gathered features x[g]
  function automatic feature_t [7:0] record_gather(record_bits_t record, feature_vec_t features);
    feature_t [7:0] x;
    for (int g = 0; g < 8; g++) begin
      x[g] = features[record[6*g+:6]];
    end
    return x;
  endfunction

  // five levels from the root, each choosing the child its node names
  function automatic leaf_index_t decision_walk(decisions_t left);
    leaf_index_t       path;
    logic        [4:0] node;
    path = '0;
    for (int level = 0; level < 5; level++) begin
      node = 5'((1 << level) - 1) + path;
      path = {path[LeafIndexWidth-2:0], !left[node]};
    end
    return path;
  endfunction

  function automatic leaf_t record_leaf(record_bits_t record, leaf_index_t path);
    logic [11:0] leaf[32];
    for (int m = 0; m < 32; m++) begin
      leaf[m] = record[LeafBase+12*m+:12];
    end
    return leaf_t'(leaf[path]);
  endfunction

  function automatic class_t record_class(record_bits_t record);
    return class_t'(record[ClassBase+:2]);
  endfunction

  // exact sum saturated once to the score range
  function automatic score_t saturate(int signed sum);
    if (sum > ScoreMax) begin
      return score_t'(ScoreMax);
    end
    if (sum < ScoreMin) begin
      return score_t'(ScoreMin);
    end
    return score_t'(sum);
  endfunction

  // raw test of one algorithm, signed
  function automatic logic cut_pass(cut_def_t cut, score_vec_t score);
    logic pass_a;
    logic pass_b;
    pass_a = $signed(score[cut.class_a]) >= $signed(cut.cut_a);
    pass_b = $signed(score[cut.class_b]) >= $signed(cut.cut_b);
    return pass_a && (!cut.use_b || pass_b);
  endfunction

endpackage
