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
    input bank_t                    bank,
    input epoch_t                   epoch,
    input logic                     model_valid,
    input model_wr_t                model_wr,
    input decision_t                early
);

  localparam int unsigned Latency = (Build == BuildObject) ? LatencyObj : LatencyTwr;

  // cycles from the read to the decision before the output delay
  localparam int unsigned Flight = Latency - LatLnk + 1;

  // reads in flight, and the crossing of the read cycle and the model state of the cycle
  // before it, which is what an event carries
  logic      [  Flight-1:0] read_q;
  crossing_t [  Flight-1:0] crossing_q;
  logic      [    Flight:0] valid_q;
  bank_t     [    Flight:0] bank_q;
  epoch_t    [    Flight:0] epoch_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= '0;
    end else begin
      read_q <= {read_q[Flight-2:0], evt_read};
    end
  end

  always_ff @(posedge clk_i) begin
    crossing_q <= {crossing_q[Flight-2:0], crossing};
    valid_q    <= {valid_q[Flight-1:0], model_valid};
    bank_q     <= {bank_q[Flight-1:0], bank};
    epoch_q    <= {epoch_q[Flight-1:0], epoch};
  end

  // banks of the reads in flight, from the read cycle to the cycle of the decision
  logic [NumBanks-1:0] bank_busy;

  always_comb begin
    bank_busy = '0;
    if (evt_read) begin
      bank_busy[bank_q[0]] = 1'b1;
    end
    for (int unsigned k = 0; k < Flight; k++) begin
      if (read_q[k]) begin
        bank_busy[bank_q[k+1]] = 1'b1;
      end
    end
  end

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
        tag_epoch_at_read : assert (evt_tag.epoch == epoch_q[1] && evt_tag.bank == bank_q[1]);
        tag_bank_is_epoch_bit : assert (evt_tag.bank == evt_tag.epoch[0]);
      end
      if (evt_valid && !valid_q[1]) begin
        tag_model_at_read : assert (evt_tag.cause.model);
      end
      if (evt_valid && valid_q[1] && !evt_tag.playback) begin
        tag_no_model_cause : assert (!evt_tag.cause.model);
      end
      if (early.valid) begin
        decision_epoch : assert (early.epoch == epoch_q[Flight]);
        decision_bank_is_epoch_bit : assert (bank_q[Flight] == early.epoch[0]);
      end
      if (early.valid && !valid_q[Flight]) begin
        decision_model_errored : assert (early.error);
      end
      if (model_wr.valid) begin
        no_row_into_flight_bank : assert (!bank_busy[model_wr.bank]);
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
    .bank,
    .epoch,
    .model_valid,
    .model_wr,
    .early
);
