module nb_rst_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  `include "nb_assert.svh"

  localparam int unsigned Stages = 2;

  logic [Stages-1:0] sync_q;

  // asserted at once, released on the second edge
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[Stages-2:0], 1'b1};
    end
  end

  assign rst_no = sync_q[Stages-1];

  // checked without a disable because rst_ni is the synchronized signal itself
  `NB_ASSERT(release_in_order, $rose(rst_no) |-> $past(sync_q[0]), clk_i, 1'b1)

endmodule
