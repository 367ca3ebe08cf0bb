// simulation models of the platform macros behind their pin names, for the
// synthesized netlist. They behave as the behavioral models of the RAM
// wrappers, with storage and read data unknown until written.

module nb_gate_ram_sp #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 256,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic                 clk,
    input  logic                 ce_in,
    input  logic                 we_in,
    input  logic [AddrWidth-1:0] addr_in,
    input  logic [    Width-1:0] wd_in,
    output logic [    Width-1:0] rd_out
);

  logic [Width-1:0] mem_q[Depth];

  // read before write
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem_q[addr_in] <= wd_in;
      end
      rd_out <= mem_q[addr_in];
    end
  end

endmodule

module fakeram7_256x32 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [31:0] wd_in,
    output logic [31:0] rd_out
);

  nb_gate_ram_sp #(
      .Width(32),
      .Depth(256)
  ) u_ram (
      .clk,
      .ce_in,
      .we_in,
      .addr_in,
      .wd_in,
      .rd_out
  );

endmodule

module fakeram7_256x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  nb_gate_ram_sp #(
      .Width(256),
      .Depth(256)
  ) u_ram (
      .clk,
      .ce_in,
      .we_in,
      .addr_in,
      .wd_in,
      .rd_out
  );

endmodule
