`include "nb_assert.svh"

module nb_dec
  import nb_pkg::*;
#(
    parameter build_e Build = BuildObject
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    // scores
    input  logic                                              score_valid_i,
    input  score_vec_t                                        score_i,
    input  tag_t                                              score_tag_i,
    // active model rows
    input  model_wr_t                                         model_wr_i,
    // registers
    input  logic       [     NumAlgos-1:0][PrescaleWidth-1:0] prescale_i,
    input  logic       [     NumAlgos-1:0]                    prescale_clear_i,
    input  logic                                              counter_clear_i,
    input  algo_vec_t                                         mask_i,
    input  algo_vec_t                                         veto_i,
    input  algo_vec_t                                         default_word_i,
    input  logic                                              default_accept_i,
    input  logic       [OutDelayWidth-1:0]                    out_delay_i,
    // stored due vector of a replayed event, with its scores
    input  logic                                              playback_due_valid_i,
    input  algo_vec_t                                         playback_due_i,
    // decisions
    output decision_t                                         early_o,
    output algo_vec_t                                         due_o,
    output algo_vec_t                                         raw_o,
    output algo_vec_t                                         pass_o,
    output decision_t                                         dec_o
);

  localparam int unsigned NumCutRows = NumAlgos / CutsPerRow;
  localparam int unsigned RecordWidth = $bits(decision_t) - 1;
  localparam int unsigned ClearDelay = enable_clear_delay(Build);

  typedef logic [PrescaleWidth-1:0] count_t;

  `NB_ASSERT_INIT(cut_rows_fit, RowCutBase + NumCutRows - 1 == RowLast)
  `NB_ASSERT_INIT(clear_delay_fits, ClearDelay >= 2)

  // cut banks
  // No reset: the banks are written by the model bus, and events before the first commit
  // carry the model cause.
  score_t cut_a_q  [NumBanks][NumAlgos];
  class_t class_a_q[NumBanks][NumAlgos];
  score_t cut_b_q  [NumBanks][NumAlgos];
  class_t class_b_q[NumBanks][NumAlgos];
  logic   use_b_q  [NumBanks][NumAlgos];

  for (genvar r = 0; r < NumCutRows; r++) begin : g_cut_row
    logic row_write;

    assign row_write = model_wr_i.valid && (model_wr_i.row == row_addr_t'(RowCutBase + r));

    for (genvar s = 0; s < CutsPerRow; s++) begin : g_cut_slot
      localparam int unsigned Algo = CutsPerRow * r + s;

      cut_def_t slot;

      assign slot = cut_def_t'(model_wr_i.data[CutSlotWidth*s+:CutSlotWidth]);

      for (genvar b = 0; b < NumBanks; b++) begin : g_bank
        always_ff @(posedge clk_i) begin
          if (row_write && (model_wr_i.bank == bank_t'(b))) begin
            cut_a_q[b][Algo]   <= slot.cut_a;
            class_a_q[b][Algo] <= slot.class_a;
            cut_b_q[b][Algo]   <= slot.cut_b;
            class_b_q[b][Algo] <= slot.class_b;
            use_b_q[b][Algo]   <= slot.use_b;
          end
        end
      end

      // reserved bits of the cut definition
      logic unused_reserved;
      assign unused_reserved = ^slot.reserved;
    end
  end

  // cut compares, with the cuts of the event's bank
  bank_t     bank;
  algo_vec_t cut_a_met;
  algo_vec_t cut_b_met;
  algo_vec_t raw;

  assign bank = score_tag_i.bank;

  function automatic logic cut_met(score_vec_t score, class_t class_index, score_t cut);
    return $signed(score[class_index]) >= $signed(cut);
  endfunction

  always_comb begin
    for (int a = 0; a < NumAlgos; a++) begin
      cut_a_met[a] = cut_met(score_i, class_a_q[bank][a], cut_a_q[bank][a]);
      cut_b_met[a] = cut_met(score_i, class_b_q[bank][a], cut_b_q[bank][a]);
      raw[a]       = cut_a_met[a] && (!use_b_q[bank][a] || cut_b_met[a]);
    end
  end

  // compare stage
  logic       cut_valid_q;
  logic       cut_errored_q;
  logic       cut_playback_q;
  crossing_t  cut_crossing_q;
  epoch_t     cut_epoch_q;
  algo_vec_t  raw_q;
  algo_vec_t  playback_due_q;
  score_vec_t cut_score_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cut_valid_q    <= 1'b0;
      cut_errored_q  <= 1'b0;
      cut_playback_q <= 1'b0;
    end else begin
      cut_valid_q <= score_valid_i;
      if (score_valid_i) begin
        cut_errored_q  <= (score_tag_i.cause != '0);
        cut_playback_q <= score_tag_i.playback;
      end
    end
  end

  // event data, scores and due vector
  always_ff @(posedge clk_i) begin
    if (score_valid_i) begin
      cut_crossing_q <= score_tag_i.crossing;
      cut_epoch_q    <= score_tag_i.epoch;
      raw_q          <= raw;
      cut_score_q    <= score_i;
      playback_due_q <= playback_due_i;
    end
  end

  // prescale due
  // The due test C >= P - 1 is made as C + 1 >= P so that the increment serves both
  // the compare and the update. A prescale write shows its new P and its clear in the
  // same cycle, so the event in this stage then counts from 0 and falls after the write.
  count_t                      count_q   [NumAlgos];
  count_t                      count_base[NumAlgos];
  logic      [PrescaleWidth:0] count_next[NumAlgos];
  algo_vec_t                   due_live;
  algo_vec_t                   due;

  always_comb begin
    for (int a = 0; a < NumAlgos; a++) begin
      count_base[a] = prescale_clear_i[a] ? '0 : count_q[a];
      count_next[a] = {1'b0, count_base[a]} + 1'b1;
      due_live[a]   = (prescale_i[a] != '0) && (count_next[a] >= {1'b0, prescale_i[a]});
    end
  end

  // a replayed event decides with the due vector captured with it
  assign due = cut_playback_q ? playback_due_q : due_live;

  // enable clear, delayed to the counter update
  logic [ClearDelay-1:0] enable_clear_q;
  logic                  enable_clear;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_clear_q <= '0;
    end else begin
      enable_clear_q <= {enable_clear_q[ClearDelay-2:0], counter_clear_i};
    end
  end

  assign enable_clear = enable_clear_q[ClearDelay-1];

  // counter update, live unerrored events only
  logic live;

  assign live = cut_valid_q && !cut_errored_q && !cut_playback_q;

  for (genvar a = 0; a < NumAlgos; a++) begin : g_counter
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q[a] <= '0;
      end else if (enable_clear) begin
        count_q[a] <= '0;
      end else if (live && raw_q[a]) begin
        count_q[a] <= due_live[a] ? '0 : count_next[a][PrescaleWidth-1:0];
      end else if (prescale_clear_i[a]) begin
        count_q[a] <= '0;
      end
    end
  end

  // trigger word and accept
  algo_vec_t pass;
  algo_vec_t word;
  logic      veto;
  logic      accept;

  assign pass   = raw_q & due;
  assign word   = pass & ~mask_i;
  assign veto   = |(raw_q & veto_i & ~mask_i);
  assign accept = |(word & ~veto_i) && !veto;

  // decision record
  decision_t early_d;

  always_comb begin
    early_d          = '0;
    early_d.valid    = cut_valid_q;
    early_d.word     = cut_errored_q ? default_word_i : word;
    early_d.accept   = cut_errored_q ? default_accept_i : accept;
    early_d.error    = cut_errored_q;
    early_d.playback = cut_playback_q;
    early_d.crossing = cut_crossing_q;
    early_d.epoch    = cut_epoch_q;
    early_d.score    = cut_score_q;
  end

  // early registers and the output delay line
  logic                        delay_valid;
  logic      [RecordWidth-1:0] delay_record;
  logic                        early_valid_q;
  logic      [RecordWidth-1:0] early_record_q;
  algo_vec_t                   due_out_q;
  algo_vec_t                   raw_out_q;
  algo_vec_t                   pass_out_q;
  logic                        dec_valid_q;
  logic      [RecordWidth-1:0] dec_record_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      early_valid_q <= 1'b0;
      dec_valid_q   <= 1'b0;
    end else begin
      early_valid_q <= early_d.valid;
      dec_valid_q   <= delay_valid;
    end
  end

  // record fields
  always_ff @(posedge clk_i) begin
    if (early_d.valid) begin
      early_record_q <= early_d[RecordWidth-1:0];
      due_out_q      <= due;
      raw_out_q      <= raw_q;
      pass_out_q     <= pass;
    end
  end

  // The output record loads in every cycle, so that the read data of the line macros passes
  // logic only on its way to the valid bit. The fields are unspecified while valid is low.
  always_ff @(posedge clk_i) begin
    dec_record_q <= delay_record;
  end

  // the early register serves distance 1 and feeds the line macros
  nb_dec_delay #(
      .Width(RecordWidth)
  ) u_delay (
      .clk_i,
      .rst_ni,
      .valid_i     (early_d.valid),
      .data_i      (early_d[RecordWidth-1:0]),
      .held_valid_i(early_valid_q),
      .held_data_i (early_record_q),
      .distance_i  (out_delay_i),
      .valid_o     (delay_valid),
      .data_o      (delay_record)
  );

  assign early_o = decision_t'({early_valid_q, early_record_q});
  assign due_o   = due_out_q;
  assign raw_o   = raw_out_q;
  assign pass_o  = pass_out_q;
  assign dec_o   = decision_t'({dec_valid_q, dec_record_q});

  // decision checks
  logic early_errored;
  logic early_clean;

  assign early_errored = early_o.valid && early_o.error;
  assign early_clean   = early_o.valid && !early_o.error;

  // A prescale write goes before the event in its clear cycle, which takes the new P against a
  // count of 0.
`ifndef SYNTHESIS
  algo_vec_t clear_decided;
  algo_vec_t clear_counted;
  algo_vec_t prescale_one;

  always_comb begin
    for (int a = 0; a < NumAlgos; a++) begin
      clear_decided[a] = prescale_clear_i[a] && cut_valid_q && !cut_playback_q;
      clear_counted[a] = prescale_clear_i[a] && live && raw_q[a];
      prescale_one[a]  = (prescale_i[a] == PrescaleWidth'(1));
    end
  end
`endif

  `NB_ASSERT_KNOWN(score_valid_known, score_valid_i)
  `NB_ASSERT(score_known, score_valid_i |-> !$isunknown({score_i, score_tag_i}))
  `NB_ASSERT(score_tag_valid, score_valid_i |-> score_tag_i.valid)
  `NB_ASSERT(playback_due_present, score_valid_i && score_tag_i.playback |-> playback_due_valid_i)
  `NB_ASSERT(playback_due_only_replayed,
             playback_due_valid_i |-> score_valid_i && score_tag_i.playback)
  `NB_ASSERT(model_wr_known, model_wr_i.valid |-> !$isunknown(model_wr_i))
  `NB_ASSERT(score_bank_epoch, score_valid_i |-> (score_tag_i.bank == score_tag_i.epoch[0]))
  `NB_ASSERT(score_bank_not_written,
             model_wr_i.valid && score_valid_i |-> (model_wr_i.bank != score_tag_i.bank))
  `NB_ASSERT(cut_bank_not_written,
             model_wr_i.valid && cut_valid_q |-> (model_wr_i.bank != bank_t'(cut_epoch_q[0])))
  `NB_ASSERT_KNOWN(registers_known, {prescale_i, prescale_clear_i, counter_clear_i, mask_i, veto_i,
                                     default_word_i, default_accept_i, out_delay_i})
  `NB_ASSERT_KNOWN(early_valid_known, early_o.valid)
  `NB_ASSERT(early_known, early_o.valid |-> !$isunknown({early_o, due_o, raw_o, pass_o}))
  `NB_ASSERT_KNOWN(dec_valid_known, dec_o.valid)
  `NB_ASSERT(dec_known, dec_o.valid |-> !$isunknown(dec_o))
  `NB_ASSERT(error_word, early_errored |-> (early_o.word == $past(default_word_i)))
  `NB_ASSERT(error_accept, early_errored |-> (early_o.accept == $past(default_accept_i)))
  `NB_ASSERT(veto_on_raw, early_clean && |(raw_o & $past(veto_i & ~mask_i)) |-> !early_o.accept)
  `NB_ASSERT(early_follows_scores, score_valid_i |-> ##(LatDec) early_o.valid)
  `NB_ASSERT(enable_clear_follows, counter_clear_i |-> ##(ClearDelay) enable_clear)
  `NB_ASSERT(enable_clear_only_delayed, !counter_clear_i |-> ##(ClearDelay) !enable_clear)
  `NB_ASSERT(enable_clear_between_runs, enable_clear |-> !cut_valid_q)
  `NB_ASSERT(delay_zero_passes, (out_delay_i == '0) && $stable(out_delay_i)
                                |-> dec_o.valid == early_o.valid)

`ifndef SYNTHESIS
  for (genvar a = 0; a < NumAlgos; a++) begin : g_clear_checks
    `NB_ASSERT(clear_due, clear_decided[a] |-> (due[a] == prescale_one[a]))
    `NB_ASSERT(clear_pass, clear_counted[a] && prescale_one[a] |=> (count_q[a] == '0))
    `NB_ASSERT(clear_step, clear_counted[a] && !prescale_one[a] |=> (count_q[a] == count_t'(1)))
    `NB_ASSERT(clear_only, prescale_clear_i[a] && !clear_counted[a] |=> (count_q[a] == '0))
  end
`endif

  `NB_COVER(prescale_passes, early_o.valid && !early_o.error && (early_o.word != '0))
  `NB_COVER(veto_fires, early_o.valid && !early_o.error && !early_o.accept && (early_o.word != '0))

endmodule
