`include "nb_assert.svh"

// one file holds every checker of the formal properties, and each checker reads only some
// fields of the records it is given
// verilator lint_off DECLFILENAME
// verilator lint_off UNUSEDSIGNAL

// read to decision, bound into nb_core
module nb_core_sva
  import nb_pkg::*;
#(
    parameter build_e Build = BuildObject
) (
    input logic      clk_i,
    input logic      rst_n,
    input logic      event_read,
    input logic      event_valid,
    input tag_t      event_tag,
    input crossing_t crossing,
    input bank_t     bank,
    input epoch_t    epoch,
    input logic      model_valid,
    input model_wr_t model_wr,
    input logic      features_valid,
    input tag_t      features_tag,
    input logic      leaf_valid,
    input phase_t    leaf_phase,
    input tag_t      leaf_tag,
    input logic      score_valid,
    input tag_t      score_tag,
    input decision_t early
);

  localparam int unsigned Latency = (Build == BuildObject) ? LatencyObj : LatencyTwr;
  localparam int unsigned Flight = Latency - LatLnk + 1;
  localparam int unsigned FvStage = (Build == BuildObject) ? LatFeatObj : LatFeatTwr;
  localparam int unsigned LeafStage = FvStage + LatFsel + LatTree;
  localparam int unsigned ScoreStage = LeafStage + LatFold + LatAcc;

  logic      [  Flight-1:0] read_q;
  crossing_t [  Flight-1:0] crossing_q;
  logic      [    Flight:0] valid_q;
  bank_t     [    Flight:0] bank_q;
  epoch_t    [    Flight:0] epoch_q;
  logic      [NumBanks-1:0] bank_busy;

  nb_core_flight #(
      .Flight(Flight)
  ) u_flight (
      .clk_i,
      .rst_ni       (rst_n),
      .event_read_i   (event_read),
      .crossing_i   (crossing),
      .bank_i       (bank),
      .epoch_i      (epoch),
      .model_valid_i(model_valid),
      .read_o       (read_q),
      .crossing_o   (crossing_q),
      .valid_o      (valid_q),
      .bank_o       (bank_q),
      .epoch_o      (epoch_q),
      .bank_busy_o  (bank_busy),
      .model_busy_o ()
  );

  `NB_ASSERT(ReadToDecisionLatency, early.valid == read_q[Flight-1], clk_i, rst_n)
  `NB_ASSERT(ReadToDecisionCrossing, early.valid |-> early.crossing == crossing_q[Flight-1], clk_i,
             rst_n)
  `NB_ASSERT(ReadToDecisionEpoch, early.valid |-> early.epoch == epoch_q[Flight], clk_i, rst_n)
  `NB_ASSERT(DecisionBankIsEpochBit, early.valid |-> bank_q[Flight] == early.epoch[0], clk_i, rst_n)
  `NB_ASSERT(ModelCauseErrored, early.valid && !valid_q[Flight] |-> early.error, clk_i, rst_n)
  `NB_ASSERT(TagEpochAtRead,
             event_valid |-> event_tag.epoch == epoch_q[1] && event_tag.bank == bank_q[1], clk_i, rst_n)
  `NB_ASSERT(TagModelAtRead, event_valid && !valid_q[1] |-> event_tag.cause.model, clk_i, rst_n)
  `NB_ASSERT(TagNoModelCause,
             event_valid && valid_q[1] && !event_tag.playback |-> !event_tag.cause.model, clk_i, rst_n)
  `NB_ASSERT(TagBankIsEpochBit, event_valid |-> event_tag.bank == event_tag.epoch[0], clk_i, rst_n)
  `NB_ASSERT(NoRowIntoFlightBank, model_wr.valid |-> !bank_busy[model_wr.bank], clk_i, rst_n)

  // stamps at the inputs of nb_tree, nb_acc and nb_dec
  `NB_ASSERT(FvAtStage, features_valid == read_q[FvStage], clk_i, rst_n)
  `NB_ASSERT(
      FvStamp,
      features_valid |-> (features_tag.bank == bank_q[FvStage+1]) && (features_tag.epoch == epoch_q[FvStage+1]),
      clk_i, rst_n)
  `NB_ASSERT(LeafInFold, leaf_valid == |read_q[LeafStage+SlotCycles-1:LeafStage], clk_i, rst_n)
  `NB_ASSERT(
      LeafStamp,
      leaf_valid |-> read_q[LeafStage+leaf_phase] && (leaf_tag.bank == bank_q[LeafStage+leaf_phase+1]) && (leaf_tag.epoch == epoch_q[LeafStage+leaf_phase+1]),
      clk_i, rst_n)
  `NB_ASSERT(ScoreAtStage, score_valid == read_q[ScoreStage], clk_i, rst_n)
  `NB_ASSERT(
      ScoreStamp,
      score_valid |-> (score_tag.bank == bank_q[ScoreStage+1]) && (score_tag.epoch == epoch_q[ScoreStage+1]),
      clk_i, rst_n)

endmodule

// slot numbering, bound into nb_ttc
module nb_ttc_sva
  import nb_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          running,
    input phase_t                        phase,
    input logic                          restart,
    input crossing_t                     crossing,
    input logic      [OrbitLenWidth-1:0] orbit_len
);

  logic      [SlotCycles-1:0] running_q;
  crossing_t [SlotCycles-1:0] crossing_q;
  phase_t                     phase_q;
  crossing_t                  crossing_next;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= '0;
    end else begin
      running_q <= {running_q[SlotCycles-2:0], running};
    end
  end

  always_ff @(posedge clk_i) begin
    crossing_q <= {crossing_q[SlotCycles-2:0], crossing};
    phase_q    <= phase;
  end

  assign crossing_next = (OrbitLenWidth'(crossing_q[SlotCycles-1]) + 1'b1 == orbit_len) ? '0
      : crossing_q[SlotCycles-1] + 1'b1;

  `NB_ASSERT(SlotPhaseSteps, running && running_q[0] |-> phase == phase_q + 1'b1)
  `NB_ASSERT(
      SlotCrossingSteps,
      running && (phase == '0) && (running_q == '1) && !restart |-> crossing == crossing_next)
  `NB_ASSERT(SlotCrossingHeld,
             running && (phase != '0) && running_q[0] |-> crossing == crossing_q[0])
  `NB_ASSERT(RestartAtZero, restart |-> (crossing == '0) && (phase == '0))

endmodule

// phase and bank of a fold stage, Stage cycles after the feature vector
module nb_fold_stage_sva
  import nb_pkg::*;
#(
    parameter int unsigned Stage = 1,
    parameter bit CheckTag = 1'b0
) (
    input logic   clk_i,
    input logic   rst_ni,
    input logic   features_valid_i,
    input bank_t  features_bank_i,
    input tag_t   features_tag_i,
    input logic   stage_valid_i,
    input phase_t stage_phase_i,
    input bank_t  stage_bank_i,
    input tag_t   stage_tag_i
);

  localparam int unsigned Window = Stage + SlotCycles;

  logic   [Window-1:1] accept_q;
  bank_t  [Window-1:1] bank_q;
  tag_t   [Window-1:1] tag_q;
  logic                in_fold;
  phase_t              fold_phase;
  bank_t               fold_bank;
  tag_t                fold_tag;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accept_q <= '0;
    end else begin
      accept_q <= {accept_q[Window-2:1], features_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    bank_q <= {bank_q[Window-2:1], features_bank_i};
    tag_q  <= {tag_q[Window-2:1], features_tag_i};
  end

  always_comb begin
    in_fold    = 1'b0;
    fold_phase = '0;
    fold_bank  = '0;
    fold_tag   = '0;
    for (int p = 0; p < SlotCycles; p++) begin
      if (accept_q[Stage+p]) begin
        in_fold    = 1'b1;
        fold_phase = phase_t'(p);
        fold_bank  = bank_q[Stage+p];
        fold_tag   = tag_q[Stage+p];
      end
    end
  end

  `NB_ASSERT(FoldStageValid, stage_valid_i == in_fold)
  `NB_ASSERT(FoldStagePhase, in_fold |-> stage_phase_i == fold_phase)
  `NB_ASSERT(FoldStageBank, in_fold |-> stage_bank_i == fold_bank)
  `NB_ASSERT(FoldStageTag, in_fold && CheckTag |-> stage_tag_i == fold_tag)

endmodule

// row decode of the model write bus, bound into nb_tree
module nb_tree_decode_sva
  import nb_pkg::*;
#(
    parameter int unsigned NumTrees = 8
) (
    input logic clk_i,
    input logic rst_ni,
    input model_wr_t model_wr_i,
    input logic [NumTrees/SlotCycles-1:0][NumBanks-1:0][SlotCycles-1:0] low_en_q,
    input logic [NumTrees/SlotCycles-1:0][NumBanks-1:0][SlotCycles-1:0] high_en_q,
    input row_data_t row_data_q
);

  localparam int unsigned NumEngines = NumTrees / SlotCycles;

  logic [NumEngines-1:0][NumBanks-1:0][SlotCycles-1:0] low_expect_d;
  logic [NumEngines-1:0][NumBanks-1:0][SlotCycles-1:0] high_expect_d;
  logic [NumEngines-1:0][NumBanks-1:0][SlotCycles-1:0] low_expect_q;
  logic [NumEngines-1:0][NumBanks-1:0][SlotCycles-1:0] high_expect_q;

  // row 2t and 2t+1 of a bank go to engine t mod E, phase t / E of that bank
  always_comb begin
    low_expect_d  = '0;
    high_expect_d = '0;
    for (int t = 0; t < NumTrees; t++) begin
      if (model_wr_i.valid && (model_wr_i.row == row_addr_t'(2 * t))) begin
        low_expect_d[t%NumEngines][model_wr_i.bank][t/NumEngines] = 1'b1;
      end
      if (model_wr_i.valid && (model_wr_i.row == row_addr_t'(2 * t + 1))) begin
        high_expect_d[t%NumEngines][model_wr_i.bank][t/NumEngines] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_expect_q  <= '0;
      high_expect_q <= '0;
    end else begin
      low_expect_q  <= low_expect_d;
      high_expect_q <= high_expect_d;
    end
  end

  `NB_ASSERT(RowsToOwnTree, (low_en_q == low_expect_q) && (high_en_q == high_expect_q))
  `NB_ASSERT(RowDataFollows, model_wr_i.valid |=> row_data_q == $past(model_wr_i.data))

endmodule

// row capture of each bank slot, bound into nb_tree_bank
module nb_tree_bank_sva
  import nb_pkg::*;
(
    input logic                                                    clk_i,
    input logic                                                    rst_ni,
    input row_data_t                                               row_data_i,
    input logic      [NumBanks-1:0][SlotCycles-1:0]                high_en_i,
    input leaf_t     [NumBanks-1:0][SlotCycles-1:0][NumLeaves-1:0] leaf_o,
    input class_t    [NumBanks-1:0][SlotCycles-1:0]                class_o
);

  tree_record_t written;

  assign written = tree_from_rows('0, row_data_i);

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    for (genvar p = 0; p < SlotCycles; p++) begin : g_slot
      `NB_ASSERT(BankTakesRow,
                 high_en_i[b][p] |=> (leaf_o[b][p] == $past(
                     written.leaf
                 )) && (class_o[b][p] == $past(
                     written.class_tag
                 )))
    end
  end

endmodule

// output delay line, bound into nb_dec_delay
module nb_dec_delay_sva
  import nb_pkg::*;
#(
    parameter int unsigned Width = 127
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     valid_i,
    input logic [        Width-1:0] data_i,
    input logic [OutDelayWidth-1:0] distance_i,
    input logic                     valid_o,
    input logic [        Width-1:0] data_o
);

  localparam int unsigned Depth = OutDelayDepth;
  localparam int unsigned HeldWidth = OutDelayWidth + 1;

  // records of the last Depth cycles, none before reset
  logic [Depth-1:0]            history_valid_q;
  logic [Depth-1:0][Width-1:0] history_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_valid_q <= '0;
    end else begin
      history_valid_q <= {history_valid_q[Depth-2:0], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    history_data_q <= {history_data_q[Depth-2:0], data_i};
  end

  // the rule holds once OUT_DELAY has been stable for a whole line, and from reset on
  logic [OutDelayWidth-1:0] distance_q;
  logic [    HeldWidth-1:0] held_q;
  logic                     settled;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= HeldWidth'(Depth);
    end else if (distance_i != distance_q) begin
      held_q <= '0;
    end else if (held_q != HeldWidth'(Depth)) begin
      held_q <= held_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    distance_q <= distance_i;
  end

  assign settled = (held_q == HeldWidth'(Depth)) && (distance_i == distance_q);

  `NB_ASSERT(
      DelayBypass,
      settled && (distance_i == '0) |-> (valid_o == valid_i) && (!valid_o || (data_o == data_i)))
  `NB_ASSERT(
      DelayExact,
      settled && (distance_i != '0) |-> (valid_o == history_valid_q[distance_i-1'b1]) && (!valid_o || (data_o == history_data_q[distance_i-1'b1])))

endmodule

// leaves against a serial walk of the record of the slice's bank and tree, bound into nb_tree
module nb_tree_select_sva
  import nb_pkg::*;
#(
    parameter int unsigned NumTrees = 8
) (
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input feature_vec_t                           features_i,
    input model_wr_t                              model_wr_i,
    input logic                                   leaf_valid_o,
    input phase_t                                 leaf_phase_o,
    input leaf_t        [NumTrees/SlotCycles-1:0] leaf_o,
    input class_t       [NumTrees/SlotCycles-1:0] leaf_class_o,
    input tag_t                                   leaf_tag_o
);

  localparam int unsigned NumEngines = NumTrees / SlotCycles;
  localparam int unsigned Depth = LatFsel + LatTree;
  localparam int unsigned History = Depth + SlotCycles - 1;

  // rows as the banks hold them, which is two edges after the bus, and one cycle older
  localparam int unsigned TreeIndexWidth = RowAddrWidth - 1;

  typedef logic [TreeIndexWidth-1:0] tree_index_t;

  logic                       bus_valid_q;
  model_wr_t                  bus_q;
  logic                       held_valid_q;
  bank_t                      held_bank_q;
  tree_index_t                held_tree_q;
  row_data_t                  low_q         [NumBanks][NumTrees];
  row_data_t                  high_q        [NumBanks][NumTrees];
  logic                       low_written_q [NumBanks][NumTrees];
  logic                       high_written_q[NumBanks][NumTrees];
  tree_record_t               record_q      [NumBanks][NumTrees];
  logic                       record_valid_q[NumBanks][NumTrees];
  feature_vec_t [History-1:0] features_q;
  tree_index_t                bus_tree;
  logic                       tree_row;

  assign bus_tree = bus_q.row[RowAddrWidth-1:1];
  assign tree_row = bus_valid_q && (bus_q.row < row_addr_t'(2 * NumTrees));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bus_valid_q  <= 1'b0;
      held_valid_q <= 1'b0;
      for (int b = 0; b < NumBanks; b++) begin
        for (int t = 0; t < NumTrees; t++) begin
          low_written_q[b][t]  <= 1'b0;
          high_written_q[b][t] <= 1'b0;
          record_valid_q[b][t] <= 1'b0;
        end
      end
    end else begin
      bus_valid_q  <= model_wr_i.valid;
      held_valid_q <= tree_row;
      if (tree_row) begin
        if (bus_q.row[0]) begin
          high_written_q[bus_q.bank][bus_tree] <= 1'b1;
        end else begin
          low_written_q[bus_q.bank][bus_tree] <= 1'b1;
        end
      end
      if (held_valid_q) begin
        record_valid_q[held_bank_q][held_tree_q] <= low_written_q[held_bank_q][held_tree_q]
            && high_written_q[held_bank_q][held_tree_q];
      end
    end
  end

  // one row is written per cycle, so only that tree's record changes
  always_ff @(posedge clk_i) begin
    bus_q       <= model_wr_i;
    held_bank_q <= bus_q.bank;
    held_tree_q <= bus_tree;
    if (tree_row) begin
      if (bus_q.row[0]) begin
        high_q[bus_q.bank][bus_tree] <= bus_q.data;
      end else begin
        low_q[bus_q.bank][bus_tree] <= bus_q.data;
      end
    end
    if (held_valid_q) begin
      record_q[held_bank_q][held_tree_q] <=
          tree_from_rows(low_q[held_bank_q][held_tree_q], high_q[held_bank_q][held_tree_q]);
    end
    features_q <= {features_q[History-2:0], features_i};
  end

  // features of the event that a leaf of phase p belongs to
  feature_vec_t features;

  assign features = features_q[Depth+leaf_phase_o-1];

  for (genvar e = 0; e < NumEngines; e++) begin : g_engine
    int unsigned  tree;
    tree_record_t record;
    logic         known;

    assign tree   = leaf_phase_o * NumEngines + e;
    assign record = record_q[leaf_tag_o.bank][tree];
    assign known  = record_valid_q[leaf_tag_o.bank][tree];

    `NB_ASSERT(LeafFromWalk,
               leaf_valid_o && known |-> leaf_o[e] == nb_formal_pkg::tree_walk(record, features))
    `NB_ASSERT(ClassFromRecord, leaf_valid_o && known |-> leaf_class_o[e] == record.class_tag)
  end

endmodule

// scores against the exact sum with the bias of the event's bank, bound into nb_acc
module nb_acc_select_sva
  import nb_pkg::*;
#(
    parameter build_e Build = BuildObject,
    parameter int unsigned NumTrees = 128
) (
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input logic                                 leaf_valid_i,
    input phase_t                               leaf_phase_i,
    input leaf_t      [NumTrees/SlotCycles-1:0] leaf_i,
    input class_t     [NumTrees/SlotCycles-1:0] leaf_class_i,
    input tag_t                                 leaf_tag_i,
    input model_wr_t                            model_wr_i,
    input logic                                 score_valid_o,
    input score_vec_t                           score_o
);

  localparam int unsigned NumEngines = NumTrees / SlotCycles;
  localparam int unsigned NumScored = (Build == BuildTower) ? 1 : NumClasses;

  // biases as written, taken at the edge at which the banks take them
  score_t [NumBanks-1:0][NumClasses-1:0] bias_q;
  logic   [NumBanks-1:0]                 bias_written_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bias_written_q <= '0;
    end else if (model_wr_i.valid && (model_wr_i.row == row_addr_t'(RowBias))) begin
      bias_written_q[model_wr_i.bank] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (model_wr_i.valid && (model_wr_i.row == row_addr_t'(RowBias))) begin
      for (int c = 0; c < NumClasses; c++) begin
        bias_q[model_wr_i.bank][c] <= score_t'(model_wr_i.data[ScoreWidth*c+:ScoreWidth]);
      end
    end
  end

  // leaves of each class summed exactly, and the bias added a cycle later as the unit does
  int signed contribution  [NumClasses];
  logic      in_valid_q;
  logic      in_first_q;
  logic      in_last_q;
  bank_t     in_bank_q;
  int signed in_sum_q      [NumClasses];
  int signed total_q       [NumClasses];
  logic      total_known_q;

  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      contribution[c] = 0;
      for (int e = 0; e < NumEngines; e++) begin
        if ((c < NumScored) && ((Build == BuildTower) || (leaf_class_i[e] == class_t'(c)))) begin
          contribution[c] = contribution[c] + int'(leaf_i[e]);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= leaf_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    in_first_q <= leaf_phase_i == '0;
    in_last_q  <= leaf_phase_i == phase_t'(SlotCycles - 1);
    in_bank_q  <= leaf_tag_i.bank;
    in_sum_q   <= contribution;
    if (in_valid_q) begin
      for (int c = 0; c < NumClasses; c++) begin
        total_q[c] <= (in_first_q ? int'(bias_q[in_bank_q][c]) : total_q[c]) + in_sum_q[c];
      end
      if (in_first_q) begin
        total_known_q <= bias_written_q[in_bank_q];
      end
    end
  end

  for (genvar c = 0; c < NumClasses; c++) begin : g_class
    if (c < NumScored) begin : g_scored
      `NB_ASSERT(
          ScoreSaturatedOnce,
          score_valid_o && total_known_q |-> score_o[c] == nb_formal_pkg::saturate(total_q[c]))
    end else begin : g_unscored
      `NB_ASSERT(ScoreUnused, score_valid_o |-> score_o[c] == '0)
    end
  end

endmodule

// raw tests with the cuts of the event's bank, and the output register, bound into nb_dec
module nb_dec_select_sva
  import nb_pkg::*;
(
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic                               score_valid_i,
    input score_vec_t                         score_i,
    input tag_t                               score_tag_i,
    input model_wr_t                          model_wr_i,
    input decision_t                          early_d,
    input logic                               delay_valid,
    input logic       [$bits(decision_t)-2:0] delay_record,
    input decision_t                          early_o,
    input algo_vec_t                          raw_o,
    input decision_t                          dec_o
);

  localparam int unsigned NumCutRows = NumAlgos / CutsPerRow;

  cut_def_t  [NumBanks-1:0][NumAlgos-1:0] cut_q;
  algo_vec_t [NumBanks-1:0]               cut_written_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cut_written_q <= '0;
    end else begin
      for (int r = 0; r < NumCutRows; r++) begin
        if (model_wr_i.valid && (model_wr_i.row == row_addr_t'(RowCutBase + r))) begin
          cut_written_q[model_wr_i.bank][CutsPerRow*r+:CutsPerRow] <= '1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int r = 0; r < NumCutRows; r++) begin
      if (model_wr_i.valid && (model_wr_i.row == row_addr_t'(RowCutBase + r))) begin
        for (int s = 0; s < CutsPerRow; s++) begin
          cut_q[model_wr_i.bank][CutsPerRow*r+s] <=
              cut_def_t'(model_wr_i.data[CutSlotWidth*s+:CutSlotWidth]);
        end
      end
    end
  end

  // expected raw vector and the algorithms it is known for, two cycles ahead of the early record
  algo_vec_t expected;
  algo_vec_t [LatDec-1:0] expected_q;
  algo_vec_t [LatDec-1:0] known_q;

  always_comb begin
    for (int a = 0; a < NumAlgos; a++) begin
      expected[a] = nb_formal_pkg::cut_pass(cut_q[score_tag_i.bank][a], score_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      known_q <= '0;
    end else begin
      known_q <= {known_q[LatDec-2:0], score_valid_i ? cut_written_q[score_tag_i.bank] : '0};
    end
  end

  always_ff @(posedge clk_i) begin
    expected_q <= {expected_q[LatDec-2:0], expected};
  end

  `NB_ASSERT(RawFromBank,
             early_o.valid |-> ((raw_o ^ expected_q[LatDec-1]) & known_q[LatDec-1]) == '0)
  `NB_ASSERT(EarlyRegister, early_o.valid == $past(early_d.valid)
             && (!early_o.valid || (early_o == $past(early_d))))
  `NB_ASSERT(OutputRegister, dec_o.valid == $past(delay_valid) && (!dec_o.valid || (dec_o[$bits
             (decision_t)-2:0] == $past(delay_record))))

endmodule

// due vector, prescale counters, word and accept of live and replayed events, bound into nb_dec
module nb_dec_replay_sva
  import nb_pkg::*;
#(
    parameter build_e Build = BuildObject
) (
    input logic                                        clk_i,
    input logic                                        rst_ni,
    input logic                                        score_valid_i,
    input tag_t                                        score_tag_i,
    input logic      [NumAlgos-1:0][PrescaleWidth-1:0] prescale_i,
    input logic      [NumAlgos-1:0]                    prescale_clear_i,
    input logic                                        counter_clear_i,
    input algo_vec_t                                   mask_i,
    input algo_vec_t                                   veto_i,
    input algo_vec_t                                   default_word_i,
    input logic                                        default_accept_i,
    input algo_vec_t                                   playback_due_i,
    input decision_t                                   early_o,
    input algo_vec_t                                   due_o,
    input algo_vec_t                                   raw_o,
    input algo_vec_t                                   pass_o
);

  typedef logic [PrescaleWidth-1:0] count_t;

  localparam int unsigned ClearDelay = enable_clear_delay(Build);

  // the event in the cut stage
  logic      cut_valid_q;
  logic      cut_errored_q;
  logic      cut_playback_q;
  algo_vec_t cut_stored_due_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cut_valid_q <= 1'b0;
    end else begin
      cut_valid_q <= score_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    cut_errored_q    <= score_tag_i.cause != '0;
    cut_playback_q   <= score_tag_i.playback;
    cut_stored_due_q <= playback_due_i;
  end

  // enable clear, after the events read in its strobe cycle
  logic [ClearDelay-1:0] enable_clear_line;

  nb_dec_clear_delay #(
      .Delay(ClearDelay)
  ) u_clear_delay (
      .clk_i,
      .rst_ni,
      .clear_i(counter_clear_i),
      .line_o (enable_clear_line)
  );

  // counters, advanced by live unerrored events on their raw result, which shows at raw_o a
  // cycle after the update, so the count of the current cycle is formed from the last one
  // a PRESCALE write falls before the event in the cut stage of its clear cycle
  count_t    count          [NumAlgos];
  count_t    count_seen     [NumAlgos];
  count_t    count_seen_q   [NumAlgos];
  algo_vec_t due_live;
  algo_vec_t due_live_q;
  logic      update_q;
  logic      enable_clear_q;

  always_comb begin
    for (int a = 0; a < NumAlgos; a++) begin
      if (enable_clear_q) begin
        count[a] = '0;
      end else if (update_q && raw_o[a]) begin
        count[a] = due_live_q[a] ? '0 : count_seen_q[a] + 1'b1;
      end else begin
        count[a] = count_seen_q[a];
      end
      count_seen[a] = prescale_clear_i[a] ? '0 : count[a];
      due_live[a] = (prescale_i[a] != '0)
          && ({1'b0, count_seen[a]} >= ({1'b0, prescale_i[a]} - 1'b1));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_q       <= 1'b0;
      enable_clear_q <= 1'b0;
      for (int a = 0; a < NumAlgos; a++) begin
        count_seen_q[a] <= '0;
      end
    end else begin
      update_q       <= cut_valid_q && !cut_errored_q && !cut_playback_q;
      enable_clear_q <= enable_clear_line[ClearDelay-1];
      for (int a = 0; a < NumAlgos; a++) begin
        count_seen_q[a] <= count_seen[a];
      end
    end
  end

  // due vector and registers of the event in the cut stage
  algo_vec_t due_expected_q;
  algo_vec_t mask_q;
  algo_vec_t veto_q;
  algo_vec_t default_word_q;
  logic      default_accept_q;
  logic      errored_q;

  always_ff @(posedge clk_i) begin
    due_live_q       <= due_live;
    due_expected_q   <= cut_playback_q ? cut_stored_due_q : due_live;
    mask_q           <= mask_i;
    veto_q           <= veto_i;
    default_word_q   <= default_word_i;
    default_accept_q <= default_accept_i;
    errored_q        <= cut_errored_q;
  end

  algo_vec_t word_expected;
  logic      accept_expected;

  assign word_expected   = raw_o & due_o & ~mask_q;
  assign accept_expected = |(word_expected & ~veto_q) && !(|(raw_o & veto_q & ~mask_q));

  `NB_ASSERT(DueFromCounterOrStore, early_o.valid |-> due_o == due_expected_q)
  `NB_ASSERT(PassIsRawAndDue, early_o.valid |-> pass_o == (raw_o & due_o))
  `NB_ASSERT(WordFromDue,
             early_o.valid |-> early_o.word == (errored_q ? default_word_q : word_expected))
  `NB_ASSERT(AcceptFromWord,
             early_o.valid |-> early_o.accept == (errored_q ? default_accept_q : accept_expected))

endmodule

// event and error counts at the register port, bound into nb_csr
module nb_csr_count_sva
  import nb_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    psel,
    input logic                    penable,
    input logic                    pwrite,
    input logic [ApbAddrWidth-1:0] paddr,
    input logic [ApbDataWidth-1:0] prdata,
    input logic                    pready,
    input logic                    pslverr,
    input logic                    event_read,
    input logic                    event_error
);

  localparam logic [ApbAddrWidth-1:0] AddrEventCount = 12'h050;
  localparam logic [ApbAddrWidth-1:0] AddrErrorCount = 12'h054;

  logic [ApbDataWidth-1:0] events_q;
  logic [ApbDataWidth-1:0] errors_q;
  logic                    read_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_q <= '0;
      errors_q <= '0;
    end else begin
      events_q <= events_q + ApbDataWidth'(event_read);
      errors_q <= errors_q + ApbDataWidth'(event_error);
    end
  end

  assign read_done = psel && penable && pready && !pwrite;

  `NB_ASSERT(EventCountRead,
             read_done && (paddr == AddrEventCount) |-> !pslverr && (prdata == events_q))
  `NB_ASSERT(ErrorCountRead,
             read_done && (paddr == AddrErrorCount) |-> !pslverr && (prdata == errors_q))

endmodule

// spy ring hand-over, commands and refusals, bound into nb_spy
// The reference keeps every entry of the ring, so the stream and the playback are compared
// with the captured event at every index, not only at one watched index as in the proof.
module nb_spy_ring_sva
  import nb_pkg::*;
#(
    parameter int unsigned DecisionDelay    = 20,
    parameter int unsigned PlaybackDueDelay = 18
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            running_i,
    input logic                            slot_start_i,
    input logic                            window_open_i,
    input logic                            commit_done_i,
    input logic                            event_read_i,
    input logic                            event_valid_i,
    input payload_t                        event_payload_i,
    input tag_t                            event_tag_i,
    input decision_t                       dec_i,
    input algo_vec_t                       due_i,
    input logic                            reg_setup_i,
    input logic                            reg_req_i,
    input logic                            reg_write_i,
    input logic       [  ApbAddrWidth-1:0] reg_addr_i,
    input logic       [  ApbDataWidth-1:0] reg_wdata_i,
    input logic       [  ApbDataWidth-1:0] reg_rdata_o,
    input logic                            reg_err_o,
    input logic                            arm_go,
    input logic                            stop_go,
    input logic                            read_go,
    input logic                            play_go,
    input logic                            stop_on_error,
    input spy_index_t                      start,
    input spy_count_t                      len,
    input logic                            stopped,
    input logic                            committed,
    input spy_count_t                      count,
    input spy_index_t                      first,
    input logic                            payload_we,
    input logic                            decision_we,
    input logic       [     SpyHalves-1:0] payload_we_q,
    input logic       [     SpyHalves-1:0] decision_we_q,
    input logic                            reading,
    input spy_index_t                      read_index,
    input logic       [      SpyBanks-1:0] read_payload,
    input logic                            read_decision,
    input logic                            playing,
    input spy_index_t                      play_index,
    input logic                            play_read,
    input logic                            playback_valid_o,
    input payload_t                        playback_payload_o,
    input err_cause_t                      playback_cause_o,
    input link_mask_t                      playback_link_err_o,
    input logic                            playback_due_valid_o,
    input algo_vec_t                       playback_due_o,
    input logic       [SpyStreamWidth-1:0] spy_tdata_o,
    input logic                            spy_tlast_o,
    input logic                            spy_tvalid_o,
    input logic                            spy_tready_i
);

  localparam int unsigned PendingStages = DecisionDelay - 1;
  localparam int unsigned EntryBeats = 18;
  localparam int unsigned BeatWidth = 64;
  localparam int unsigned PayloadBeats = PayloadWidth / BeatWidth;

  typedef struct packed {
    crossing_t  crossing;
    err_cause_t cause;
    link_mask_t link_err;
    algo_vec_t  word;
    logic       accept;
    logic       error;
    epoch_t     epoch;
    algo_vec_t  due;
  } entry_t;

  // reference state
  logic                           open_q;
  logic                           read_q;
  logic                           read_open_q;
  logic                           arm_q;
  spy_index_t                     next_q;
  logic                           full_q;
  logic       [PendingStages-1:0] pending_q;
  spy_index_t [PendingStages-1:0] pending_index_q;
  logic                           armed_q;
  logic                           stopped_q;
  logic                           reading_q;
  logic                           playing_q;
  logic                           wait_q;
  spy_index_t                     range_start_q;
  spy_count_t                     range_len_q;
  spy_count_t                     done_q;
  logic       [              4:0] beat_q;
  payload_t                       ring_payload      [SpyEntries];
  entry_t                         ring_entry        [SpyEntries];

  spy_count_t                     ref_count;
  spy_index_t                     ref_first;
  logic                           capture;
  logic                           busy;
  logic                           arm_cmd;
  logic                           stop_cmd;
  logic                           read_cmd;
  logic                           play_cmd;
  logic                           ref_stop_on_error;
  spy_index_t                     ref_start;
  spy_count_t                     ref_len;
  logic                           ref_committed;
  logic                           ref_refused;
  logic       [ ApbDataWidth-1:0] ref_rdata;

  assign ref_count = full_q ? spy_count_t'(SpyEntries) : spy_count_t'(next_q);
  assign ref_first = full_q ? next_q : '0;
  assign capture = read_q && read_open_q && !arm_q && !arm_cmd && event_valid_i
      && !event_tag_i.playback;
  assign busy = reading_q || playing_q;

  function automatic spy_index_t range_index(spy_count_t j);
    logic [SpyCountWidth:0] sum;
    sum = (SpyCountWidth + 1)'(range_start_q) + (SpyCountWidth + 1)'(j);
    if (sum >= (SpyCountWidth + 1)'(ref_count)) begin
      sum = sum - (SpyCountWidth + 1)'(ref_count);
    end
    return ref_first + spy_index_t'(sum);
  endfunction

  function automatic logic in_range(spy_index_t index);
    spy_index_t                   offset;
    logic       [SpyCountWidth:0] position;
    offset = index - ref_first;
    position = (offset >= range_start_q) ? (SpyCountWidth + 1)'(offset - range_start_q)
        : (SpyCountWidth + 1)'(ref_count) - (SpyCountWidth + 1)'(range_start_q)
        + (SpyCountWidth + 1)'(offset);
    return (spy_count_t'(offset) < ref_count) && (position < (SpyCountWidth + 1)'(range_len_q));
  endfunction

  // register rules, judged in the setup cycle
  nb_spy_regs_ref u_regs_ref (
      .clk_i,
      .rst_ni,
      .running_i,
      .commit_done_i,
      .reg_setup_i,
      .reg_req_i,
      .reg_write_i,
      .reg_addr_i,
      .reg_wdata_i,
      .capturing_i    (open_q),
      .stopped_i      (stopped_q),
      .reading_i      (reading_q),
      .playing_i      (playing_q),
      .count_i        (ref_count),
      .first_i        (ref_first),
      .refused_o      (ref_refused),
      .rdata_o        (ref_rdata),
      .arm_o          (arm_cmd),
      .stop_o         (stop_cmd),
      .read_o         (read_cmd),
      .play_o         (play_cmd),
      .stop_on_error_o(ref_stop_on_error),
      .start_o        (ref_start),
      .len_o          (ref_len),
      .committed_o    (ref_committed)
  );

  // capture, every entry of the ring
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q      <= 1'b0;
      read_q      <= 1'b0;
      read_open_q <= 1'b0;
      arm_q       <= 1'b0;
      next_q      <= '0;
      full_q      <= 1'b0;
      pending_q   <= '0;
      armed_q     <= 1'b0;
      stopped_q   <= 1'b0;
    end else begin
      read_q      <= event_read_i;
      read_open_q <= open_q;
      arm_q       <= arm_cmd;
      if (arm_cmd) begin
        open_q    <= 1'b1;
        next_q    <= '0;
        full_q    <= 1'b0;
        pending_q <= '0;
        armed_q   <= 1'b1;
        stopped_q <= 1'b0;
      end else begin
        if (stop_cmd || (capture && ref_stop_on_error && (event_tag_i.cause != '0))) begin
          open_q <= 1'b0;
        end
        if (capture) begin
          next_q <= next_q + 1'b1;
          if (next_q == spy_index_t'(SpyEntries - 1)) begin
            full_q <= 1'b1;
          end
        end
        pending_q <= {pending_q[PendingStages-2:0], capture};
        if (armed_q && !open_q && (pending_q == '0) && !capture) begin
          stopped_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    pending_index_q <= {pending_index_q[PendingStages-2:0], next_q};
    if (rst_ni && capture) begin
      ring_payload[next_q]        <= event_payload_i;
      ring_entry[next_q].crossing <= event_tag_i.crossing;
      ring_entry[next_q].cause    <= event_tag_i.cause;
      ring_entry[next_q].link_err <= event_tag_i.link_err;
    end
    if (rst_ni && pending_q[PendingStages-1] && !arm_cmd) begin
      ring_entry[pending_index_q[PendingStages-1]].word   <= dec_i.word;
      ring_entry[pending_index_q[PendingStages-1]].accept <= dec_i.accept;
      ring_entry[pending_index_q[PendingStages-1]].error  <= dec_i.error;
      ring_entry[pending_index_q[PendingStages-1]].epoch  <= dec_i.epoch;
      ring_entry[pending_index_q[PendingStages-1]].due    <= due_i;
    end
  end

  // readout
  logic transfer;
  entry_t out_entry;
  payload_t out_payload;
  logic [BeatWidth-1:0] expect_beat;

  assign transfer = spy_tvalid_o && spy_tready_i;
  assign out_entry = ring_entry[range_index(done_q)];
  assign out_payload = ring_payload[range_index(done_q)];

  always_comb begin
    expect_beat = '0;
    if (beat_q < 5'(PayloadBeats)) begin
      expect_beat = out_payload[beat_q[3:0]*BeatWidth+:BeatWidth];
    end else if (beat_q == 5'(PayloadBeats)) begin
      expect_beat[11:0]  = out_entry.crossing;
      expect_beat[16]    = out_entry.cause.framing;
      expect_beat[17]    = out_entry.cause.missing;
      expect_beat[18]    = out_entry.cause.misaligned;
      expect_beat[19]    = out_entry.cause.late;
      expect_beat[20]    = out_entry.cause.resync;
      expect_beat[21]    = out_entry.cause.model;
      expect_beat[27:24] = out_entry.link_err;
      expect_beat[39:32] = out_entry.epoch;
      expect_beat[40]    = out_entry.accept;
      expect_beat[41]    = out_entry.error;
    end else begin
      expect_beat = {out_entry.due, out_entry.word};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reading_q <= 1'b0;
      beat_q    <= '0;
    end else if (read_cmd) begin
      reading_q <= 1'b1;
      beat_q    <= '0;
    end else if (transfer) begin
      beat_q <= (beat_q == 5'(EntryBeats - 1)) ? '0 : beat_q + 1'b1;
      if ((beat_q == 5'(EntryBeats - 1)) && (done_q + 1'b1 == range_len_q)) begin
        reading_q <= 1'b0;
      end
    end
  end

  // playback
  logic                             handover;
  logic      [PlaybackDueDelay-1:0] handover_q;
  algo_vec_t [PlaybackDueDelay-1:0] handed_due_q;

  assign handover = playing_q && !wait_q && slot_start_i && !window_open_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      playing_q  <= 1'b0;
      wait_q     <= 1'b0;
      handover_q <= '0;
    end else begin
      handover_q <= {handover_q[PlaybackDueDelay-2:0], handover};
      if (play_cmd) begin
        playing_q <= 1'b1;
        wait_q    <= 1'b1;
      end else begin
        if (slot_start_i) begin
          wait_q <= 1'b0;
        end
        if ((handover && (done_q + 1'b1 == range_len_q)) || stop_cmd || !running_i) begin
          playing_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    handed_due_q <= {handed_due_q[PlaybackDueDelay-2:0], out_entry.due};
  end

  // range of either reader
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      range_start_q <= '0;
      range_len_q   <= '0;
      done_q        <= '0;
    end else if (read_cmd || play_cmd) begin
      range_start_q <= ref_start;
      range_len_q   <= ref_len;
      done_q        <= '0;
    end else if ((transfer && (beat_q == 5'(EntryBeats - 1))) || handover) begin
      done_q <= done_q + 1'b1;
    end
  end

  logic ring_read;

  assign ring_read = (read_payload != '0) || read_decision || play_read;

  // register port
  `NB_ASSERT(SpyRefusal, reg_req_i |-> reg_err_o == ref_refused)
  `NB_ASSERT(SpyReadData, reg_req_i && !reg_write_i |-> reg_rdata_o == ref_rdata)
  `NB_ASSERT(SpyCommands,
             {arm_go, stop_go, read_go, play_go} == {arm_cmd, stop_cmd, read_cmd, play_cmd})
  `NB_ASSERT(SpySettings, {stop_on_error, start, len} == {ref_stop_on_error, ref_start, ref_len})
  `NB_ASSERT(SpyCommitted, committed == ref_committed)

  // capture
  `NB_ASSERT(SpyCount, count == ref_count)
  `NB_ASSERT(SpyFirst, first == ref_first)
  `NB_ASSERT(SpyStopped, stopped == stopped_q)

  // ownership of the ring
  `NB_ASSERT(SpyNoWriteWhileOwned, !((payload_we || decision_we) && busy))
  `NB_ASSERT(SpyNoWriteBesideRead, !(((payload_we_q != '0) || (decision_we_q != '0)) && ring_read))
  `NB_ASSERT(SpyReadInRange, ring_read |-> busy && in_range(reading_q ? read_index : play_index))

  // readout
  `NB_ASSERT(SpyReading, reading == reading_q)
  `NB_ASSERT(SpyStreamInRange, spy_tvalid_o |-> reading_q && (done_q < range_len_q))
  `NB_ASSERT(SpyStreamLast, spy_tvalid_o |-> spy_tlast_o == (beat_q == 5'(EntryBeats - 1)))
  `NB_ASSERT(SpyStreamBeat, spy_tvalid_o |-> spy_tdata_o == expect_beat)

  // playback
  `NB_ASSERT(SpyPlaying, playing == playing_q)
  `NB_ASSERT(SpyHandover, playback_valid_o == handover)
  `NB_ASSERT(SpyPlayRead, play_read |-> (play_index == range_index(done_q
                          )) && (done_q < range_len_q))
  `NB_ASSERT(
      SpyHandoverData,
      handover |-> (playback_payload_o == out_payload) && (playback_cause_o == out_entry.cause) && (playback_link_err_o == out_entry.link_err))
  `NB_ASSERT(SpyDueValid, playback_due_valid_o == handover_q[PlaybackDueDelay-1])
  `NB_ASSERT(SpyDue, playback_due_valid_o |-> playback_due_o == handed_due_q[PlaybackDueDelay-1])

endmodule

bind nb_core nb_core_sva #(
    .Build(Build)
) u_core_sva (
    .clk_i,
    .rst_n(rst_sync_n),
    .event_read,
    .event_valid,
    .event_tag,
    .crossing,
    .bank,
    .epoch,
    .model_valid,
    .model_wr,
    .features_valid,
    .features_tag,
    .leaf_valid,
    .leaf_phase,
    .leaf_tag,
    .score_valid,
    .score_tag,
    .early
);

bind nb_ttc nb_ttc_sva u_ttc_sva (
    .clk_i,
    .rst_ni,
    .running  (running_o),
    .phase    (phase_o),
    .restart  (restart_o),
    .crossing (crossing_o),
    .orbit_len(orbit_len_i)
);

bind nb_tree nb_fold_stage_sva #(
    .Stage   (LatFsel + LatTree),
    .CheckTag(1'b1)
) u_fold_sva (
    .clk_i,
    .rst_ni,
    .features_valid_i,
    .features_bank_i    (features_tag_i.bank),
    .features_tag_i,
    .stage_valid_i(leaf_valid_o),
    .stage_phase_i(leaf_phase_o),
    .stage_bank_i (leaf_tag_o.bank),
    .stage_tag_i  (leaf_tag_o)
);

bind nb_tree nb_tree_decode_sva #(
    .NumTrees(NumTrees)
) u_decode_sva (
    .clk_i,
    .rst_ni,
    .model_wr_i,
    .low_en_q,
    .high_en_q,
    .row_data_q
);

bind nb_fsel nb_fold_stage_sva #(
    .Stage(1)
) u_fanout_sva (
    .clk_i,
    .rst_ni,
    .features_valid_i,
    .features_bank_i,
    .features_tag_i     ('0),
    .stage_valid_i(fanout_stage_q.valid),
    .stage_phase_i(fanout_stage_q.phase),
    .stage_bank_i (fanout_stage_q.bank),
    .stage_tag_i  ('0)
);

bind nb_fsel nb_fold_stage_sva #(
    .Stage(2)
) u_gather_sva (
    .clk_i,
    .rst_ni,
    .features_valid_i,
    .features_bank_i,
    .features_tag_i     ('0),
    .stage_valid_i(gather_stage_q.valid),
    .stage_phase_i(gather_stage_q.phase),
    .stage_bank_i (gather_stage_q.bank),
    .stage_tag_i  ('0)
);

bind nb_fsel nb_fold_stage_sva #(
    .Stage(3)
) u_node_sva (
    .clk_i,
    .rst_ni,
    .features_valid_i,
    .features_bank_i,
    .features_tag_i     ('0),
    .stage_valid_i(node_stage_q.valid),
    .stage_phase_i(node_stage_q.phase),
    .stage_bank_i (node_stage_q.bank),
    .stage_tag_i  ('0)
);

bind nb_tree_engine nb_fold_stage_sva #(
    .Stage(4)
) u_compare_sva (
    .clk_i,
    .rst_ni,
    .features_valid_i,
    .features_bank_i,
    .features_tag_i     ('0),
    .stage_valid_i(compare_stage_q.valid),
    .stage_phase_i(compare_stage_q.phase),
    .stage_bank_i (compare_stage_q.bank),
    .stage_tag_i  ('0)
);

bind nb_tree_engine nb_fold_stage_sva #(
    .Stage(5)
) u_leaf_sva (
    .clk_i,
    .rst_ni,
    .features_valid_i,
    .features_bank_i,
    .features_tag_i     ('0),
    .stage_valid_i(leaf_valid_o),
    .stage_phase_i(leaf_phase_o),
    .stage_bank_i (leaf_bank_o),
    .stage_tag_i  ('0)
);

bind nb_tree_bank nb_tree_bank_sva u_bank_sva (
    .clk_i,
    .rst_ni,
    .row_data_i,
    .high_en_i,
    .leaf_o,
    .class_o
);

bind nb_dec_delay nb_dec_delay_sva #(
    .Width(Width)
) u_delay_sva (
    .clk_i,
    .rst_ni,
    .valid_i,
    .data_i,
    .distance_i,
    .valid_o,
    .data_o
);

bind nb_tree nb_tree_select_sva #(
    .NumTrees(NumTrees)
) u_select_sva (
    .clk_i,
    .rst_ni,
    .features_i,
    .model_wr_i,
    .leaf_valid_o,
    .leaf_phase_o,
    .leaf_o,
    .leaf_class_o,
    .leaf_tag_o
);

bind nb_acc nb_acc_select_sva #(
    .Build   (Build),
    .NumTrees(NumTrees)
) u_select_sva (
    .clk_i,
    .rst_ni,
    .leaf_valid_i,
    .leaf_phase_i,
    .leaf_i,
    .leaf_class_i,
    .leaf_tag_i,
    .model_wr_i,
    .score_valid_o,
    .score_o
);

bind nb_dec nb_dec_select_sva u_select_sva (
    .clk_i,
    .rst_ni,
    .score_valid_i,
    .score_i,
    .score_tag_i,
    .model_wr_i,
    .early_d,
    .delay_valid,
    .delay_record,
    .early_o,
    .raw_o,
    .dec_o
);

bind nb_dec nb_dec_replay_sva #(
    .Build(Build)
) u_replay_sva (
    .clk_i,
    .rst_ni,
    .score_valid_i,
    .score_tag_i,
    .prescale_i,
    .prescale_clear_i,
    .counter_clear_i,
    .mask_i,
    .veto_i,
    .default_word_i,
    .default_accept_i,
    .playback_due_i,
    .early_o,
    .due_o,
    .raw_o,
    .pass_o
);

bind nb_csr nb_csr_count_sva u_count_sva (
    .clk_i,
    .rst_ni,
    .psel       (apb_psel_i),
    .penable    (apb_penable_i),
    .pwrite     (apb_pwrite_i),
    .paddr      (apb_paddr_i),
    .prdata     (apb_prdata_o),
    .pready     (apb_pready_o),
    .pslverr    (apb_pslverr_o),
    .event_read (event_read_i),
    .event_error(event_error_i)
);

bind nb_spy nb_spy_ring_sva #(
    .DecisionDelay   (DecisionDelay),
    .PlaybackDueDelay(PlaybackDueDelay)
) u_ring_sva (
    .clk_i,
    .rst_ni,
    .running_i,
    .slot_start_i,
    .window_open_i,
    .commit_done_i,
    .event_read_i,
    .event_valid_i,
    .event_payload_i,
    .event_tag_i,
    .dec_i,
    .due_i,
    .reg_setup_i,
    .reg_req_i,
    .reg_write_i,
    .reg_addr_i,
    .reg_wdata_i,
    .reg_rdata_o,
    .reg_err_o,
    .arm_go,
    .stop_go,
    .read_go,
    .play_go,
    .stop_on_error,
    .start,
    .len,
    .stopped,
    .committed,
    .count,
    .first,
    .payload_we,
    .decision_we,
    .payload_we_q,
    .decision_we_q,
    .reading,
    .read_index,
    .read_payload,
    .read_decision,
    .playing,
    .play_index,
    .play_read,
    .playback_valid_o,
    .playback_payload_o,
    .playback_cause_o,
    .playback_link_err_o,
    .playback_due_valid_o,
    .playback_due_o,
    .spy_tdata_o,
    .spy_tlast_o,
    .spy_tvalid_o,
    .spy_tready_i
);

// verilator lint_on UNUSEDSIGNAL
// verilator lint_on DECLFILENAME
