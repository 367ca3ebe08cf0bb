`include "nb_assert.svh"

// Register rules of the spy from the interface specification. The answer of an access is judged
// by the ring state of its setup cycle, loaded on the setup strobe, and an accepted write acts in
// its completion cycle.
module nb_spy_regs_ref
  import nb_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          running_i,
    input  logic                          commit_done_i,
    // register port
    input  logic                          reg_setup_i,
    input  logic                          reg_req_i,
    input  logic                          reg_write_i,
    input  logic       [ApbAddrWidth-1:0] reg_addr_i,
    input  logic       [ApbDataWidth-1:0] reg_wdata_i,
    // reference state of the ring
    input  logic                          capturing_i,
    input  logic                          stopped_i,
    input  logic                          reading_i,
    input  logic                          playing_i,
    input  spy_count_t                    count_i,
    input  spy_index_t                    first_i,
    // expected answer, commands and settings
    output logic                          refused_o,
    output logic       [ApbDataWidth-1:0] rdata_o,
    output logic                          arm_o,
    output logic                          stop_o,
    output logic                          read_o,
    output logic                          play_o,
    output logic                          stop_on_error_o,
    output spy_index_t                    start_o,
    output spy_count_t                    len_o,
    output logic                          committed_o
);

  localparam logic [ApbAddrWidth-1:0] CtrlAddr = ApbAddrWidth'('hA00);
  localparam logic [ApbAddrWidth-1:0] StatusAddr = ApbAddrWidth'('hA04);
  localparam logic [ApbAddrWidth-1:0] FirstAddr = ApbAddrWidth'('hA08);
  localparam logic [ApbAddrWidth-1:0] StartAddr = ApbAddrWidth'('hA0C);
  localparam logic [ApbAddrWidth-1:0] LenAddr = ApbAddrWidth'('hA10);

  localparam int unsigned ArmBit = 0;
  localparam int unsigned StopBit = 1;
  localparam int unsigned StopOnErrorBit = 2;
  localparam int unsigned ReadBit = 3;
  localparam int unsigned PlayBit = 4;
  localparam int unsigned CapturingBit = 0;
  localparam int unsigned StoppedBit = 1;
  localparam int unsigned ReadingBit = 2;
  localparam int unsigned PlayingBit = 3;
  localparam int unsigned CommittedBit = 4;
  localparam int unsigned CountLsb = 16;

  logic                           write_arm;
  logic                           write_stop;
  logic                           write_read;
  logic                           write_play;
  logic                           several_commands;
  logic                           busy;
  logic                           range_refused;
  logic                           ctrl_refused;
  logic       [SpyCountWidth-1:0] len_field;
  logic                           len_refused;
  logic                           mapped;
  logic                           setup_refused;
  logic       [ ApbDataWidth-1:0] setup_rdata;
  logic                           accepted;

  logic                           refused_q;
  logic       [ ApbDataWidth-1:0] rdata_q;
  logic                           stop_on_error_q;
  spy_index_t                     start_q;
  spy_count_t                     len_q;
  logic                           committed_q;

  // refusal by the state of the setup cycle
  assign write_arm = reg_wdata_i[ArmBit];
  assign write_stop = reg_wdata_i[StopBit];
  assign write_read = reg_wdata_i[ReadBit];
  assign write_play = reg_wdata_i[PlayBit];
  assign several_commands = (3'(write_arm) + 3'(write_stop) + 3'(write_read) + 3'(write_play))
      > 3'd1;
  assign busy = reading_i || playing_i;
  assign range_refused = (len_q == '0) || (spy_count_t'(start_q) >= count_i) || (len_q > count_i);
  assign ctrl_refused = several_commands || (write_arm && busy)
      || ((write_read || write_play) && (!stopped_i || busy || range_refused))
      || (write_play && !running_i);
  assign len_field = reg_wdata_i[SpyCountWidth-1:0];
  assign len_refused = (len_field == '0) || (len_field > spy_count_t'(SpyEntries));
  assign mapped = (reg_addr_i == CtrlAddr) || (reg_addr_i == StatusAddr)
      || (reg_addr_i == FirstAddr) || (reg_addr_i == StartAddr) || (reg_addr_i == LenAddr);
  assign setup_refused = !mapped || (reg_write_i && (reg_addr_i == CtrlAddr) && ctrl_refused)
      || (reg_write_i && (reg_addr_i == LenAddr) && len_refused);

  // read data of the setup cycle
  always_comb begin
    setup_rdata = '0;
    case (reg_addr_i)
      CtrlAddr:  setup_rdata[StopOnErrorBit] = stop_on_error_q;
      StatusAddr: begin
        setup_rdata[CapturingBit] = capturing_i;
        setup_rdata[StoppedBit] = stopped_i;
        setup_rdata[ReadingBit] = reading_i;
        setup_rdata[PlayingBit] = playing_i;
        setup_rdata[CommittedBit] = committed_q;
        setup_rdata[CountLsb+:SpyCountWidth] = count_i;
      end
      FirstAddr: setup_rdata[SpyIndexWidth-1:0] = first_i;
      StartAddr: setup_rdata[SpyIndexWidth-1:0] = start_q;
      LenAddr:   setup_rdata[SpyCountWidth-1:0] = len_q;
      default:   ;
    endcase
  end

  // answer held from the setup strobe to the completion cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refused_q <= 1'b0;
      rdata_q   <= '0;
    end else if (reg_setup_i) begin
      refused_q <= setup_refused;
      rdata_q   <= setup_rdata;
    end
  end

  // commands in the completion cycle
  assign accepted = reg_req_i && reg_write_i && !refused_q;
  assign arm_o = accepted && (reg_addr_i == CtrlAddr) && write_arm;
  assign stop_o = accepted && (reg_addr_i == CtrlAddr) && write_stop;
  assign read_o = accepted && (reg_addr_i == CtrlAddr) && write_read;
  assign play_o = accepted && (reg_addr_i == CtrlAddr) && write_play;

  // settings and the committed flag
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stop_on_error_q <= 1'b1;
      start_q         <= '0;
      len_q           <= '0;
      committed_q     <= 1'b0;
    end else begin
      if (accepted && (reg_addr_i == CtrlAddr)) begin
        stop_on_error_q <= reg_wdata_i[StopOnErrorBit];
      end
      if (accepted && (reg_addr_i == StartAddr)) begin
        start_q <= reg_wdata_i[SpyIndexWidth-1:0];
      end
      if (accepted && (reg_addr_i == LenAddr)) begin
        len_q <= len_field;
      end
      if (arm_o) begin
        committed_q <= 1'b0;
      end else if (commit_done_i) begin
        committed_q <= 1'b1;
      end
    end
  end

  assign refused_o = refused_q;
  assign rdata_o = rdata_q;
  assign stop_on_error_o = stop_on_error_q;
  assign start_o = start_q;
  assign len_o = len_q;
  assign committed_o = committed_q;

  // The answer is that of the last setup strobe, so it is the access's own only when the strobe
  // came in the cycle before the request. The proof assumes this rule.
  `NB_ASSERT(request_after_setup, reg_req_i |-> $past(reg_setup_i))

endmodule
