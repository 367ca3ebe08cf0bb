// reads in flight, with the crossing of the read cycle and the model state of the cycle before
// it, which is what an event carries
module nb_core_flight
  import nb_pkg::*;
#(
    parameter int unsigned Flight = 20
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     event_read_i,
    input  crossing_t                crossing_i,
    input  bank_t                    bank_i,
    input  epoch_t                   epoch_i,
    input  logic                     model_valid_i,
    output logic      [  Flight-1:0] read_o,
    output crossing_t [  Flight-1:0] crossing_o,
    output logic      [    Flight:0] valid_o,
    output bank_t     [    Flight:0] bank_o,
    output epoch_t    [    Flight:0] epoch_o,
    output logic      [NumBanks-1:0] bank_busy_o,
    output logic      [NumBanks-1:0] model_busy_o
);

  logic      [Flight-1:0] read_q;
  crossing_t [Flight-1:0] crossing_q;
  logic      [  Flight:0] valid_q;
  bank_t     [  Flight:0] bank_q;
  epoch_t    [  Flight:0] epoch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= '0;
    end else begin
      read_q <= {read_q[Flight-2:0], event_read_i};
    end
  end

  always_ff @(posedge clk_i) begin
    crossing_q <= {crossing_q[Flight-2:0], crossing_i};
    valid_q    <= {valid_q[Flight-1:0], model_valid_i};
    bank_q     <= {bank_q[Flight-1:0], bank_i};
    epoch_q    <= {epoch_q[Flight-1:0], epoch_i};
  end

  // banks of the reads in flight, from the read cycle to the cycle of the decision, and of
  // those read with a valid model
  always_comb begin
    bank_busy_o  = '0;
    model_busy_o = '0;
    if (event_read_i) begin
      bank_busy_o[bank_q[0]]  = 1'b1;
      model_busy_o[bank_q[0]] = valid_q[0];
    end
    for (int unsigned k = 0; k < Flight; k++) begin
      if (read_q[k]) begin
        bank_busy_o[bank_q[k+1]] = 1'b1;
        if (valid_q[k+1]) begin
          model_busy_o[bank_q[k+1]] = 1'b1;
        end
      end
    end
  end

  assign read_o     = read_q;
  assign crossing_o = crossing_q;
  assign valid_o    = valid_q;
  assign bank_o     = bank_q;
  assign epoch_o    = epoch_q;

endmodule
