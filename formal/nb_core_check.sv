module nb_core_check
  import nb_pkg::*;
#(
    parameter build_e Build = BuildObject
) (
    input logic                     clk_i,
    input logic                     rst_n,
    input logic                     evt_read,
    input logic                     evt_valid,
    input tag_t                     evt_tag,
    input crossing_t                crossing,
    input epoch_t                   epoch,
    input logic                     model_valid,
    input logic                     copying,
    input model_wr_t                model_wr,
    input decision_t                early
);

  localparam int unsigned Latency = (Build == BuildObject) ? LatencyObj : LatencyTwr;

  // cycles from the read to the decision before the output delay
  localparam int unsigned Flight = Latency - LatLnk + 1;

  logic model_ok;

  assign model_ok = model_valid && !copying;

  // reads in flight
  logic      [Flight-1:0] read_q;
  logic      [Flight-1:0] ok_q;
  crossing_t [Flight-1:0] crossing_q;
  epoch_t    [Flight-1:0] epoch_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= '0;
    end else begin
      read_q <= {read_q[Flight-2:0], evt_read};
    end
  end

  always_ff @(posedge clk_i) begin
    ok_q       <= {ok_q[Flight-2:0], model_ok};
    crossing_q <= {crossing_q[Flight-2:0], crossing};
    epoch_q    <= {epoch_q[Flight-2:0], epoch};
  end

  // model-valid reads in flight, from the read cycle to the cycle before the decision
  logic ok_flight;

  assign ok_flight = (evt_read && model_ok) || |(read_q[Flight-2:0] & ok_q[Flight-2:0]);

  always_comb begin
    if (rst_n) begin
`ifdef FV_CORE_LATENCY
      decision_at_fixed_latency : assert (early.valid == read_q[Flight-1]);
`endif
`ifdef FV_CORE_ORDER
      if (early.valid) begin
        decision_crossing : assert (early.crossing == crossing_q[Flight-1]);
      end
`endif
`ifdef FV_CORE_EPOCH
      if (evt_valid) begin
        tag_epoch_at_read : assert (evt_tag.epoch == epoch_q[0]);
      end
      if (evt_valid && !ok_q[0]) begin
        tag_model_at_read : assert (evt_tag.cause.model);
      end
      if (early.valid) begin
        decision_epoch : assert (early.epoch == epoch_q[Flight-1]);
      end
      if (early.valid && !ok_q[Flight-1]) begin
        decision_model_errored : assert (early.error);
      end
      if (ok_flight) begin
        no_row_in_flight : assert (!model_wr.valid);
      end
      if (|(read_q & ok_q)) begin
        epoch_held_in_flight : assert (epoch == epoch_q[0]);
      end
`endif
    end
  end

endmodule

bind nb_core nb_core_check #(
    .Build(Build)
) u_core_check (
    .clk_i,
    .rst_n,
    .evt_read,
    .evt_valid,
    .evt_tag,
    .crossing,
    .epoch,
    .model_valid,
    .copying,
    .model_wr,
    .early
);
