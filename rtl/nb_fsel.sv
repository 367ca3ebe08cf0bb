`include "nb_assert.svh"

module nb_fsel
  import nb_pkg::*;
(
    input  logic                                                           clk_i,
    input  logic                                                           rst_ni,
    input  logic                                                           test_mode_i,
    input  logic                                                           fv_valid_i,
    input  bank_t                                                          fv_bank_i,
    input  feature_vec_t                                                   fv_i,
    input  feature_index_t [NumBanks-1:0][SlotCycles-1:0][GatherWidth-1:0] feature_index_i,
    input  node_sel_t      [NumBanks-1:0][SlotCycles-1:0][   NumNodes-1:0] node_sel_i,
    output logic                                                           node_valid_o,
    output phase_t                                                         node_phase_o,
    output bank_t                                                          node_bank_o,
    output feature_t       [NumNodes-1:0]                                  node_x_o
);


  // fanout register
  logic         fanout_clk;
  feature_vec_t feature_q;

  nb_clk_gate u_fanout_gate (
      .clk_i,
      .en_i     (fv_valid_i),
      .test_en_i(test_mode_i),
      .clk_o    (fanout_clk)
  );

  // held for the 4 phases of the event, no reset because nothing reads it before a load
  always_ff @(posedge fanout_clk) begin
    feature_q <= fv_i;
  end

  // fold sequencer
  logic   fanout_valid_d;
  logic   fanout_valid_q;
  phase_t fanout_phase_d;
  phase_t fanout_phase_q;
  bank_t  fanout_bank_d;
  bank_t  fanout_bank_q;

  assign fanout_valid_d = fv_valid_i | (fanout_valid_q & (fanout_phase_q != LastPhase));
  assign fanout_phase_d = fv_valid_i ? '0 : fanout_phase_q + phase_t'(1);
  assign fanout_bank_d  = fv_valid_i ? fv_bank_i : fanout_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fanout_valid_q <= 1'b0;
      fanout_phase_q <= '0;
      fanout_bank_q  <= '0;
    end else begin
      fanout_valid_q <= fanout_valid_d;
      fanout_phase_q <= fanout_phase_d;
      fanout_bank_q  <= fanout_bank_d;
    end
  end

  // gather
  feature_t [GatherWidth-1:0] gather_d;
  feature_t [GatherWidth-1:0] gather_q;
  logic                       gather_valid_q;
  phase_t                     gather_phase_q;
  bank_t                      gather_bank_q;

  always_comb begin
    for (int g = 0; g < GatherWidth; g++) begin
      gather_d[g] = feature_q[feature_index_i[fanout_bank_q][fanout_phase_q][g]];
    end
  end

  always_ff @(posedge clk_i) begin
    gather_q <= gather_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gather_valid_q <= 1'b0;
      gather_phase_q <= '0;
      gather_bank_q  <= '0;
    end else begin
      gather_valid_q <= fanout_valid_q;
      gather_phase_q <= fanout_phase_q;
      gather_bank_q  <= fanout_bank_q;
    end
  end

  // node select
  feature_t [NumNodes-1:0] node_x_d;
  feature_t [NumNodes-1:0] node_x_q;
  logic                    node_valid_q;
  phase_t                  node_phase_q;
  bank_t                   node_bank_q;

  always_comb begin
    for (int n = 0; n < NumNodes; n++) begin
      node_x_d[n] = gather_q[node_sel_i[gather_bank_q][gather_phase_q][n]];
    end
  end

  always_ff @(posedge clk_i) begin
    node_x_q <= node_x_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      node_valid_q <= 1'b0;
      node_phase_q <= '0;
      node_bank_q  <= '0;
    end else begin
      node_valid_q <= gather_valid_q;
      node_phase_q <= gather_phase_q;
      node_bank_q  <= gather_bank_q;
    end
  end

  assign node_valid_o = node_valid_q;
  assign node_phase_o = node_phase_q;
  assign node_bank_o  = node_bank_q;
  assign node_x_o     = node_x_q;

  // checks
  logic fanout_more;

  assign fanout_more = fanout_valid_q && fanout_phase_q != LastPhase;

  `NB_ASSERT_INIT(fold_fits_phase, SlotCycles == (1 << PhaseWidth))
  `NB_ASSERT_KNOWN(fv_valid_known, fv_valid_i)
  `NB_ASSERT(fv_bank_known, fv_valid_i |-> !$isunknown(fv_bank_i))
  `NB_ASSERT_KNOWN(node_valid_known, node_valid_o)
  `NB_ASSERT_NEVER(event_while_busy, fv_valid_i && fanout_more)

  // the gated fanout register holds the event through its fold
  `NB_ASSERT(features_held, fanout_valid_q && fanout_phase_q != '0 |-> $stable(feature_q))
  `NB_ASSERT(bank_held, fanout_valid_q && fanout_phase_q != '0 |-> $stable(fanout_bank_q))

  // every event leaves as one node cycle per phase, in order, with its own bank
  `NB_ASSERT(
      event_leaves_folded,
      fv_valid_i |-> ##LatFsel node_valid_o && node_phase_o == phase_t'(0) ##1 node_valid_o && node_phase_o == phase_t'(1) ##1 node_valid_o && node_phase_o == phase_t'(2) ##1 node_valid_o && node_phase_o == LastPhase)
  `NB_ASSERT(event_keeps_bank, fv_valid_i |-> ##LatFsel node_bank_o == $past(fv_bank_i, LatFsel))
  `NB_ASSERT(fold_starts_from_event, node_valid_o && node_phase_o == '0 |-> $past(fv_valid_i,
                                                                                  LatFsel))
  `NB_ASSERT(fold_without_gaps, node_valid_o && node_phase_o != '0 |-> $past(node_valid_o)
                                && node_phase_o == $past(node_phase_o) + phase_t'(1))

endmodule
