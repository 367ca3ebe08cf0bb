`include "nb_assert.svh"

module nb_tree
  import nb_pkg::*;
#(
    parameter  int unsigned NumTrees   = 128,
    localparam int unsigned NumEngines = NumTrees / SlotCycles
) (
    input  logic                          clk_i,
    // disable iff samples the reset, which verilator takes for a synchronous use
    // verilator lint_off SYNCASYNCNET
    input  logic                          rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                          fv_valid_i,
    input  feature_vec_t                  fv_i,
    input  tag_t                          fv_tag_i,
    input  model_wr_t                     model_wr_i,
    output logic                          leaf_valid_o,
    output phase_t                        leaf_phase_o,
    output leaf_t        [NumEngines-1:0] leaf_o,
    output class_t       [NumEngines-1:0] leaf_class_o,
    output tag_t                          leaf_tag_o
);

  localparam int unsigned Depth = LatFsel + LatTree;
  localparam phase_t LastPhase = phase_t'(SlotCycles - 1);

  // engines
  logic   [NumEngines-1:0] engine_valid;
  phase_t [NumEngines-1:0] engine_phase;

  for (genvar e = 0; e < NumEngines; e++) begin : g_engine
    nb_tree_engine #(
        .NumEngines (NumEngines),
        .EngineIndex(e)
    ) u_engine (
        .clk_i,
        .rst_ni,
        .fv_valid_i,
        .fv_i,
        .model_wr_i,
        .leaf_valid_o(engine_valid[e]),
        .leaf_phase_o(engine_phase[e]),
        .leaf_o      (leaf_o[e]),
        .class_o     (leaf_class_o[e])
    );
  end

  // tag pipeline, one slice per stage
  logic   [Depth-1:0] stage_valid_q;
  phase_t [Depth-1:0] stage_phase_q;
  tag_t   [Depth-1:0] stage_tag_q;
  logic               first_valid_d;
  phase_t             first_phase_d;
  tag_t               first_tag_d;

  assign first_valid_d = fv_valid_i | (stage_valid_q[0] & (stage_phase_q[0] != LastPhase));
  assign first_phase_d = fv_valid_i ? '0 : stage_phase_q[0] + phase_t'(1);
  assign first_tag_d   = fv_valid_i ? fv_tag_i : stage_tag_q[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
      stage_phase_q <= '0;
      stage_tag_q   <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[Depth-2:0], first_valid_d};
      stage_phase_q <= {stage_phase_q[Depth-2:0], first_phase_d};
      stage_tag_q   <= {stage_tag_q[Depth-2:0], first_tag_d};
    end
  end

  assign leaf_valid_o = stage_valid_q[Depth-1];
  assign leaf_phase_o = stage_phase_q[Depth-1];
  assign leaf_tag_o   = stage_tag_q[Depth-1];

  // checks
  logic   leaf_more;
  phase_t leaf_phase_next;

  assign leaf_more       = leaf_valid_o && leaf_phase_o != LastPhase;
  assign leaf_phase_next = leaf_phase_o + phase_t'(1);

  `NB_ASSERT_INIT(trees_fold_evenly, NumTrees % SlotCycles == 0 && NumEngines >= 1)
  `NB_ASSERT_INIT(trees_fit_model, NumTrees <= ShadowTreeRows / 2)
  `NB_ASSERT_KNOWN(fv_valid_known, fv_valid_i)
  `NB_ASSERT(fv_known, fv_valid_i |-> !$isunknown({fv_i, fv_tag_i}))
  `NB_ASSERT_KNOWN(leaf_valid_known, leaf_valid_o)
  `NB_ASSERT(leaf_control_known, leaf_valid_o |-> !$isunknown({leaf_phase_o, leaf_tag_o}))
  `NB_ASSERT_NEVER(event_while_busy,
                   fv_valid_i && stage_valid_q[0] && stage_phase_q[0] != LastPhase)
  `NB_ASSERT(phase_advances, leaf_more |=> leaf_valid_o && leaf_phase_o == $past(leaf_phase_next))
  `NB_ASSERT(phase_follows, leaf_valid_o && leaf_phase_o != '0 |-> $past(leaf_more))
  `NB_ASSERT(tag_held, leaf_valid_o && leaf_phase_o != '0 |-> $stable(leaf_tag_o))
  `NB_ASSERT(engines_agree_valid, engine_valid == {NumEngines{leaf_valid_o}})
  `NB_ASSERT(engines_agree_phase, !leaf_valid_o || engine_phase == {NumEngines{leaf_phase_o}})

endmodule
