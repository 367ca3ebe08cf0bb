`timescale 1ns / 1ps

module tb_gate_reset;
  import nb_pkg::*;

  localparam int unsigned RunCycles = 400;
  localparam logic [ApbAddrWidth-1:0] AddrId = 'h000;
  localparam logic [ApbAddrWidth-1:0] AddrConfig = 'h004;
  localparam logic [ApbAddrWidth-1:0] AddrUnmapped = 'hFFC;
  localparam logic [ApbDataWidth-1:0] IdObject = 32'h4E42_0100;
  localparam int unsigned ControlWidth = ObjLinks + 6;

  `include "nb_gate_dut.svh"

  // control outputs
  wire [ControlWidth-1:0] control = {
    lnk_tready, dec_valid, irq, pready, pslverr, spy_tvalid, spy_tlast
  };

  int unsigned num_trees = 8;
  int unsigned errors = 0;
  int unsigned checked = 0;
  bit watch = 1'b0;

  // known from the second cycle of reset on
  always @(negedge clk) begin
    if (watch) begin
      checked++;
      if ($isunknown(control)) begin
        errors++;
        if (errors <= 10) begin
          $display(
              "%t unknown control output: lnk_tready %b dec_valid %b irq %b pready %b pslverr %b spy_tvalid %b spy_tlast %b",
              $time, lnk_tready, dec_valid, irq, pready, pslverr, spy_tvalid, spy_tlast);
        end
      end
    end
  end

  task automatic apb_read(input logic [ApbAddrWidth-1:0] addr, output logic [ApbDataWidth-1:0] data,
                          output logic error);
    logic timed_out;
    apb_access(1'b0, addr, '0, data, error, timed_out);
    if (timed_out) begin
      errors++;
      $display("%t read of 0x%03h got no pready", $time, addr);
    end
  endtask

  task automatic expect_read(input logic [ApbAddrWidth-1:0] addr,
                             input logic [ApbDataWidth-1:0] mask,
                             input logic [ApbDataWidth-1:0] expected, input logic expected_error);
    logic [ApbDataWidth-1:0] data;
    logic error;
    apb_read(addr, data, error);
    if (error !== expected_error || (!expected_error && (data & mask) !== expected)) begin
      errors++;
      $display("%t read of 0x%03h gave 0x%08h error %b, expected 0x%08h error %b", $time, addr,
               data & mask, error, expected, expected_error);
    end else begin
      $display("read of 0x%03h gave 0x%08h error %b", addr, data & mask, error);
    end
  endtask

  initial begin
    drive_idle();
    void'($value$plusargs("num_trees=%d", num_trees));

    repeat (2) @(posedge clk);
    watch = 1'b1;
    repeat (ResetCycles - 2) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (RunCycles) @(posedge clk);

    // register port after reset, values from the register map
    expect_read(AddrId, '1, IdObject, 1'b0);
    expect_read(AddrConfig, 32'h0000_01FF, num_trees, 1'b0);
    expect_read(AddrUnmapped, '0, '0, 1'b1);
    repeat (8) @(posedge clk);

    if (checked == 0) begin
      errors++;
      $display("no cycle was checked");
    end
    $display("%0d cycles checked, %0d errors", checked, errors);
    if (errors == 0) $display("GATE RESET PASSED");
    else $display("GATE RESET FAILED");
    $finish;
  end

endmodule
