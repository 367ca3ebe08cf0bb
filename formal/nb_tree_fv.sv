module nb_tree_fv
  import nb_pkg::*;
#(
    parameter  int unsigned NumTrees   = 8,
    localparam int unsigned NumEngines = NumTrees / SlotCycles
) (
    input logic         rst_in,
    input logic         fv_valid_in,
    input feature_vec_t fv_in,
    input tag_t         fv_tag_in,
    input model_wr_t    model_wr_in,
    input bank_t        watch_bank_in
);

  // one clock edge every two solver steps
  (* gclk *)logic formal_clk;
  logic clk = 1'b0;

  always_ff @(posedge formal_clk) begin
    clk <= !clk;
  end

  // inputs change after a rising edge only, as if driven by flops
  logic rst_n = 1'b0;
  logic started_q = 1'b0;
  logic fv_valid;
  feature_vec_t fv;
  tag_t fv_tag;
  model_wr_t model_wr;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    rst_n     <= started_q ? rst_in : 1'b0;
    fv_valid  <= fv_valid_in;
    fv        <= fv_in;
    fv_tag    <= fv_tag_in;
    model_wr  <= model_wr_in;
  end

  logic                    leaf_valid;
  phase_t                  leaf_phase;
  leaf_t  [NumEngines-1:0] leaf;
  class_t [NumEngines-1:0] leaf_class;
  tag_t                    leaf_tag;

  nb_tree #(
      .NumTrees(NumTrees)
  ) u_tree (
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

  // one event per slot, as nb_feat delivers them
  logic [SlotCycles-2:0] recent_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recent_q <= '0;
    end else begin
      recent_q <= {recent_q[SlotCycles-3:0], fv_valid};
    end
  end

  always_comb begin
    if (rst_n && (recent_q != '0)) begin
      assume_one_event_per_slot : assume (!fv_valid);
    end
  end

`ifdef FV_TREE_LEAF
  // every tree record carries a leaf code and class of its own tree number and bank
  function automatic leaf_t leaf_code(int unsigned tree, int unsigned bank);
    return LeafWidth'(2 * tree + bank + 1);
  endfunction

  function automatic class_t class_code(int unsigned tree, int unsigned bank);
    return class_t'(tree + bank);
  endfunction

  tree_record_t high_record;

  assign high_record = tree_from_rows('0, model_wr.data);

  for (genvar b = 0; b < NumBanks; b++) begin : g_code_bank
    for (genvar t = 0; t < NumTrees; t++) begin : g_code
      always_comb begin
        if (model_wr.valid && (model_wr.bank == bank_t'(b)) &&
            (model_wr.row == row_addr_t'(2 * t + 1))) begin
          for (int m = 0; m < NumLeaves; m++) begin
            assume (high_record.leaf[m] == leaf_code(t, b));
          end
          assume_class_code : assume (high_record.class_tag == class_code(t, b));
        end
      end
    end
  end

  // high rows seen on the bus, in the bank flops one cycle later, and at the leaf register
  logic [NumBanks-1:0][NumTrees-1:0] written_q;
  logic [NumBanks-1:0][NumTrees-1:0] stored_q;
  logic [NumBanks-1:0][NumTrees-1:0] selected_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q  <= '0;
      stored_q   <= '0;
      selected_q <= '0;
    end else begin
      stored_q   <= written_q;
      selected_q <= stored_q;
      for (int b = 0; b < NumBanks; b++) begin
        for (int t = 0; t < NumTrees; t++) begin
          if (model_wr.valid && (model_wr.bank == bank_t'(b)) &&
              (model_wr.row == row_addr_t'(2 * t + 1))) begin
            written_q[b][t] <= 1'b1;
          end
        end
      end
    end
  end

  // The row register in front of the banks holds the code of the row it writes, and a row seen
  // on the bus but not yet in the bank waits in that register. Both keep the proof inductive.
  tree_record_t row_record;

  assign row_record = tree_from_rows('0, u_tree.row_data_q);

  for (genvar e = 0; e < NumEngines; e++) begin : g_leaf_check
    logic   leaf_valid_e;
    phase_t leaf_phase_e;
    bank_t  leaf_bank_e;

    assign leaf_valid_e = u_tree.g_engine[e].u_engine.leaf_valid_o;
    assign leaf_phase_e = u_tree.g_engine[e].u_engine.leaf_phase_o;
    assign leaf_bank_e  = u_tree.g_engine[e].u_engine.leaf_bank_o;

    always_comb begin
      if (rst_n) begin
        for (int b = 0; b < NumBanks; b++) begin
          for (int p = 0; p < SlotCycles; p++) begin
            if (u_tree.high_en_q[e][b][p]) begin
              for (int m = 0; m < NumLeaves; m++) begin
                assert (row_record.leaf[m] == leaf_code(p * NumEngines + e, b));
              end
              assert (row_record.class_tag == class_code(p * NumEngines + e, b));
            end
            if (written_q[b][p*NumEngines+e] && !stored_q[b][p*NumEngines+e]) begin
              assert (u_tree.high_en_q[e][b][p]);
            end
            if (stored_q[b][p*NumEngines+e]) begin
              for (int m = 0; m < NumLeaves; m++) begin
                assert (u_tree.g_engine[e].u_engine.leaf[b][p][m] ==
                        leaf_code(p * NumEngines + e, b));
              end
              assert (u_tree.g_engine[e].u_engine.class_tag[b][p] == class_code(
                  p * NumEngines + e, b
              ));
            end
          end
        end
        if (leaf_valid_e && selected_q[leaf_bank_e][leaf_phase_e*NumEngines+e]) begin
          leaf_from_tree :
          assert (leaf[e] == leaf_code(leaf_phase_e * NumEngines + e, leaf_bank_e));
          class_from_tree :
          assert (leaf_class[e] == class_code(leaf_phase_e * NumEngines + e, leaf_bank_e));
        end
      end
    end
  end
`endif

  // fold order at the outputs
  localparam int unsigned Depth = LatFsel + LatTree;
  localparam int unsigned Window = Depth + SlotCycles;

  logic [Window-1:1] accept_q;
  tag_t [Window-1:1] tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_q <= '0;
    end else begin
      accept_q <= {accept_q[Window-2:1], fv_valid};
    end
  end

  always_ff @(posedge clk) begin
    tag_q <= {tag_q[Window-2:1], fv_tag};
  end

`ifdef FV_TREE_SELECT
  // A copy of the unit is given only bank 0 events, and its bank 0 holds what the watched bank
  // of the unit holds. Every event of the watched bank must leave both alike.
  bank_t watch_bank_q;
  tag_t  copy_tag;

  always_ff @(posedge clk) begin
    if (!started_q) begin
      watch_bank_q <= watch_bank_in;
    end
  end

  always_comb begin
    copy_tag      = fv_tag;
    copy_tag.bank = '0;
  end

  logic                    copy_valid;
  phase_t                  copy_phase;
  leaf_t  [NumEngines-1:0] copy_leaf;
  class_t [NumEngines-1:0] copy_class;
  tag_t                    copy_leaf_tag;

  nb_tree #(
      .NumTrees(NumTrees)
  ) u_copy (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .fv_valid_i  (fv_valid),
      .fv_i        (fv),
      .fv_tag_i    (copy_tag),
      .model_wr_i  ('0),
      .leaf_valid_o(copy_valid),
      .leaf_phase_o(copy_phase),
      .leaf_o      (copy_leaf),
      .leaf_class_o(copy_class),
      .leaf_tag_o  (copy_leaf_tag)
  );

  // the bank flops of both instances are cut
  for (genvar e = 0; e < NumEngines; e++) begin : g_select
    `define FV_UNIT u_tree.g_engine[e].u_engine
    `define FV_COPY u_copy.g_engine[e].u_engine

    always_comb begin
      assume_same_bank :
      assume ((`FV_UNIT.feature_index[watch_bank_q] == `FV_COPY.feature_index[0])
          && (`FV_UNIT.node_sel[watch_bank_q] == `FV_COPY.node_sel[0])
          && (`FV_UNIT.threshold[watch_bank_q] == `FV_COPY.threshold[0])
          && (`FV_UNIT.leaf[watch_bank_q] == `FV_COPY.leaf[0])
          && (`FV_UNIT.class_tag[watch_bank_q] == `FV_COPY.class_tag[0]));
    end

    always_comb begin
      if (rst_n && leaf_valid && (leaf_tag.bank == watch_bank_q)) begin
        select_leaf : assert (leaf[e] == copy_leaf[e]);
        select_class : assert (leaf_class[e] == copy_class[e]);
      end
    end

    // induction helpers: every stage holding a slice of the watched bank agrees
    always_comb begin
      if (rst_n) begin
        helper_unit_fanout :
        assert ((`FV_UNIT.u_fsel.fanout_valid_q == u_tree.stage_valid_q[0])
            && (`FV_UNIT.u_fsel.fanout_phase_q == u_tree.stage_phase_q[0])
            && (`FV_UNIT.u_fsel.fanout_bank_q == u_tree.stage_tag_q[0].bank));
        helper_unit_gather :
        assert ((`FV_UNIT.u_fsel.gather_valid_q == u_tree.stage_valid_q[1])
            && (`FV_UNIT.u_fsel.gather_phase_q == u_tree.stage_phase_q[1])
            && (`FV_UNIT.u_fsel.gather_bank_q == u_tree.stage_tag_q[1].bank));
        helper_unit_node :
        assert ((`FV_UNIT.u_fsel.node_valid_q == u_tree.stage_valid_q[2])
            && (`FV_UNIT.u_fsel.node_phase_q == u_tree.stage_phase_q[2])
            && (`FV_UNIT.u_fsel.node_bank_q == u_tree.stage_tag_q[2].bank));
        helper_unit_compare :
        assert ((`FV_UNIT.compare_valid_q == u_tree.stage_valid_q[3])
            && (`FV_UNIT.compare_phase_q == u_tree.stage_phase_q[3])
            && (`FV_UNIT.compare_bank_q == u_tree.stage_tag_q[3].bank));
        helper_unit_leaf :
        assert ((`FV_UNIT.leaf_valid_q == u_tree.stage_valid_q[4])
            && (`FV_UNIT.leaf_phase_q == u_tree.stage_phase_q[4])
            && (`FV_UNIT.leaf_bank_q == u_tree.stage_tag_q[4].bank));
        helper_fanout :
        assert ((`FV_COPY.u_fsel.fanout_valid_q == `FV_UNIT.u_fsel.fanout_valid_q)
            && (`FV_COPY.u_fsel.fanout_phase_q == `FV_UNIT.u_fsel.fanout_phase_q)
            && (`FV_COPY.u_fsel.fanout_bank_q == '0));
        helper_gather :
        assert ((`FV_COPY.u_fsel.gather_valid_q == `FV_UNIT.u_fsel.gather_valid_q)
            && (`FV_COPY.u_fsel.gather_phase_q == `FV_UNIT.u_fsel.gather_phase_q)
            && (`FV_COPY.u_fsel.gather_bank_q == '0));
        helper_node :
        assert ((`FV_COPY.u_fsel.node_valid_q == `FV_UNIT.u_fsel.node_valid_q)
            && (`FV_COPY.u_fsel.node_phase_q == `FV_UNIT.u_fsel.node_phase_q)
            && (`FV_COPY.u_fsel.node_bank_q == '0));
        helper_compare :
        assert ((`FV_COPY.compare_valid_q == `FV_UNIT.compare_valid_q)
            && (`FV_COPY.compare_phase_q == `FV_UNIT.compare_phase_q)
            && (`FV_COPY.compare_bank_q == '0));
        helper_leaf :
        assert ((`FV_COPY.leaf_valid_q == `FV_UNIT.leaf_valid_q)
            && (`FV_COPY.leaf_phase_q == `FV_UNIT.leaf_phase_q)
            && (`FV_COPY.leaf_bank_q == '0));
        if (`FV_UNIT.u_fsel.fanout_valid_q) begin
          helper_features : assert (`FV_COPY.u_fsel.feature_q == `FV_UNIT.u_fsel.feature_q);
        end
        if (`FV_UNIT.u_fsel.gather_valid_q && (`FV_UNIT.u_fsel.gather_bank_q == watch_bank_q)) begin
          helper_gather_data : assert (`FV_COPY.u_fsel.gather_q == `FV_UNIT.u_fsel.gather_q);
        end
        if (`FV_UNIT.u_fsel.node_valid_q && (`FV_UNIT.u_fsel.node_bank_q == watch_bank_q)) begin
          helper_node_data : assert (`FV_COPY.u_fsel.node_x_q == `FV_UNIT.u_fsel.node_x_q);
        end
        if (`FV_UNIT.compare_valid_q && (`FV_UNIT.compare_bank_q == watch_bank_q)) begin
          helper_compare_data : assert (`FV_COPY.go_left_q == `FV_UNIT.go_left_q);
        end
        if (`FV_UNIT.leaf_valid_q && (`FV_UNIT.leaf_bank_q == watch_bank_q)) begin
          helper_leaf_data :
          assert ((`FV_COPY.leaf_q == `FV_UNIT.leaf_q) && (`FV_COPY.class_q == `FV_UNIT.class_q));
        end
      end
    end

    `undef FV_UNIT
    `undef FV_COPY
  end

  // the tag pipelines agree but for the bank
  always_comb begin
    helper_started : assert (started_q || !rst_n);
    if (rst_n) begin
      helper_tag_valid : assert (u_copy.stage_valid_q == u_tree.stage_valid_q);
      helper_tag_phase : assert (u_copy.stage_phase_q == u_tree.stage_phase_q);
      for (int k = 0; k < Depth; k++) begin
        if (u_tree.stage_valid_q[k]) begin
          assert (u_copy.stage_tag_q[k].bank == '0);
          assert (u_copy.stage_tag_q[k].epoch == u_tree.stage_tag_q[k].epoch);
        end
      end
    end
  end
`endif


`ifdef FV_TREE_FOLD
  always_comb begin
    if (rst_n) begin
      leaf_valid_in_fold : assert (leaf_valid == |accept_q[Window-1:Depth]);
      for (int p = 0; p < SlotCycles; p++) begin
        if (accept_q[Depth+p]) begin
          assert (leaf_phase == phase_t'(p));
          assert (leaf_tag == tag_q[Depth+p]);
        end
      end
    end
  end
`endif

endmodule
