`include "nb_assert.svh"

module nb_tree_bank
  import nb_pkg::*;
#(
    parameter int unsigned NumEngines  = 32,
    parameter int unsigned EngineIndex = 0
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  model_wr_t                                        model_wr_i,
    output feature_index_t [SlotCycles-1:0][GatherWidth-1:0] feature_index_o,
    output node_sel_t      [SlotCycles-1:0][   NumNodes-1:0] node_sel_o,
    output threshold_t     [SlotCycles-1:0][   NumNodes-1:0] threshold_o,
    output leaf_t          [SlotCycles-1:0][  NumLeaves-1:0] leaf_o,
    output class_t         [SlotCycles-1:0]                  class_o
);

  localparam int unsigned HighWidth = TreeRecordWidth - RowWidth - 1;

  logic         [SlotCycles-1:0] low_en;
  logic         [SlotCycles-1:0] high_en;
  tree_record_t [SlotCycles-1:0] record;

  for (genvar p = 0; p < SlotCycles; p++) begin : g_tree
    localparam int unsigned Tree = p * NumEngines + EngineIndex;
    localparam row_addr_t LowRow = row_addr_t'(2 * Tree);
    localparam row_addr_t HighRow = row_addr_t'(2 * Tree + 1);

    logic                      low_clk;
    logic                      high_clk;
    row_data_t                 low_q;
    logic      [HighWidth-1:0] high_q;

    // row capture
    assign low_en[p]  = model_wr_i.valid && model_wr_i.row == LowRow;
    assign high_en[p] = model_wr_i.valid && model_wr_i.row == HighRow;

    nb_clk_gate u_low_gate (
        .clk_i,
        .en_i     (low_en[p]),
        .test_en_i(1'b0),
        .clk_o    (low_clk)
    );

    nb_clk_gate u_high_gate (
        .clk_i,
        .en_i     (high_en[p]),
        .test_en_i(1'b0),
        .clk_o    (high_clk)
    );

    // bank flops have no reset because the model-valid rule errors every event before a commit
    always_ff @(posedge low_clk) begin
      low_q <= model_wr_i.data;
    end

    // the spare bit of the record is not stored
    always_ff @(posedge high_clk) begin
      high_q <= model_wr_i.data[HighWidth-1:0];
    end

    assign record[p]          = tree_from_rows(low_q, {1'b0, high_q});

    // fields
    assign feature_index_o[p] = record[p].feature_index;
    assign node_sel_o[p]      = record[p].node_sel;
    assign threshold_o[p]     = record[p].threshold;
    assign leaf_o[p]          = record[p].leaf;
    assign class_o[p]         = record[p].class_tag;
  end

  // checks
  `NB_ASSERT_INIT(engine_in_range, EngineIndex < NumEngines)
  `NB_ASSERT_INIT(trees_in_rows, 2 * SlotCycles * NumEngines <= ShadowTreeRows)
  `NB_ASSERT_ONEHOT0(one_row_written, {high_en, low_en})
  `NB_ASSERT_KNOWN(model_wr_valid_known, model_wr_i.valid)
  `NB_ASSERT(model_wr_row_known, model_wr_i.valid |-> !$isunknown(model_wr_i.row))

endmodule
