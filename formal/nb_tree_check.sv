// phase of one fold stage, Stage cycles after the feature vector
module nb_fold_stage_check
  import nb_pkg::*;
#(
    parameter int unsigned Stage = 1
) (
    input logic   clk_i,
    input logic   rst_ni,
    input logic   fv_valid_i,
    input logic   stage_valid_i,
    input phase_t stage_phase_i
);

  localparam int unsigned Window = Stage + SlotCycles;

  logic [Window-1:1] accept_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accept_q <= '0;
    end else begin
      accept_q <= {accept_q[Window-2:1], fv_valid_i};
    end
  end

`ifdef FV_TREE_FOLD
  always_comb begin
    if (rst_ni) begin
      stage_valid_in_fold : assert (stage_valid_i == |accept_q[Window-1:Stage]);
      for (int p = 0; p < SlotCycles; p++) begin
        if (accept_q[Stage+p]) begin
          assert (stage_phase_i == phase_t'(p));
        end
      end
    end
  end
`endif

endmodule

// leaf and class of each phase come from tree p * E + e
module nb_tree_leaf_check
  import nb_pkg::*;
#(
    parameter int unsigned NumEngines  = 2,
    parameter int unsigned EngineIndex = 0
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input model_wr_t                             model_wr_i,
    input leaf_t     [SlotCycles-1:0][NumLeaves-1:0] leaf,
    input class_t    [SlotCycles-1:0]                class_tag,
    input logic                                  leaf_valid_o,
    input phase_t                                leaf_phase_o,
    input leaf_t                                 leaf_o,
    input class_t                                class_o
);

  function automatic int unsigned tree_of(int unsigned phase);
    return phase * NumEngines + EngineIndex;
  endfunction

  // high rows captured since reset, one cycle late at the leaf register
  logic [SlotCycles-1:0] written_q;
  logic [SlotCycles-1:0] selected_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q  <= '0;
      selected_q <= '0;
    end else begin
      selected_q <= written_q;
      for (int p = 0; p < SlotCycles; p++) begin
        if (model_wr_i.valid && (model_wr_i.row == row_addr_t'(2 * tree_of(p) + 1))) begin
          written_q[p] <= 1'b1;
        end
      end
    end
  end

`ifdef FV_TREE_LEAF
  always_comb begin
    if (rst_ni) begin
      for (int p = 0; p < SlotCycles; p++) begin
        if (written_q[p]) begin
          for (int m = 0; m < NumLeaves; m++) begin
            assert (leaf[p][m] == LeafWidth'(tree_of(p) + 1));
          end
          assert (class_tag[p] == class_t'(tree_of(p)));
        end
      end
      if (leaf_valid_o && selected_q[leaf_phase_o]) begin
        leaf_from_tree : assert (leaf_o == LeafWidth'(tree_of(leaf_phase_o) + 1));
        class_from_tree : assert (class_o == class_t'(tree_of(leaf_phase_o)));
      end
    end
  end
`endif

endmodule

bind nb_fsel nb_fold_stage_check #(
    .Stage(1)
) u_fanout_check (
    .clk_i,
    .rst_ni,
    .fv_valid_i,
    .stage_valid_i(fanout_valid_q),
    .stage_phase_i(fanout_phase_q)
);

bind nb_fsel nb_fold_stage_check #(
    .Stage(2)
) u_gather_check (
    .clk_i,
    .rst_ni,
    .fv_valid_i,
    .stage_valid_i(gather_valid_q),
    .stage_phase_i(gather_phase_q)
);

bind nb_fsel nb_fold_stage_check #(
    .Stage(3)
) u_node_check (
    .clk_i,
    .rst_ni,
    .fv_valid_i,
    .stage_valid_i(node_valid_q),
    .stage_phase_i(node_phase_q)
);

bind nb_tree_engine nb_fold_stage_check #(
    .Stage(4)
) u_compare_check (
    .clk_i,
    .rst_ni,
    .fv_valid_i,
    .stage_valid_i(compare_valid_q),
    .stage_phase_i(compare_phase_q)
);

bind nb_tree_engine nb_fold_stage_check #(
    .Stage(5)
) u_leaf_check (
    .clk_i,
    .rst_ni,
    .fv_valid_i,
    .stage_valid_i(leaf_valid_o),
    .stage_phase_i(leaf_phase_o)
);

bind nb_tree_engine nb_tree_leaf_check #(
    .NumEngines (NumEngines),
    .EngineIndex(EngineIndex)
) u_source_check (
    .clk_i,
    .rst_ni,
    .model_wr_i,
    .leaf,
    .class_tag,
    .leaf_valid_o,
    .leaf_phase_o,
    .leaf_o,
    .class_o
);
