module nb_tree_fv
  import nb_pkg::*;
#(
    parameter int unsigned NumTrees = 8,
    localparam int unsigned NumEngines = NumTrees / SlotCycles
) (
    input logic         rst_in,
    input logic         fv_valid_in,
    input feature_vec_t fv_in,
    input tag_t         fv_tag_in,
    input model_wr_t    model_wr_in
);

  // one clock edge every two solver steps
  (* gclk *) logic formal_clk;
  logic clk = 1'b0;

  always_ff @(posedge formal_clk) begin
    clk <= !clk;
  end

  // inputs change after a rising edge only, as if driven by flops
  logic rst_n = 1'b0;
  logic started_q = 1'b0;
  logic fv_valid;
  feature_vec_t fv;
  tag_t fv_tag;
  model_wr_t model_wr;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    rst_n     <= started_q ? rst_in : 1'b0;
    fv_valid  <= fv_valid_in;
    fv        <= fv_in;
    fv_tag    <= fv_tag_in;
    model_wr  <= model_wr_in;
  end

  logic                                leaf_valid;
  phase_t                              leaf_phase;
  leaf_t        [NumEngines-1:0]       leaf;
  class_t       [NumEngines-1:0]       leaf_class;
  tag_t                                leaf_tag;

  nb_tree #(
      .NumTrees(NumTrees)
  ) u_tree (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .fv_valid_i  (fv_valid),
      .fv_i        (fv),
      .fv_tag_i    (fv_tag),
      .model_wr_i  (model_wr),
      .leaf_valid_o(leaf_valid),
      .leaf_phase_o(leaf_phase),
      .leaf_o      (leaf),
      .leaf_class_o(leaf_class),
      .leaf_tag_o  (leaf_tag)
  );

  // one event per slot, as nb_feat delivers them
  logic [SlotCycles-2:0] recent_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recent_q <= '0;
    end else begin
      recent_q <= {recent_q[SlotCycles-3:0], fv_valid};
    end
  end

  always_comb begin
    if (rst_n && (recent_q != '0)) begin
      assume_one_event_per_slot : assume (!fv_valid);
    end
  end

`ifdef FV_TREE_LEAF
  // every tree record carries a leaf code and class of its own tree number
  for (genvar t = 0; t < NumTrees; t++) begin : g_code
    tree_record_t high_record;

    assign high_record = tree_from_rows('0, model_wr.data);

    always_comb begin
      if (model_wr.valid && (model_wr.row == row_addr_t'(2 * t + 1))) begin
        for (int m = 0; m < NumLeaves; m++) begin
          assume (high_record.leaf[m] == LeafWidth'(t + 1));
        end
        assume_class_code : assume (high_record.class_tag == class_t'(t));
      end
    end
  end
`endif

  // fold order at the outputs
  localparam int unsigned Depth = LatFsel + LatTree;
  localparam int unsigned Window = Depth + SlotCycles;

  logic [Window-1:1] accept_q;
  tag_t [Window-1:1] tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_q <= '0;
    end else begin
      accept_q <= {accept_q[Window-2:1], fv_valid};
    end
  end

  always_ff @(posedge clk) begin
    tag_q <= {tag_q[Window-2:1], fv_tag};
  end

`ifdef FV_TREE_FOLD
  always_comb begin
    if (rst_n) begin
      leaf_valid_in_fold : assert (leaf_valid == |accept_q[Window-1:Depth]);
      for (int p = 0; p < SlotCycles; p++) begin
        if (accept_q[Depth+p]) begin
          assert (leaf_phase == phase_t'(p));
          assert (leaf_tag == tag_q[Depth+p]);
        end
      end
    end
  end
`endif

endmodule
