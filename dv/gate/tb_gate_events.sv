`timescale 1ns / 1ps

module tb_gate_events;
  import nb_pkg::*;

  localparam int unsigned MaxEvents = 64;
  localparam int unsigned Lead = 2;
  localparam int unsigned RecordWidth = BeatsPerEvent * ObjLinkWidth;
  localparam int unsigned PollLimit = 4000;
  localparam int unsigned RunSlots = 120;
  // decision latency of the object build, from beat 3 of a lead-0 record in phase 2
  localparam int unsigned Latency = 22;

  `include "nb_gate_dut.svh"

  // expected decisions from the reference model
  logic        [        CrossingWidth-1:0] event_crossing [MaxEvents];
  logic        [         PayloadWidth-1:0] event_payload  [MaxEvents];
  logic        [             NumAlgos-1:0] expect_word    [MaxEvents];
  logic                                    expect_accept  [MaxEvents];
  logic                                    expect_error   [MaxEvents];
  logic        [           EpochWidth-1:0] expect_epoch   [MaxEvents];
  logic        [NumClasses*ScoreWidth-1:0] expect_score   [MaxEvents];
  longint                                  last_beat      [MaxEvents];
  int unsigned                             num_events = 0;

  longint                                  cycle = 0;
  longint                                  base = -1;
  int unsigned                             errors = 0;
  int unsigned                             decisions = 0;
  longint                                  latency = -1;
  string                                   case_dir;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $display("%t cycle %0d: %s", $time, cycle, message);
  endtask

  task automatic apb_checked(input logic write, input logic [ApbAddrWidth-1:0] addr,
                             input logic [ApbDataWidth-1:0] data,
                             output logic [ApbDataWidth-1:0] rdata, output logic error);
    logic timed_out;
    apb_access(write, addr, data, rdata, error, timed_out);
    if (timed_out) fail($sformatf("no pready for 0x%03h", addr));
  endtask

  task automatic run_commands(input string path);
    int fd;
    string op;
    logic [ApbAddrWidth-1:0] addr;
    logic [ApbDataWidth-1:0] data;
    logic [ApbDataWidth-1:0] mask;
    logic [ApbDataWidth-1:0] rdata;
    logic error;
    int delay;
    int polls;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot read %s", path));
      return;
    end
    while ($fscanf(
        fd, "%s", op
    ) == 1) begin
      if (op == "w") begin
        void'($fscanf(fd, "%h %h", addr, data));
        apb_checked(1'b1, addr, data, rdata, error);
        if (error !== 1'b0) fail($sformatf("write of 0x%08h to 0x%03h refused", data, addr));
      end else if (op == "s") begin
        // the run starts RESYNC_DELAY cycles after the edge that sees the pulse
        void'($fscanf(fd, "%d", delay));
        @(negedge clk);
        ttc_resync = 1'b1;
        base = cycle + 1 + delay;
        @(negedge clk);
        ttc_resync = 1'b0;
      end else if (op == "p") begin
        void'($fscanf(fd, "%h %h %h", addr, mask, data));
        polls = 0;
        do begin
          apb_checked(1'b0, addr, '0, rdata, error);
          polls++;
        end while ((rdata & mask) !== data && polls < PollLimit);
        if ((rdata & mask) !== data)
          fail($sformatf(
               "0x%03h reads 0x%08h, expected 0x%08h under 0x%08h", addr, rdata, data, mask));
        else $display("cycle %0d: 0x%03h reads 0x%08h", cycle, addr, rdata);
      end else begin
        fail($sformatf("unknown command %s in %s", op, path));
      end
    end
    $fclose(fd);
  endtask

  task automatic read_events(input string path);
    int fd;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot read %s", path));
      return;
    end
    while (num_events < MaxEvents && $fscanf(
        fd,
        "%h %h %h %h %h %h %h",
        event_crossing[num_events],
        event_payload[num_events],
        expect_word[num_events],
        expect_accept[num_events],
        expect_error[num_events],
        expect_epoch[num_events],
        expect_score[num_events]
    ) == 7)
      num_events++;
    $fclose(fd);
    if (num_events == 0) fail($sformatf("no events in %s", path));
  endtask

  // link records, each sent Lead slots ahead of the slot that reads it
  always @(negedge clk) begin
    lnk_tvalid = '0;
    lnk_tlast  = '0;
    if (base >= 0) begin
      for (int e = 0; e < num_events; e++) begin
        longint start;
        start = base + 4 * longint'(event_crossing[e]) - 5 - 4 * Lead;
        if (cycle + 1 >= start && cycle + 1 < start + BeatsPerEvent) begin
          int unsigned b;
          b = int'(cycle + 1 - start);
          for (int l = 0; l < ObjLinks; l++) begin
            lnk_tvalid[l] = 1'b1;
            lnk_tdata[l]  = event_payload[e][RecordWidth*l+ObjLinkWidth*b+:ObjLinkWidth];
            lnk_tuser[l]  = {BeatWidth'(b), event_crossing[e]};
            lnk_tlast[l]  = b == BeatsPerEvent - 1;
          end
          if (b == BeatsPerEvent - 1) last_beat[e] = cycle + 1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && lnk_tvalid != '0 && lnk_tready !== '1) fail($sformatf("tready %b", lnk_tready));
  end

  // decisions in order against the model
  always @(negedge clk) begin
    if (rst_n && dec_valid === 1'b1) begin
      if (decisions >= num_events) begin
        fail($sformatf(
             "decision for crossing %0d beyond the %0d events sent", dec_crossing, num_events));
      end else begin
        int unsigned e;
        longint this_latency;
        e = decisions;
        // dec_valid_o is high in the cycle after the edge that set it
        this_latency = cycle + 1 - last_beat[e];
        if (latency < 0) latency = this_latency;
        if (dec_crossing !== event_crossing[e] || dec_word !== expect_word[e] ||
            dec_accept !== expect_accept[e] || dec_error !== expect_error[e] ||
            dec_epoch !== expect_epoch[e] || dec_score !== expect_score[e] ||
            dec_playback !== 1'b0)
          fail($sformatf(
               "event %0d: crossing %0d word %08h accept %b error %b epoch %0d score %h, expected crossing %0d word %08h accept %b error %b epoch %0d score %h",
               e,
               dec_crossing,
               dec_word,
               dec_accept,
               dec_error,
               dec_epoch,
               dec_score,
               event_crossing[e],
               expect_word[e],
               expect_accept[e],
               expect_error[e],
               expect_epoch[e],
               expect_score[e]
               ));
        if (this_latency != Latency + 4 * Lead)
          fail($sformatf(
               "event %0d left %0d cycles after its last beat, expected %0d",
               e,
               this_latency,
               Latency + 4 * Lead
               ));
      end
      decisions++;
    end else if (rst_n && dec_valid !== 1'b0) begin
      fail("dec_valid unknown");
    end
  end

  initial begin
    drive_idle();
    if (!$value$plusargs("case=%s", case_dir)) case_dir = ".";

    read_events({case_dir, "/events.txt"});
    repeat (ResetCycles) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (4) @(posedge clk);

    run_commands({case_dir, "/commands.txt"});
    if (base < 0) fail("the commands never started a run");
    else wait (cycle >= base + 4 * RunSlots);

    if (decisions != num_events)
      fail($sformatf("%0d decisions for %0d events", decisions, num_events));
    $display("%0d events, %0d decisions, latency %0d cycles from the last beat, %0d errors",
             num_events, decisions, latency, errors);
    if (errors == 0) $display("GATE EVENTS PASSED");
    else $display("GATE EVENTS FAILED");
    $finish;
  end

endmodule
