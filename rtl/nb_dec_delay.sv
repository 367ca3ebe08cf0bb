`include "nb_assert.svh"

module nb_dec_delay
  import nb_pkg::*;
#(
    parameter int unsigned Width = 127,
    parameter int unsigned BankWidth = 64
) (
    input  logic                     clk_i,
    // assertions sample the reset in their disable condition, the flops use it asynchronously
    // verilator lint_off SYNCASYNCNET
    input  logic                     rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                     valid_i,
    input  logic [        Width-1:0] data_i,
    input  logic [OutDelayWidth-1:0] distance_i,
    output logic                     valid_o,
    output logic [        Width-1:0] data_o
);

  localparam int unsigned Depth = OutDelayDepth;
  localparam int unsigned NumBanks = (Width + BankWidth - 1) / BankWidth;

  typedef logic [OutDelayWidth-1:0] index_t;

  `NB_ASSERT_INIT(depth_matches_index, Depth == (1 << OutDelayWidth))

  // write pointer, one entry per cycle
  index_t write_index_q;
  index_t read_index;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_index_q <= '0;
    end else begin
      write_index_q <= write_index_q + 1'b1;
    end
  end

  assign read_index = write_index_q - distance_i;

  // valid bits, reset so that entries not yet written read as empty
  logic [Depth-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q[write_index_q] <= valid_i;
    end
  end

  // data banks
  // The record is kept in banks of at most 64 x 64 bits because the flow maps no larger
  // array to flops. The data needs no reset, since an entry is read only with its valid bit.
  logic [Width-1:0] read_data;

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    localparam int unsigned Lsb = BankWidth * b;
    localparam int unsigned Size = (Width - Lsb < BankWidth) ? Width - Lsb : BankWidth;

    logic [Size-1:0] entry_q[Depth];

    always_ff @(posedge clk_i) begin
      entry_q[write_index_q] <= data_i[Lsb+:Size];
    end

    assign read_data[Lsb+:Size] = entry_q[read_index];
  end

  // distance 0 bypasses the banks
  always_comb begin
    if (distance_i == '0) begin
      valid_o = valid_i;
      data_o  = data_i;
    end else begin
      valid_o = valid_q[read_index];
      data_o  = read_data;
    end
  end

  `NB_ASSERT_KNOWN(valid_in_known, valid_i)
  `NB_ASSERT_KNOWN(distance_known, distance_i)
  `NB_ASSERT_KNOWN(valid_out_known, valid_o)
  `NB_ASSERT(data_out_known, valid_o |-> !$isunknown(data_o))

endmodule
