module nb_core_check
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

  // cycles from the read to the decision before the output delay
  localparam int unsigned Flight = Latency - LatLnk + 1;

  // cycles from the event record to the inputs of nb_tree, nb_acc and nb_dec
  localparam int unsigned FvStage = (Build == BuildObject) ? LatFeatObj : LatFeatTwr;
  localparam int unsigned LeafStage = FvStage + LatFsel + LatTree;
  localparam int unsigned ScoreStage = LeafStage + LatFold + LatAcc;

  logic      [  Flight-1:0] read_q;
  crossing_t [  Flight-1:0] crossing_q;
  logic      [    Flight:0] valid_q;
  bank_t     [    Flight:0] bank_q;
  epoch_t    [    Flight:0] epoch_q;
  logic      [NumBanks-1:0] bank_busy;
  logic      [NumBanks-1:0] model_busy;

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
      .model_busy_o (model_busy)
  );

  // a row copied beside a model-valid event in flight, and a read of epoch 2 while an event of
  // epoch 1 is still in flight
  logic copied_beside_q;
  logic second_epoch;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      copied_beside_q <= 1'b0;
    end else if (model_wr.valid && (model_busy != '0)) begin
      copied_beside_q <= 1'b1;
    end
  end

  always_comb begin
    second_epoch = 1'b0;
    for (int unsigned k = 1; k < Flight; k++) begin
      if (event_valid && (event_tag.epoch == epoch_t'(2)) && read_q[k] && valid_q[k+1]
          && (epoch_q[k+1] == epoch_t'(1))) begin
        second_epoch = 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
`ifdef FV_CORE_LATENCY
      decision_at_fixed_latency : assert (early.valid == read_q[Flight-1]);
`endif
`ifdef FV_CORE_ORDER
      if (early.valid) begin
        decision_crossing : assert (early.crossing == crossing_q[Flight-1]);
      end
`endif
`ifdef FV_CORE_EPOCH
      if (event_valid) begin
        tag_epoch_at_read : assert (event_tag.epoch == epoch_q[1] && event_tag.bank == bank_q[1]);
        tag_bank_is_epoch_bit : assert (event_tag.bank == event_tag.epoch[0]);
      end
      if (event_valid && !valid_q[1]) begin
        tag_model_at_read : assert (event_tag.cause.model);
      end
      if (event_valid && valid_q[1] && !event_tag.playback) begin
        tag_no_model_cause : assert (!event_tag.cause.model);
      end
      if (early.valid) begin
        decision_epoch : assert (early.epoch == epoch_q[Flight]);
        decision_bank_is_epoch_bit : assert (bank_q[Flight] == early.epoch[0]);
      end
      if (early.valid && !valid_q[Flight]) begin
        decision_model_errored : assert (early.error);
      end
      if (model_wr.valid) begin
        no_row_into_flight_bank : assert (!bank_busy[model_wr.bank]);
      end

      // every unit selects its bank by the stamp the event took at its read
      fv_at_stage : assert (features_valid == read_q[FvStage]);
      if (features_valid) begin
        fv_stamp :
        assert ((features_tag.bank == bank_q[FvStage+1]) && (features_tag.epoch == epoch_q[FvStage+1]));
      end
      for (int unsigned p = 0; p < SlotCycles; p++) begin
        if (read_q[LeafStage+p]) begin
          assert (leaf_valid && (leaf_phase == phase_t'(p)));
          assert ((leaf_tag.bank == bank_q[LeafStage+p+1])
              && (leaf_tag.epoch == epoch_q[LeafStage+p+1]));
        end
      end
      if (leaf_valid) begin
        leaf_in_fold : assert (|read_q[LeafStage+SlotCycles-1:LeafStage]);
      end
      score_at_stage : assert (score_valid == read_q[ScoreStage]);
      if (score_valid) begin
        score_stamp :
        assert ((score_tag.bank == bank_q[ScoreStage+1]) && (score_tag.epoch == epoch_q[ScoreStage+1]));
      end
`endif
`ifdef FV_CORE_REACH
      // The epoch proof is not vacuous: one trace copies a row beside a model-valid event in
      // flight and later reads an event of epoch 2 while one of epoch 1 is in flight. The
      // check is expected to fail, and its counterexample is that trace.
      reach_two_commits_in_traffic : assert (!(copied_beside_q && second_epoch));
`endif
    end
  end

endmodule

bind nb_core nb_core_check #(
    .Build(Build)
) u_core_check (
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

// no tree bank row is written at an edge while a slice of that bank sits in a stage that reads
// the records
module nb_tree_use_check
  import nb_pkg::*;
(
    input logic                rst_ni,
    input logic [NumBanks-1:0] bank_written,
    input logic [NumBanks-1:0] bank_in_use
);

`ifdef FV_CORE_EPOCH
  always_comb begin
    if (rst_ni) begin
      tree_row_beside_use : assert ((bank_written & bank_in_use) == '0);
    end
  end
`endif

endmodule

bind nb_tree nb_tree_use_check u_use_check (
    .rst_ni,
    .bank_written,
    .bank_in_use
);
