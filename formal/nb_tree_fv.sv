module nb_tree_fv
  import nb_pkg::*;
#(
    parameter  int unsigned NumTrees   = 8,
    localparam int unsigned NumEngines = NumTrees / SlotCycles
) (
    input logic                                        rst_in,
    input logic                                        fv_valid_in,
    input feature_vec_t                                fv_in,
    input tag_t                                        fv_tag_in,
    input model_wr_t                                   model_wr_in,
    input bank_t                                       watch_bank_in,
    input row_data_t    [NumBanks-1:0][2*NumTrees-1:0] model_in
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
  logic features_valid;
  feature_vec_t feature_vector;
  tag_t features_tag;
  model_wr_t model_wr;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    rst_n     <= started_q ? rst_in : 1'b0;
    features_valid  <= fv_valid_in;
    feature_vector        <= fv_in;
    features_tag    <= fv_tag_in;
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

  // one event per slot, as nb_feat delivers them
  logic [SlotCycles-2:0] recent_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recent_q <= '0;
    end else begin
      recent_q <= {recent_q[SlotCycles-3:0], features_valid};
    end
  end

  always_comb begin
    if (rst_n && (recent_q != '0)) begin
      assume_one_event_per_slot : assume (!features_valid);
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
      accept_q <= {accept_q[Window-2:1], features_valid};
    end
  end

  always_ff @(posedge clk) begin
    tag_q <= {tag_q[Window-2:1], features_tag};
  end

`ifdef FV_TREE_WALK
  // fixed but free model contents, chosen in the first cycle, which the bus carries for every
  // tree row of a bank
  localparam int unsigned NumRows = 2 * NumTrees;

  row_data_t [NumBanks-1:0][NumRows-1:0] model_q;

  always_ff @(posedge clk) begin
    if (!started_q) begin
      model_q <= model_in;
    end
  end

  always_comb begin
    if (model_wr.valid && (model_wr.row < row_addr_t'(NumRows))) begin
      assume_row_contents : assume (model_wr.data == model_q[model_wr.bank][model_wr.row]);
    end
  end

  // rows seen on the bus, and in the bank flops one cycle later
  logic [NumBanks-1:0][NumRows-1:0] seen_q;
  logic [NumBanks-1:0][NumRows-1:0] stored_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q   <= '0;
      stored_q <= '0;
    end else begin
      stored_q <= seen_q;
      if (model_wr.valid && (model_wr.row < row_addr_t'(NumRows))) begin
        seen_q[model_wr.bank][model_wr.row] <= 1'b1;
      end
    end
  end

  // features and written rows of each event, from the cycle it entered
  feature_vec_t [Window-1:1] features_q;
  logic [Window-1:1][NumBanks-1:0][NumRows-1:0] ready_q;

  always_ff @(posedge clk) begin
    features_q <= {features_q[Window-2:1], feature_vector};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= '0;
    end else begin
      ready_q <= {ready_q[Window-2:1], seen_q};
    end
  end

  // Each engine is checked at every fold stage against the event that entered the given number
  // of cycles before it and the tree of its phase. Stage 1 is the fanout register, 2 the gather,
  // 3 the node select, 4 the compare and 5 the leaf at the outputs. The walk itself is taken in
  // registered steps beside the stages (gather, node select, compare, then the five levels from
  // the root), so that every comparison with the unit is local to one stage.
  localparam int unsigned NumStages = Depth;

  for (genvar e = 0; e < NumEngines; e++) begin : g_walk
    logic                        [NumStages:1] found;
    phase_t                      [NumStages:1] phase;
    bank_t                       [NumStages:1] bank;
    logic                        [NumStages:1] ready;
    nb_formal_pkg::record_bits_t [NumStages:1] record;
    feature_vec_t                              features;

    for (genvar s = 1; s <= NumStages; s++) begin : g_event
      logic        [NumBanks-1:0][NumRows-1:0] ready_rows;
      int unsigned                             tree;

      always_comb begin
        found[s]   = 1'b0;
        phase[s]   = '0;
        bank[s]    = tag_q[s].bank;
        ready_rows = ready_q[s];
        for (int p = 0; p < SlotCycles; p++) begin
          if (accept_q[s+p]) begin
            found[s]   = 1'b1;
            phase[s]   = phase_t'(p);
            bank[s]    = tag_q[s+p].bank;
            ready_rows = ready_q[s+p];
          end
        end
        tree      = 32'(phase[s]) * NumEngines + e;
        ready[s]  = found[s] && ready_rows[bank[s]][2*tree] && ready_rows[bank[s]][2*tree+1];
        record[s] = {model_q[bank[s]][2*tree+1], model_q[bank[s]][2*tree]};
      end
    end

    // the event's features at the fanout stage
    always_comb begin
      features = features_q[1];
      for (int p = 0; p < SlotCycles; p++) begin
        if (accept_q[1+p]) begin
          features = features_q[1+p];
        end
      end
    end

    // walk, one step per stage
    feature_t                  [GatherWidth-1:0] gathered_q;
    feature_t                  [   NumNodes-1:0] node_x;
    feature_t                  [   NumNodes-1:0] node_x_q;
    nb_formal_pkg::decisions_t                   left;
    nb_formal_pkg::decisions_t                   left_q;
    leaf_t                                       leaf_q;
    class_t                                      class_q;

    always_comb begin
      for (int n = 0; n < NumNodes; n++) begin
        node_x[n] = gathered_q[record[2][nb_formal_pkg::SelectBase+3*n+:3]];
        left[n]   = node_x_q[n] <= record[3][nb_formal_pkg::ThresholdBase+16*n+:16];
      end
    end

    always_ff @(posedge clk) begin
      gathered_q <= nb_formal_pkg::record_gather(record[1], features);
      node_x_q   <= node_x;
      left_q     <= left;
      leaf_q     <= nb_formal_pkg::record_leaf(record[4], nb_formal_pkg::decision_walk(left_q));
      class_q    <= nb_formal_pkg::record_class(record[4]);
    end

    always_comb begin
      if (rst_n && ready[NumStages]) begin
        walk_valid :
        assert (leaf_valid && (leaf_phase == phase[NumStages])
            && (leaf_tag.bank == bank[NumStages]));
        walk_leaf : assert (leaf[e] == leaf_q);
        walk_class : assert (leaf_class[e] == class_q);
      end
    end

    // induction helpers: every stage holds the valid, phase and bank of its event, and the
    // data of the walk step beside it
    `define FV_ENGINE u_tree.g_engine[e].u_engine

    logic   [NumStages:1] stage_valid;
    phase_t [NumStages:1] stage_phase;
    bank_t  [NumStages:1] stage_bank;
    logic   [NumStages:1] tag_valid;

    for (genvar s = 1; s <= NumStages; s++) begin : g_tag_valid
      assign tag_valid[s] = u_tree.stage_q[s-1].valid;
    end

    assign stage_valid = {
      `FV_ENGINE.leaf_valid_o,
      `FV_ENGINE.compare_stage_q.valid,
      `FV_ENGINE.u_fsel.node_stage_q.valid,
      `FV_ENGINE.u_fsel.gather_stage_q.valid,
      `FV_ENGINE.u_fsel.fanout_stage_q.valid
    };
    assign stage_phase = {
      `FV_ENGINE.leaf_phase_o,
      `FV_ENGINE.compare_stage_q.phase,
      `FV_ENGINE.u_fsel.node_stage_q.phase,
      `FV_ENGINE.u_fsel.gather_stage_q.phase,
      `FV_ENGINE.u_fsel.fanout_stage_q.phase
    };
    assign stage_bank = {
      `FV_ENGINE.leaf_bank_o,
      `FV_ENGINE.compare_stage_q.bank,
      `FV_ENGINE.u_fsel.node_stage_q.bank,
      `FV_ENGINE.u_fsel.gather_stage_q.bank,
      `FV_ENGINE.u_fsel.fanout_stage_q.bank
    };

    always_comb begin
      if (rst_n) begin
        helper_stage_valid : assert (stage_valid == found);
        helper_tag_valid : assert (tag_valid == found);
        for (int s = 1; s <= NumStages; s++) begin
          if (found[s]) begin
            assert ((stage_phase[s] == phase[s]) && (stage_bank[s] == bank[s]));
            assert ((u_tree.stage_q[s-1].phase == phase[s])
                && (u_tree.stage_q[s-1].bank == bank[s]));
          end
        end
        if (found[1]) begin
          helper_features : assert (`FV_ENGINE.u_fsel.feature_q == features);
        end
        if (ready[2]) begin
          helper_gather : assert (`FV_ENGINE.u_fsel.gather_q == gathered_q);
        end
        if (ready[3]) begin
          helper_node : assert (`FV_ENGINE.u_fsel.node_x_q == node_x_q);
        end
        if (ready[4]) begin
          helper_compare : assert (`FV_ENGINE.go_left_q == left_q);
        end
      end
    end

    `undef FV_ENGINE

    // induction helpers: the bank flops hold the rows seen, and the row register holds the row
    // on its way to them
    for (genvar b = 0; b < NumBanks; b++) begin : g_bank
      for (genvar p = 0; p < SlotCycles; p++) begin : g_tree
        localparam int unsigned Tree = p * NumEngines + e;

        always_comb begin
          if (rst_n) begin
            if (stored_q[b][2*Tree]) begin
              helper_low :
              assert (
                  u_tree.g_engine[e].u_engine.u_bank.g_bank[b].g_tree[p].low_q
                  == model_q[b][2*Tree]);
            end
            if (stored_q[b][2*Tree+1]) begin
              helper_high :
              assert (
                  u_tree.g_engine[e].u_engine.u_bank.g_bank[b].g_tree[p].high_q
                  == model_q[b][2*Tree+1][RowWidth-2:0]);
            end
            if (seen_q[b][2*Tree] && !stored_q[b][2*Tree]) begin
              helper_low_pending : assert (u_tree.low_en_q[e][b][p]);
            end
            if (seen_q[b][2*Tree+1] && !stored_q[b][2*Tree+1]) begin
              helper_high_pending : assert (u_tree.high_en_q[e][b][p]);
            end
            if (u_tree.low_en_q[e][b][p]) begin
              helper_low_row : assert (u_tree.row_data_q == model_q[b][2*Tree]);
            end
            if (u_tree.high_en_q[e][b][p]) begin
              helper_high_row : assert (u_tree.row_data_q == model_q[b][2*Tree+1]);
            end
          end
        end
      end
    end
  end

  // rows ready for an event in flight are in the bank flops
  always_comb begin
    walk_started : assert (started_q || !rst_n);
    if (rst_n) begin
      helper_recent : assert (recent_q == accept_q[SlotCycles-1:1]);
      for (int k = 1; k + SlotCycles - 1 < Window; k++) begin
        assert ((accept_q[k+:SlotCycles] & (accept_q[k+:SlotCycles] - 1'b1)) == '0);
      end
      helper_stored_seen : assert ((stored_q & ~seen_q) == '0);
      for (int k = 1; k < Window; k++) begin
        assert ((ready_q[k] & ~stored_q) == '0);
      end
    end
  end
`endif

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
    copy_tag      = features_tag;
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
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .engine_rst_ni({NumEngines{rst_n}}),
      .test_mode_i  (1'b0),
      .features_valid_i   (features_valid),
      .features_i         (feature_vector),
      .features_tag_i     (copy_tag),
      .model_wr_i   ('0),
      .leaf_valid_o (copy_valid),
      .leaf_phase_o (copy_phase),
      .leaf_o       (copy_leaf),
      .leaf_class_o (copy_class),
      .leaf_tag_o   (copy_leaf_tag)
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
        assert ((`FV_UNIT.u_fsel.fanout_stage_q.valid == u_tree.stage_q[0].valid)
            && (`FV_UNIT.u_fsel.fanout_stage_q.phase == u_tree.stage_q[0].phase)
            && (`FV_UNIT.u_fsel.fanout_stage_q.bank == u_tree.stage_q[0].bank));
        helper_unit_gather :
        assert ((`FV_UNIT.u_fsel.gather_stage_q.valid == u_tree.stage_q[1].valid)
            && (`FV_UNIT.u_fsel.gather_stage_q.phase == u_tree.stage_q[1].phase)
            && (`FV_UNIT.u_fsel.gather_stage_q.bank == u_tree.stage_q[1].bank));
        helper_unit_node :
        assert ((`FV_UNIT.u_fsel.node_stage_q.valid == u_tree.stage_q[2].valid)
            && (`FV_UNIT.u_fsel.node_stage_q.phase == u_tree.stage_q[2].phase)
            && (`FV_UNIT.u_fsel.node_stage_q.bank == u_tree.stage_q[2].bank));
        helper_unit_compare :
        assert ((`FV_UNIT.compare_stage_q.valid == u_tree.stage_q[3].valid)
            && (`FV_UNIT.compare_stage_q.phase == u_tree.stage_q[3].phase)
            && (`FV_UNIT.compare_stage_q.bank == u_tree.stage_q[3].bank));
        helper_unit_leaf :
        assert ((`FV_UNIT.leaf_stage_q.valid == u_tree.stage_q[4].valid)
            && (`FV_UNIT.leaf_stage_q.phase == u_tree.stage_q[4].phase)
            && (`FV_UNIT.leaf_stage_q.bank == u_tree.stage_q[4].bank));
        helper_fanout :
        assert ((`FV_COPY.u_fsel.fanout_stage_q.valid == `FV_UNIT.u_fsel.fanout_stage_q.valid)
            && (`FV_COPY.u_fsel.fanout_stage_q.phase == `FV_UNIT.u_fsel.fanout_stage_q.phase)
            && (`FV_COPY.u_fsel.fanout_stage_q.bank == '0));
        helper_gather :
        assert ((`FV_COPY.u_fsel.gather_stage_q.valid == `FV_UNIT.u_fsel.gather_stage_q.valid)
            && (`FV_COPY.u_fsel.gather_stage_q.phase == `FV_UNIT.u_fsel.gather_stage_q.phase)
            && (`FV_COPY.u_fsel.gather_stage_q.bank == '0));
        helper_node :
        assert ((`FV_COPY.u_fsel.node_stage_q.valid == `FV_UNIT.u_fsel.node_stage_q.valid)
            && (`FV_COPY.u_fsel.node_stage_q.phase == `FV_UNIT.u_fsel.node_stage_q.phase)
            && (`FV_COPY.u_fsel.node_stage_q.bank == '0));
        helper_compare :
        assert ((`FV_COPY.compare_stage_q.valid == `FV_UNIT.compare_stage_q.valid)
            && (`FV_COPY.compare_stage_q.phase == `FV_UNIT.compare_stage_q.phase)
            && (`FV_COPY.compare_stage_q.bank == '0));
        helper_leaf :
        assert ((`FV_COPY.leaf_stage_q.valid == `FV_UNIT.leaf_stage_q.valid)
            && (`FV_COPY.leaf_stage_q.phase == `FV_UNIT.leaf_stage_q.phase)
            && (`FV_COPY.leaf_stage_q.bank == '0));
        if (`FV_UNIT.u_fsel.fanout_stage_q.valid) begin
          helper_features : assert (`FV_COPY.u_fsel.feature_q == `FV_UNIT.u_fsel.feature_q);
        end
        if (`FV_UNIT.u_fsel.gather_stage_q.valid && (`FV_UNIT.u_fsel.gather_stage_q.bank == watch_bank_q)) begin
          helper_gather_data : assert (`FV_COPY.u_fsel.gather_q == `FV_UNIT.u_fsel.gather_q);
        end
        if (`FV_UNIT.u_fsel.node_stage_q.valid && (`FV_UNIT.u_fsel.node_stage_q.bank == watch_bank_q)) begin
          helper_node_data : assert (`FV_COPY.u_fsel.node_x_q == `FV_UNIT.u_fsel.node_x_q);
        end
        if (`FV_UNIT.compare_stage_q.valid && (`FV_UNIT.compare_stage_q.bank == watch_bank_q)) begin
          helper_compare_data : assert (`FV_COPY.go_left_q == `FV_UNIT.go_left_q);
        end
        if (`FV_UNIT.leaf_stage_q.valid && (`FV_UNIT.leaf_stage_q.bank == watch_bank_q)) begin
          helper_leaf_data :
          assert ((`FV_COPY.leaf_q == `FV_UNIT.leaf_q) && (`FV_COPY.class_q == `FV_UNIT.class_q));
        end
      end
    end

    `undef FV_UNIT
    `undef FV_COPY
  end

  // the tag pipelines agree but for the bank
  logic   [Depth-1:0] tree_tag_valid;
  logic   [Depth-1:0] copy_tag_valid;
  phase_t [Depth-1:0] tree_tag_phase;
  phase_t [Depth-1:0] copy_tag_phase;

  for (genvar k = 0; k < Depth; k++) begin : g_tag_stage
    assign tree_tag_valid[k] = u_tree.stage_q[k].valid;
    assign copy_tag_valid[k] = u_copy.stage_q[k].valid;
    assign tree_tag_phase[k] = u_tree.stage_q[k].phase;
    assign copy_tag_phase[k] = u_copy.stage_q[k].phase;
  end

  always_comb begin
    helper_started : assert (started_q || !rst_n);
    if (rst_n) begin
      helper_tag_valid : assert (copy_tag_valid == tree_tag_valid);
      helper_tag_phase : assert (copy_tag_phase == tree_tag_phase);
      for (int k = 0; k < Depth; k++) begin
        if (u_tree.stage_q[k].valid) begin
          assert (u_copy.stage_q[k].bank == '0);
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
