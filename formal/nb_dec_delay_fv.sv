module nb_dec_delay_fv
  import nb_pkg::*;
#(
    parameter int unsigned Width = 5
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     valid_i,
    input logic [        Width-1:0] data_i,
    input logic [OutDelayWidth-1:0] distance_i,
    input logic                     arm_i
);

  // the early register of nb_dec
  logic             held_valid_q;
  logic [Width-1:0] held_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q <= 1'b0;
    end else begin
      held_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      held_data_q <= data_i;
    end
  end

  logic             valid;
  logic [Width-1:0] data;

  nb_dec_delay #(
      .Width(Width)
  ) u_delay (
      .clk_i,
      .rst_ni,
      .valid_i,
      .data_i,
      .held_valid_i(held_valid_q),
      .held_data_i (held_data_q),
      .distance_i,
      .valid_o     (valid),
      .data_o      (data)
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

  // cycles since reset, saturating
  localparam int unsigned AgeWidth = OutDelayWidth + 1;
  localparam logic [AgeWidth-1:0] AgeMax = AgeWidth'(OutDelayDepth);

  logic [AgeWidth-1:0] fresh_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= '0;
    end else if (fresh_q != AgeMax) begin
      fresh_q <= fresh_q + 1'b1;
    end
  end

  // one record is watched from an arbitrary cycle until it leaves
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

  // entry of the watched record in the macro or in the wrapper's simulation model
  logic [OutDelayWidth-1:0] watch_index;
  logic [             63:0] watch_entry;

  assign watch_index = u_delay.write_index_q - age_q[OutDelayWidth-1:0] + 1'b1;
`ifdef FV_RAM_MACRO
  assign watch_entry = u_delay.g_ram[0].u_ram.u_macro.mem_q[watch_index];
`else
  assign watch_entry = u_delay.g_ram[0].u_ram.mem_q[watch_index];
`endif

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
      if ((distance_i != '0) && (fresh_q < AgeWidth'(distance_i))) begin
        nothing_from_before_reset : assert (!valid);
      end

      // induction helpers: pointer against the cycle count, the watched record in its entry
      helper_fresh : assert (fresh_q <= AgeMax);
      if (fresh_q != AgeMax) begin
        helper_pointer :
        assert (!u_delay.wrapped_q && (u_delay.write_index_q == fresh_q[OutDelayWidth-1:0]));
      end else begin
        helper_wrapped : assert (u_delay.wrapped_q);
      end
      if (fresh_q == '0) begin
        helper_first :
        assert (!held_valid_q && !u_delay.older_valid_q
                               && !u_delay.read_enable_q && !u_delay.read_q);
      end else begin
        helper_read_enable : assert (u_delay.read_enable_q == (distance_i > OutDelayWidth'(2)));
        helper_read_index :
        assert (u_delay.read_index_q == u_delay.write_index_q - distance_i + OutDelayWidth'(2));
      end
      if (fresh_q == AgeWidth'(1)) begin
        helper_second : assert (!u_delay.older_valid_q && !u_delay.read_q);
      end else if (fresh_q > AgeWidth'(1)) begin
        helper_read : assert (u_delay.read_q == (distance_i > OutDelayWidth'(2)));
      end
      if (armed_q && (age_q <= AgeWidth'(distance_i) + 1'b1)) begin
        helper_age : assert (fresh_q >= age_q);
      end
      if (armed_q && (age_q == AgeWidth'(1)) && (distance_i > OutDelayWidth'(1))) begin
        helper_held_valid : assert (held_valid_q == watch_valid_q);
        if (watch_valid_q) begin
          helper_held_data : assert (held_data_q == watch_data_q);
        end
      end
      if (armed_q && (age_q == AgeWidth'(2)) && (distance_i == OutDelayWidth'(2))) begin
        helper_older_valid : assert (u_delay.older_valid_q == watch_valid_q);
        if (watch_valid_q) begin
          helper_older_data : assert (u_delay.older_data_q == watch_data_q);
        end
      end
      if (armed_q && (age_q >= AgeWidth'(2)) && (age_q <= AgeWidth'(distance_i))
          && (distance_i > OutDelayWidth'(2))) begin
        helper_entry_valid : assert (watch_entry[Width] == watch_valid_q);
        if (watch_valid_q) begin
          helper_entry_data : assert (watch_entry[Width-1:0] == watch_data_q);
        end
      end
    end
  end

endmodule
