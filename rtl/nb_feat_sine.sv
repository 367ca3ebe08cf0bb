`include "nb_assert.svh"

module nb_feat_sine
  import nb_pkg::*;
(
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     write_i,
    input  logic [SineIndexWidth-1:0]                write_index_i,
    input  logic [     SineWidth-1:0]                write_data_i,
    input  logic [SineIndexWidth-1:0]                read_index_i,
    output logic [     SineWidth-1:0]                read_data_o,
    output logic [   SineEntries-1:0][SineWidth-1:0] table_o
);

  logic [SineEntries-1:0][SineWidth-1:0] table_q;

  // entries reset to 0, the reset value of the SINE registers
  for (genvar entry = 0; entry < SineEntries; entry++) begin : g_entry
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        table_q[entry] <= '0;
      end else if (write_i && write_index_i == SineIndexWidth'(entry)) begin
        table_q[entry] <= write_data_i;
      end
    end
  end

  assign read_data_o = table_q[read_index_i];
  assign table_o     = table_q;

  // assertions
  `NB_ASSERT_KNOWN(WriteKnown, write_i)
  `NB_ASSERT(WriteFieldsKnown, write_i |-> !$isunknown({write_index_i, write_data_i}))
  `NB_ASSERT_INIT(IndexFits, SineEntries == (1 << SineIndexWidth))

endmodule
