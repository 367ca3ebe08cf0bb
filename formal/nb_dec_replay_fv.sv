module nb_dec_replay_fv
  import nb_pkg::*;
#(
    parameter build_e Build = BuildObject
) (
    `include "nb_dec_fv_ports.svh"
    input logic [$clog2(NumAlgos)-1:0] watch_algo_i
);

  localparam int unsigned AlgoWidth = $clog2(NumAlgos);
  localparam int unsigned SlotIndexWidth = $clog2(CutsPerRow);

  typedef logic [PrescaleWidth-1:0] count_t;

  `include "nb_dec_fv_dut.svh"

  // watched algorithm, fixed from the start
  logic [AlgoWidth-1:0] watch_q;

  always_ff @(posedge clk_i) begin
    if (!started_q) begin
      watch_q <= watch_algo_i;
    end
  end

  // event inputs as the pipeline delivers them
  logic errored;
  logic live;

  assign errored = score_tag_i.cause != '0;

  always_comb begin
    assume_due_with_replay :
    assume (playback_due_valid_i == (score_valid_i && score_tag_i.playback));
    if (score_valid_i) begin
      assume_tag_valid : assume (score_tag_i.valid);
      assume_bank_epoch : assume (score_tag_i.bank == score_tag_i.epoch[0]);
    end
  end

  // cut definitions of the watched algorithm in both banks, taken apart at the bit positions of
  // the specification
  row_addr_t                    watch_row;
  logic      [CutSlotWidth-1:0] watch_slot;
  logic      [    NumBanks-1:0] cut_written_q;
  logic      [CutSlotWidth-1:0] cut_q         [NumBanks];

  assign watch_row  = row_addr_t'(RowCutBase) + row_addr_t'(watch_q >> SlotIndexWidth);
  assign watch_slot = model_wr_i.data[CutSlotWidth*watch_q[SlotIndexWidth-1:0]+:CutSlotWidth];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cut_written_q <= '0;
    end else if (model_wr_i.valid && (model_wr_i.row == watch_row)) begin
      cut_written_q[model_wr_i.bank] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (model_wr_i.valid && (model_wr_i.row == watch_row)) begin
      cut_q[model_wr_i.bank] <= watch_slot;
    end
  end

  // an unerrored event reads a bank that a commit has written
  always_comb begin
    if (rst_ni && score_valid_i && !errored) begin
      assume_bank_written : assume (cut_written_q[score_tag_i.bank]);
    end
  end

  function automatic logic cut_met(logic [ScoreWidth-1:0] cut, logic [ClassWidth-1:0] class_index,
                                   score_vec_t score);
    return $signed(score[class_index]) >= $signed(cut);
  endfunction

  logic [CutSlotWidth-1:0] event_cut;
  logic                    raw_expected;

  assign event_cut = cut_q[score_tag_i.bank];
  assign raw_expected = cut_met(
      event_cut[17:0], event_cut[19:18], score_i
  ) && (!event_cut[40] || cut_met(
      event_cut[37:20], event_cut[39:38], score_i
  ));

  // enable clear, after the events read in its strobe cycle
  localparam int unsigned ClearDelay = enable_clear_delay(Build);

  logic [ClearDelay-1:0] enable_clear_line;
  logic                  enable_clear;

  nb_dec_clear_delay #(
      .Delay(ClearDelay)
  ) u_clear_delay (
      .clk_i,
      .rst_ni,
      .clear_i(counter_clear_i),
      .line_o (enable_clear_line)
  );

  assign enable_clear = enable_clear_line[ClearDelay-1];

  // the event from its scores to its early decision
  typedef struct packed {
    logic      valid;
    logic      errored;
    logic      playback;
    logic      known;
    logic      raw;
    algo_vec_t stored_due;
  } event_t;

  event_t arrive;
  event_t cut_event_q;
  event_t early_event_q;

  always_comb begin
    arrive            = '0;
    arrive.valid      = score_valid_i;
    arrive.errored    = errored;
    arrive.playback   = score_tag_i.playback;
    arrive.known      = cut_written_q[score_tag_i.bank];
    arrive.raw        = raw_expected;
    arrive.stored_due = playback_due_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cut_event_q   <= '0;
      early_event_q <= '0;
    end else begin
      cut_event_q   <= arrive;
      early_event_q <= cut_event_q;
    end
  end

  // registers as the event in the cut stage meets them
  algo_vec_t mask_q;
  algo_vec_t veto_q;
  algo_vec_t default_word_q;
  logic      default_accept_q;

  always_ff @(posedge clk_i) begin
    mask_q           <= mask_i;
    veto_q           <= veto_i;
    default_word_q   <= default_word_i;
    default_accept_q <= default_accept_i;
  end

  // prescale counter of the watched algorithm, advanced by live unerrored events only
  // a PRESCALE write falls before the event in the cut stage of its clear cycle
  count_t                   count_q;
  count_t                   count_seen;
  logic   [PrescaleWidth:0] pass_point;
  logic                     due_expected;
  logic                     due_expected_q;

  assign count_seen = prescale_clear_i[watch_q] ? '0 : count_q;
  assign pass_point = {1'b0, prescale_i[watch_q]} - 1'b1;
  assign due_expected = (prescale_i[watch_q] != '0) && ({1'b0, count_seen} >= pass_point);

  assign live = cut_event_q.valid && !cut_event_q.errored && !cut_event_q.playback;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (enable_clear) begin
      count_q <= '0;
    end else if (live && cut_event_q.raw) begin
      count_q <= due_expected ? '0 : count_seen + 1'b1;
    end else begin
      count_q <= count_seen;
    end
  end

  always_ff @(posedge clk_i) begin
    due_expected_q <= due_expected;
  end

  // early decision of each event
  event_t    checked;
  logic      due_watched;
  algo_vec_t word_expected;
  logic      veto_expected;
  logic      accept_expected;

  assign checked         = early_event_q;
  assign due_watched     = checked.playback ? checked.stored_due[watch_q] : due_expected_q;
  assign word_expected   = raw & due & ~mask_q;
  assign veto_expected   = |(raw & veto_q & ~mask_q);
  assign accept_expected = |(word_expected & ~veto_q) && !veto_expected;

  always_comb begin
    if (rst_ni && checked.valid) begin
      replay_early_valid : assert (early.valid);
      replay_flags :
      assert ((early.error == checked.errored) && (early.playback == checked.playback));
      if (checked.known) begin
        replay_raw : assert (raw[watch_q] == checked.raw);
      end
      if (checked.playback) begin
        replay_due_stored : assert (due == checked.stored_due);
      end else begin
        replay_due_live : assert (due[watch_q] == due_expected_q);
      end
      replay_pass : assert (pass == (raw & due));
      if (checked.errored) begin
        replay_default :
        assert ((early.word == default_word_q) && (early.accept == default_accept_q));
      end else begin
        replay_word_watched :
        assert (early.word[watch_q] == (checked.raw && due_watched && !mask_q[watch_q]));
        replay_word : assert (early.word == word_expected);
        replay_accept : assert (early.accept == accept_expected);
      end
    end
  end

  // induction helpers: the unit's counter and cuts follow the harness
  always_comb begin
    if (rst_ni) begin
      helper_count : assert (u_dec.count_q[watch_q] == count_q);
      helper_enable_clear : assert (u_dec.enable_clear_q == enable_clear_line);
      for (int b = 0; b < NumBanks; b++) begin
        if (cut_written_q[b]) begin
          assert ((u_dec.cut_a_q[b][watch_q] == cut_q[b][17:0])
              && (u_dec.class_a_q[b][watch_q] == cut_q[b][19:18])
              && (u_dec.cut_b_q[b][watch_q] == cut_q[b][37:20])
              && (u_dec.class_b_q[b][watch_q] == cut_q[b][39:38])
              && (u_dec.use_b_q[b][watch_q] == cut_q[b][40]));
        end
      end
    end
  end

endmodule
