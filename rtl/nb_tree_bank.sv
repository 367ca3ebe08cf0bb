`include "nb_assert.svh"

module nb_tree_bank
  import nb_pkg::*;
(
    input  logic                                                           clk_i,
    input  logic                                                           rst_ni,
    input  logic                                                           test_mode_i,
    input  row_data_t                                                      row_data_i,
    input  logic           [NumBanks-1:0][SlotCycles-1:0]                  low_en_i,
    input  logic           [NumBanks-1:0][SlotCycles-1:0]                  high_en_i,
    output feature_index_t [NumBanks-1:0][SlotCycles-1:0][GatherWidth-1:0] feature_index_o,
    output node_sel_t      [NumBanks-1:0][SlotCycles-1:0][   NumNodes-1:0] node_sel_o,
    output threshold_t     [NumBanks-1:0][SlotCycles-1:0][   NumNodes-1:0] threshold_o,
    output leaf_t          [NumBanks-1:0][SlotCycles-1:0][  NumLeaves-1:0] leaf_o,
    output class_t         [NumBanks-1:0][SlotCycles-1:0]                  class_o
);

  localparam int unsigned HighWidth = TreeRecordWidth - RowWidth - 1;

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    for (genvar p = 0; p < SlotCycles; p++) begin : g_tree
      logic                         low_clk;
      logic                         high_clk;
      row_data_t                    low_q;
      logic         [HighWidth-1:0] high_q;
      // the spare bit of the record is tied to zero and never read
      // verilator lint_off UNUSEDSIGNAL
      tree_record_t                 record;
      // verilator lint_on UNUSEDSIGNAL

      // row capture
      nb_clk_gate u_low_gate (
          .clk_i,
          .en_i     (low_en_i[b][p]),
          .test_en_i(test_mode_i),
          .clk_o    (low_clk)
      );

      nb_clk_gate u_high_gate (
          .clk_i,
          .en_i     (high_en_i[b][p]),
          .test_en_i(test_mode_i),
          .clk_o    (high_clk)
      );

      // bank flops have no reset because the model-valid rule errors every event before a commit
      always_ff @(posedge low_clk) begin
        low_q <= row_data_i;
      end

      // the spare bit of the record is not stored
      always_ff @(posedge high_clk) begin
        high_q <= row_data_i[HighWidth-1:0];
      end

      assign record                = tree_from_rows(low_q, {1'b0, high_q});

      // fields
      assign feature_index_o[b][p] = record.feature_index;
      assign node_sel_o[b][p]      = record.node_sel;
      assign threshold_o[b][p]     = record.threshold;
      assign leaf_o[b][p]          = record.leaf;
      assign class_o[b][p]         = record.class_tag;
    end
  end

  // checks
  `NB_ASSERT_ONEHOT0(one_row_written, {high_en_i, low_en_i})
  `NB_ASSERT_KNOWN(row_enables_known, {high_en_i, low_en_i})

endmodule
