// phase and bank of one fold stage, Stage cycles after the feature vector
module nb_fold_stage_check
  import nb_pkg::*;
#(
    parameter int unsigned Stage = 1
) (
    input logic   clk_i,
    input logic   rst_ni,
    input logic   features_valid_i,
    input bank_t  features_bank_i,
    input logic   stage_valid_i,
    input phase_t stage_phase_i,
    input bank_t  stage_bank_i
);

  localparam int unsigned Window = Stage + SlotCycles;

  logic  [Window-1:1] accept_q;
  bank_t [Window-1:1] bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accept_q <= '0;
    end else begin
      accept_q <= {accept_q[Window-2:1], features_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    bank_q <= {bank_q[Window-2:1], features_bank_i};
  end

`ifdef FV_TREE_FOLD
  always_comb begin
    if (rst_ni) begin
      stage_valid_in_fold : assert (stage_valid_i == |accept_q[Window-1:Stage]);
      for (int p = 0; p < SlotCycles; p++) begin
        if (accept_q[Stage+p]) begin
          assert (stage_phase_i == phase_t'(p));
          assert (stage_bank_i == bank_q[Stage+p]);
        end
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
    .features_valid_i,
    .features_bank_i,
    .stage_valid_i(fanout_stage_q.valid),
    .stage_phase_i(fanout_stage_q.phase),
    .stage_bank_i (fanout_stage_q.bank)
);

bind nb_fsel nb_fold_stage_check #(
    .Stage(2)
) u_gather_check (
    .clk_i,
    .rst_ni,
    .features_valid_i,
    .features_bank_i,
    .stage_valid_i(gather_stage_q.valid),
    .stage_phase_i(gather_stage_q.phase),
    .stage_bank_i (gather_stage_q.bank)
);

bind nb_fsel nb_fold_stage_check #(
    .Stage(3)
) u_node_check (
    .clk_i,
    .rst_ni,
    .features_valid_i,
    .features_bank_i,
    .stage_valid_i(node_stage_q.valid),
    .stage_phase_i(node_stage_q.phase),
    .stage_bank_i (node_stage_q.bank)
);

bind nb_tree_engine nb_fold_stage_check #(
    .Stage(4)
) u_compare_check (
    .clk_i,
    .rst_ni,
    .features_valid_i,
    .features_bank_i,
    .stage_valid_i(compare_stage_q.valid),
    .stage_phase_i(compare_stage_q.phase),
    .stage_bank_i (compare_stage_q.bank)
);

bind nb_tree_engine nb_fold_stage_check #(
    .Stage(5)
) u_leaf_check (
    .clk_i,
    .rst_ni,
    .features_valid_i,
    .features_bank_i,
    .stage_valid_i(leaf_valid_o),
    .stage_phase_i(leaf_phase_o),
    .stage_bank_i (leaf_bank_o)
);
