// platform macros for the netlist, with the behavior of the platform's own models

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

  // Read before write. As in the platform model, the read data is unknown after a cycle
  // without ce_in, and an unknown write enable or address with ce_in corrupts every word.
  always_ff @(posedge clk) begin
    if (ce_in === 1'b1 && $isunknown({we_in, addr_in})) begin
      for (int i = 0; i < Depth; i++) begin
        mem_q[i] <= 'x;
      end
      rd_out <= 'x;
    end else if (ce_in === 1'b1) begin
      if (we_in) begin
        mem_q[addr_in] <= wd_in;
      end
      rd_out <= mem_q[addr_in];
    end else begin
      rd_out <= 'x;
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

module fakeregfile_64x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 5:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  logic [63:0] mem_q[64];

  // an unknown write enable, or an unknown address with the enable, corrupts every word
  always_ff @(posedge wclk) begin
    if ($isunknown(wen_in) || (wen_in && $isunknown(waddr_in))) begin
      for (int i = 0; i < 64; i++) begin
        mem_q[i] <= 'x;
      end
    end else if (wen_in) begin
      mem_q[waddr_in] <= (mem_q[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // no read data after a cycle without a read, nor for the word written on the same edge
  always_ff @(posedge rclk) begin
    if (ren_in && !(wen_in && (waddr_in == raddr_in))) begin
      rdata_out <= mem_q[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

endmodule
