module nb_dec_delay_fv
  import nb_pkg::*;
#(
    parameter int unsigned Width = 5,
    parameter int unsigned BankWidth = 4
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     valid_i,
    input logic [        Width-1:0] data_i,
    input logic [OutDelayWidth-1:0] distance_i,
    input logic                     arm_i
);

  logic             valid;
  logic [Width-1:0] data;

  nb_dec_delay #(
      .Width    (Width),
      .BankWidth(BankWidth)
  ) u_delay (
      .clk_i,
      .rst_ni,
      .valid_i,
      .data_i,
      .distance_i,
      .valid_o(valid),
      .data_o (data)
  );

  // reset first, then OUT_DELAY stays put while records are in the line
  logic started_q = 1'b0;
  logic [OutDelayWidth-1:0] distance_q;

  always_ff @(posedge clk_i) begin
    started_q  <= 1'b1;
    distance_q <= distance_i;
  end

  always_comb begin
    if (!started_q) begin
      assume_reset_first : assume (!rst_ni);
    end else begin
      assume_distance_held : assume (distance_i == distance_q);
    end
  end

  // one record is watched from an arbitrary cycle until it leaves
  localparam int unsigned AgeWidth = OutDelayWidth + 1;

  logic                armed_q;
  logic [AgeWidth-1:0] age_q;
  logic                watch_valid_q;
  logic [   Width-1:0] watch_data_q;
  logic                arm;

  assign arm = arm_i && !armed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q       <= 1'b0;
      age_q         <= '0;
      watch_valid_q <= 1'b0;
      watch_data_q  <= '0;
    end else if (arm) begin
      armed_q       <= 1'b1;
      age_q         <= AgeWidth'(1);
      watch_valid_q <= valid_i;
      watch_data_q  <= data_i;
    end else if (armed_q && (age_q <= AgeWidth'(distance_i))) begin
      age_q <= age_q + 1'b1;
    end
  end

  // entry of the watched record, and its bits across the banks
  logic [OutDelayWidth-1:0] watch_index;
  logic [        Width-1:0] watch_entry;

  assign watch_index = u_delay.write_index_q - age_q[OutDelayWidth-1:0];
  assign watch_entry = {u_delay.g_bank[1].entry_q[watch_index], u_delay.g_bank[0].entry_q[watch_index]};

  always_comb begin
    if (rst_ni) begin
      if (distance_i == '0) begin
        bypass_valid : assert (valid == valid_i);
        if (valid) begin
          bypass_data : assert (data == data_i);
        end
      end
      if (armed_q && (distance_i != '0) && (age_q == AgeWidth'(distance_i))) begin
        delay_valid : assert (valid == watch_valid_q);
        if (valid) begin
          delay_data : assert (data == watch_data_q);
        end
      end

      // induction helper, the watched record sits in its entry until it is read
      if (armed_q && (age_q <= AgeWidth'(distance_i))) begin
        helper_entry_valid : assert (u_delay.valid_q[watch_index] == watch_valid_q);
        helper_entry_data : assert (watch_entry == watch_data_q);
      end
    end
  end

endmodule
