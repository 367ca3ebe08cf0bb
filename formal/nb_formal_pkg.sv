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
