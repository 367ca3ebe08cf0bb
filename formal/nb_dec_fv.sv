module nb_dec_fv
  import nb_pkg::*;
(
    input logic                                                 clk_i,
    input logic                                                 rst_ni,
    input logic                                                 score_valid_i,
    input score_vec_t                                           score_i,
    input tag_t                                                 score_tag_i,
    input model_wr_t                                            model_wr_i,
    input logic       [        NumAlgos-1:0][PrescaleWidth-1:0] prescale_i,
    input logic       [        NumAlgos-1:0]                    prescale_clear_i,
    input logic                                                 counter_clear_i,
    input algo_vec_t                                            mask_i,
    input algo_vec_t                                            veto_i,
    input algo_vec_t                                            default_word_i,
    input logic                                                 default_accept_i,
    input logic       [   OutDelayWidth-1:0]                    out_delay_i,
    input logic                                                 pb_due_valid_i,
    input algo_vec_t                                            pb_due_i,
    input bank_t                                                watch_bank_i,
    input logic       [$clog2(NumAlgos)-1:0]                    watch_algo_i
);

  localparam int unsigned AlgoWidth = $clog2(NumAlgos);

  decision_t early;
  algo_vec_t due;
  algo_vec_t raw;
  algo_vec_t pass;
  decision_t dec;

  nb_dec u_dec (
      .clk_i,
      .rst_ni,
      .score_valid_i,
      .score_i,
      .score_tag_i,
      .model_wr_i,
      .prescale_i,
      .prescale_clear_i,
      .counter_clear_i,
      .mask_i,
      .veto_i,
      .default_word_i,
      .default_accept_i,
      .out_delay_i,
      .pb_due_valid_i,
      .pb_due_i,
      .early_o(early),
      .due_o  (due),
      .raw_o  (raw),
      .pass_o (pass),
      .dec_o  (dec)
  );

  // reset first, and the watched bank and algorithm fixed from the start
  logic                  started_q = 1'b0;
  bank_t                 watch_bank_q;
  logic  [AlgoWidth-1:0] watch_algo_q;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    if (!started_q) begin
      watch_bank_q <= watch_bank_i;
      watch_algo_q <= watch_algo_i;
    end
  end

  always_comb begin
    if (!started_q) begin
      assume_reset_first : assume (!rst_ni);
    end
  end

  // shadow of the watched cut definition, taken at the edge at which the bank takes it
  localparam int unsigned SlotIndexWidth = $clog2(CutsPerRow);

  row_addr_t watch_row;
  logic      cut_write;
  cut_def_t  shadow_cut_q;
  logic      cut_written_q;

  assign watch_row = row_addr_t'(RowCutBase) + row_addr_t'(watch_algo_q >> SlotIndexWidth);
  assign cut_write = model_wr_i.valid && (model_wr_i.bank == watch_bank_q)
      && (model_wr_i.row == watch_row);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cut_written_q <= 1'b0;
    end else if (cut_write) begin
      cut_written_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cut_write) begin
      shadow_cut_q <= cut_def_t'(model_wr_i.data[CutSlotWidth*watch_algo_q[SlotIndexWidth-1:0]
          +:CutSlotWidth]);
    end
  end

  // raw test of every event of the watched bank, two cycles ahead of its early decision
  logic [LatDec-1:0] check_q;
  logic [LatDec-1:0] expected_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_q <= '0;
    end else begin
      check_q <= {
        check_q[LatDec-2:0], score_valid_i && (score_tag_i.bank == watch_bank_q) && cut_written_q
      };
    end
  end

  always_ff @(posedge clk_i) begin
    expected_q <= {expected_q[LatDec-2:0], nb_formal_pkg::cut_pass(shadow_cut_q, score_i)};
  end

  // early register and output register against the values they take
  decision_t early_d_q;
  logic      delay_valid_q;
  decision_t delay_record_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      early_d_q.valid <= 1'b0;
      delay_valid_q   <= 1'b0;
    end else begin
      early_d_q.valid <= u_dec.early_d.valid;
      delay_valid_q   <= u_dec.delay_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    early_d_q[$bits(decision_t)-2:0] <= u_dec.early_d[$bits(decision_t)-2:0];
    delay_record_q <= decision_t'({1'b0, u_dec.delay_record});
  end

  always_comb begin
    if (rst_ni) begin
      if (check_q[LatDec-1]) begin
        raw_from_bank : assert (early.valid && (raw[watch_algo_q] == expected_q[LatDec-1]));
      end
      early_register_valid : assert (early.valid == early_d_q.valid);
      if (early.valid) begin
        early_register_record : assert (early == early_d_q);
      end
      output_register_valid : assert (dec.valid == delay_valid_q);
      if (dec.valid) begin
        output_register_record :
        assert (dec[$bits(decision_t)-2:0] == delay_record_q[$bits(decision_t)-2:0]);
      end
      if (cut_written_q) begin
        helper_cut :
        assert ((u_dec.cut_a_q[watch_bank_q][watch_algo_q] == shadow_cut_q.cut_a)
            && (u_dec.class_a_q[watch_bank_q][watch_algo_q] == shadow_cut_q.class_a)
            && (u_dec.cut_b_q[watch_bank_q][watch_algo_q] == shadow_cut_q.cut_b)
            && (u_dec.class_b_q[watch_bank_q][watch_algo_q] == shadow_cut_q.class_b)
            && (u_dec.use_b_q[watch_bank_q][watch_algo_q] == shadow_cut_q.use_b));
      end
    end
  end

endmodule
