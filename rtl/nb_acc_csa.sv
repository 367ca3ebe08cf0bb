`include "nb_assert.svh"

module nb_acc_csa #(
    parameter int unsigned NumInputs = 32,
    parameter int unsigned InWidth = 12,
    parameter int unsigned Width = 17
) (
    input  logic [NumInputs-1:0][InWidth-1:0] operand_i,
    output logic [    Width-1:0]              sum_o,
    output logic [    Width-1:0]              carry_o
);

  localparam int unsigned Groups = NumInputs / 3;
  localparam int unsigned Rest = NumInputs % 3;
  localparam int unsigned NextInputs = 2 * Groups + Rest;

  `NB_ASSERT_INIT(inputs_present, NumInputs >= 1)
  `NB_ASSERT_INIT(width_holds_input, Width >= InWidth)

  logic [NumInputs-1:0][Width-1:0] operand;

  for (genvar i = 0; i < NumInputs; i++) begin : g_extend
    assign operand[i] = Width'(operand_i[i]);
  end

  if (NumInputs == 1) begin : g_one
    assign sum_o   = operand[0];
    assign carry_o = '0;
  end else if (NumInputs == 2) begin : g_two
    assign sum_o   = operand[0];
    assign carry_o = operand[1];
  end else begin : g_level
    logic [NextInputs-1:0][Width-1:0] next;

    // one row of full adders
    // The carry out of the top bit is dropped. That is exact because every operand is
    // unsigned and the total fits Width, so no partial vector can reach 2^Width.
    for (genvar g = 0; g < Groups; g++) begin : g_full_adder
      assign next[2*g] = operand[3*g] ^ operand[3*g+1] ^ operand[3*g+2];
      assign next[2*g+1] = ((operand[3*g] & operand[3*g+1]) | (operand[3*g] & operand[3*g+2])
          | (operand[3*g+1] & operand[3*g+2])) << 1;
    end

    for (genvar r = 0; r < Rest; r++) begin : g_pass
      assign next[2*Groups+r] = operand[3*Groups+r];
    end

    nb_acc_csa #(
        .NumInputs(NextInputs),
        .InWidth  (Width),
        .Width    (Width)
    ) u_next (
        .operand_i(next),
        .sum_o    (sum_o),
        .carry_o  (carry_o)
    );
  end

endmodule
