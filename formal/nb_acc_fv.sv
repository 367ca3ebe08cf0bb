module nb_acc_fv
  import nb_pkg::*;
#(
    parameter build_e Build = BuildObject,
    parameter int unsigned NumTrees = 4,
    localparam int unsigned NumEngines = NumTrees / SlotCycles
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       start_i,
    input leaf_t     [NumEngines-1:0] leaf_i,
    input class_t    [NumEngines-1:0] class_i,
    input tag_t                       tag_i,
    input model_wr_t                  model_wr_i,
    input logic                       watch_i,
    input bank_t                      watch_bank_i,
    input class_t                     watch_class_i
);

  localparam int unsigned NumScored = (Build == BuildTower) ? 1 : NumClasses;
  localparam int unsigned TotalOffset = NumTrees * (1 << (LeafWidth - 1));
  localparam phase_t LastPhase = phase_t'(SlotCycles - 1);

  // leaves in phase order, the next event right after phase 3 at the earliest
  logic   leaf_valid_q;
  phase_t leaf_phase_q;
  tag_t   leaf_tag_q;
  logic   more;

  assign more = leaf_valid_q && (leaf_phase_q != LastPhase);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      leaf_valid_q <= 1'b0;
      leaf_phase_q <= '0;
      leaf_tag_q   <= '0;
    end else if (more) begin
      leaf_phase_q <= leaf_phase_q + 1'b1;
    end else begin
      leaf_valid_q <= start_i;
      leaf_phase_q <= '0;
      leaf_tag_q   <= tag_i;
    end
  end

  logic       score_valid;
  score_vec_t score;
  tag_t       score_tag;

  nb_acc #(
      .Build   (Build),
      .NumTrees(NumTrees)
  ) u_acc (
      .clk_i,
      .rst_ni,
      .leaf_valid_i (leaf_valid_q),
      .leaf_phase_i (leaf_phase_q),
      .leaf_i,
      .leaf_class_i (class_i),
      .leaf_tag_i   (leaf_tag_q),
      .model_wr_i,
      .score_valid_o(score_valid),
      .score_o      (score),
      .score_tag_o  (score_tag)
  );

  // reset first, and the watched bank and class fixed from the start
  logic   started_q = 1'b0;
  bank_t  watch_bank_q;
  class_t watch_class_q;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    if (!started_q) begin
      watch_bank_q  <= watch_bank_i;
      watch_class_q <= watch_class_i;
    end
  end

  always_comb begin
    if (!started_q) begin
      assume_reset_first : assume (!rst_ni);
    end
  end

  // shadow of the watched bias, taken at the edge at which the bank takes it
  score_t shadow_bias_q;
  logic   bias_written_q;
  logic   bias_write;

  assign bias_write = model_wr_i.valid && (model_wr_i.bank == watch_bank_q)
      && (model_wr_i.row == row_addr_t'(RowBias));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bias_written_q <= 1'b0;
    end else if (bias_write) begin
      bias_written_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (bias_write) begin
      shadow_bias_q <= score_t'(model_wr_i.data[ScoreWidth*watch_class_q+:ScoreWidth]);
    end
  end

  // one event of the watched bank, summed exactly from its phase 0 on
  localparam int unsigned AgeWidth = 3;
  localparam int unsigned ScoreAge = SlotCycles + LatAcc - 1;

  int signed                contribution;
  logic                     arm;
  logic                     armed_q;
  logic      [AgeWidth-1:0] age_q;
  int signed                sum_q;
  logic                     in_flight;

  always_comb begin
    contribution = 0;
    for (int e = 0; e < NumEngines; e++) begin
      if ((Build == BuildTower) || (class_i[e] == watch_class_q)) begin
        contribution = contribution + int'(leaf_i[e]);
      end
    end
  end

  assign arm = watch_i && leaf_valid_q && (leaf_phase_q == '0)
      && (leaf_tag_q.bank == watch_bank_q) && !armed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q <= 1'b0;
      age_q   <= '0;
    end else if (arm) begin
      armed_q <= 1'b1;
      age_q   <= AgeWidth'(1);
    end else if (armed_q && (age_q <= AgeWidth'(ScoreAge))) begin
      age_q <= age_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (arm) begin
      sum_q <= contribution;
    end else if (armed_q && (age_q < AgeWidth'(SlotCycles))) begin
      sum_q <= sum_q + contribution;
    end
  end

  // the bus never writes a bank while an event of that bank is in flight
  assign in_flight = arm || (armed_q && (age_q <= AgeWidth'(ScoreAge)));

  always_comb begin
    if (rst_ni && in_flight) begin
      assume_bank_quiet : assume (!(model_wr_i.valid && (model_wr_i.bank == watch_bank_q)));
    end
  end

  // the watched score is the exact sum saturated once
  logic   watch_score;
  score_t expected;

  assign watch_score = armed_q && (age_q == AgeWidth'(ScoreAge)) && bias_written_q;

  always_comb begin
    if ((Build == BuildTower) && (watch_class_q != '0)) begin
      expected = '0;
    end else begin
      expected = nb_formal_pkg::saturate(int'(shadow_bias_q) + sum_q);
    end
  end

  always_comb begin
    if (rst_ni && watch_score) begin
      score_from_bank : assert (score_valid && (score_tag.bank == watch_bank_q));
      score_saturated : assert (score[watch_class_q] == expected);
    end
  end

  // induction helpers: the bias flops hold the shadow less the offset, and the sum and
  // accumulate stages hold the watched event's partial sums with the offsets added so far
  localparam int unsigned PhaseOffset = NumEngines * (1 << (LeafWidth - 1));

  logic      [     AccWidth-1:0] stored_base;
  logic      [     AccWidth-1:0] stored_acc;
  logic      [PhaseSumWidth-1:0] stored_phase_sum;
  int signed                     offset_sum;
  int signed                     offset_sum_q;
  int signed                     sum_prev_q;
  logic                          scored;

  assign scored = (Build == BuildObject) || (watch_class_q == '0);

  always_comb begin
    if (Build == BuildTower) begin
      stored_base      = u_acc.base_q[watch_bank_q][0];
      stored_acc       = u_acc.acc_q[0];
      stored_phase_sum = u_acc.sum_q[0] + u_acc.carry_q[0];
    end else begin
      stored_base      = u_acc.base_q[watch_bank_q][watch_class_q];
      stored_acc       = u_acc.acc_q[watch_class_q];
      stored_phase_sum = u_acc.sum_q[watch_class_q] + u_acc.carry_q[watch_class_q];
    end
  end

  assign offset_sum = contribution + int'(PhaseOffset);

  always_ff @(posedge clk_i) begin
    offset_sum_q <= offset_sum;
    sum_prev_q   <= sum_q;
  end

  always_comb begin
    if (rst_ni) begin
      helper_offset_range : assert ((offset_sum_q >= 0) && (offset_sum_q <= 2 * int'(PhaseOffset)));
      if (armed_q) begin
        helper_sum_range : assert ((sum_q >= -int'(TotalOffset)) && (sum_q <= int'(TotalOffset)));
        if (age_q >= AgeWidth'(2)) begin
          helper_prev_range :
          assert ((sum_prev_q >= -int'(TotalOffset)) && (sum_prev_q <= int'(TotalOffset)));
        end
        for (int a = 1; a <= SlotCycles; a++) begin
          if (age_q == AgeWidth'(a)) begin
            assert (u_acc.sum_valid_q && (u_acc.sum_first_q == (a == 1))
                && (u_acc.sum_last_q == (a == SlotCycles))
                && (u_acc.sum_tag_q.bank == watch_bank_q));
            assert (sum_q == ((a == 1) ? 0 : sum_prev_q) + offset_sum_q - int'(PhaseOffset));
          end
        end
      end
    end
    if (rst_ni && scored) begin
      if (bias_written_q) begin
        helper_base :
        assert (stored_base == AccWidth'(int'(shadow_bias_q)) - AccWidth'(TotalOffset));
      end
      if (armed_q) begin
        for (int a = 1; a <= SlotCycles; a++) begin
          if (age_q == AgeWidth'(a)) begin
            assert (stored_phase_sum == PhaseSumWidth'(offset_sum_q));
          end
          if ((age_q == AgeWidth'(a + 1)) && bias_written_q) begin
            assert (stored_acc == AccWidth'(int'(shadow_bias_q) + sum_prev_q
                - (SlotCycles - a) * int'(PhaseOffset)));
          end
        end
      end
    end
  end

endmodule
