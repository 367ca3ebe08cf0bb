// register file macro with the timing of its liberty view: both addresses are taken at the
// rising edge and the read data follows it. A cycle without a read, or a read of the word
// written on the same edge, gives free data.
module fakeregfile_64x64 (
    output logic [63:0] rdata_out,
    input  logic [ 5:0] raddr_in,
    input  logic        ren_in,
    input  logic        rclk,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    input  logic        wen_in,
    input  logic        wclk
);

  logic [63:0] mem_q[64];

  (* anyseq *) logic [63:0] undefined;

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem_q[waddr_in] <= (mem_q[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always_ff @(posedge rclk) begin
    if (ren_in && !(wen_in && (waddr_in == raddr_in))) begin
      rdata_out <= mem_q[raddr_in];
    end else begin
      rdata_out <= undefined;
    end
  end

endmodule
