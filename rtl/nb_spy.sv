`include "nb_assert.svh"

module nb_spy
  import nb_pkg::*;
#(
    parameter int unsigned DecisionDelay = 20,
    parameter int unsigned PlaybackDueDelay = 18
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // slot timing
    input  logic                          running_i,
    input  logic                          slot_start_i,
    input  logic                          window_open_i,
    // capture at the read
    input  logic                          evt_read_i,
    input  logic                          evt_valid_i,
    input  payload_t                      evt_payload_i,
    // only the playback bit, causes and link errors of the tag are stored
    // verilator lint_off UNUSEDSIGNAL
    input  tag_t                          evt_tag_i,
    // verilator lint_on UNUSEDSIGNAL
    // early decision
    input  logic                          dec_valid_i,
    // the spy stores no scores, and a captured decision is never a replayed one
    // verilator lint_off UNUSEDSIGNAL
    input  decision_t                     dec_i,
    // verilator lint_on UNUSEDSIGNAL
    input  algo_vec_t                     due_i,
    // playback into nb_lnk
    output logic                          pb_active_o,
    output logic                          pb_valid_o,
    output payload_t                      pb_payload_o,
    output err_cause_t                    pb_cause_o,
    output link_mask_t                    pb_link_err_o,
    // playback due vectors into nb_dec
    output logic                          pb_due_valid_o,
    output algo_vec_t                     pb_due_o,
    output logic                          playing_o,
    // registers
    input  logic                          reg_req_i,
    input  logic                          reg_write_i,
    input  logic       [ApbAddrWidth-1:0] reg_addr_i,
    input  logic       [ApbDataWidth-1:0] reg_wdata_i,
    output logic       [ApbDataWidth-1:0] reg_rdata_o,
    output logic                          reg_err_o,
    output logic                          stopped_o,
    output logic                          done_o,
    // readout stream
    output logic       [            63:0] spy_tdata_o,
    output logic                          spy_tlast_o,
    output logic                          spy_tvalid_o,
    input  logic                          spy_tready_i
);

  // ring geometry
  localparam int unsigned Entries = 512;
  localparam int unsigned IndexWidth = $clog2(Entries);
  localparam int unsigned CountWidth = IndexWidth + 1;
  localparam int unsigned MacroDepth = 256;
  localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
  localparam int unsigned Halves = Entries / MacroDepth;
  localparam int unsigned Banks = 4;
  localparam int unsigned BankWidth = PayloadWidth / Banks;
  localparam int unsigned InfoWords = 3;
  localparam int unsigned InfoWordWidth = 32;
  localparam int unsigned WordTrigger = 0;
  localparam int unsigned WordDue = 1;
  localparam int unsigned WordInfo = 2;

  // readout stream
  localparam int unsigned StreamBeatWidth = 64;
  localparam int unsigned BeatsPerBank = BankWidth / StreamBeatWidth;
  localparam int unsigned ChunkIndexWidth = 3;
  localparam int unsigned ChunkInfo = Banks;
  localparam int unsigned ChunkSlots = 2;
  localparam int unsigned ChunkCountWidth = 2;
  localparam int unsigned BeatIndexWidth = 2;

  // capture and playback delay lines
  localparam int unsigned MarkStages = DecisionDelay - 1;
  localparam int unsigned DueSlots = 8;
  localparam int unsigned DuePtrWidth = $clog2(DueSlots);

  // registers
  localparam logic [ApbAddrWidth-1:0] AddrCtrl = ApbAddrWidth'('hA00);
  localparam logic [ApbAddrWidth-1:0] AddrStatus = ApbAddrWidth'('hA04);
  localparam logic [ApbAddrWidth-1:0] AddrFirst = ApbAddrWidth'('hA08);
  localparam logic [ApbAddrWidth-1:0] AddrStart = ApbAddrWidth'('hA0C);
  localparam logic [ApbAddrWidth-1:0] AddrLen = ApbAddrWidth'('hA10);
  localparam int unsigned CtrlArm = 0;
  localparam int unsigned CtrlStop = 1;
  localparam int unsigned CtrlStopOnError = 2;
  localparam int unsigned CtrlRead = 3;
  localparam int unsigned CtrlPlay = 4;
  localparam int unsigned StatusCountLsb = 16;

  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [CountWidth-1:0] count_t;
  typedef logic [MacroAddrWidth-1:0] macro_addr_t;
  typedef logic [BankWidth-1:0] bank_t;
  typedef logic [InfoWordWidth-1:0] info_word_t;

  typedef enum logic [1:0] {
    CaptureIdle,
    CaptureRun,
    CaptureDrain,
    CaptureStopped
  } capture_e;

  // third word of a decision entry
  typedef struct packed {
    link_mask_t link_err;
    err_cause_t cause;
    logic       error;
    logic       accept;
    epoch_t     epoch;
    crossing_t  crossing;
  } dec_info_t;

  // beat 16 of an entry, causes in register order
  typedef struct packed {
    logic [63:42] reserved_top;
    logic         error;
    logic         accept;
    epoch_t       epoch;
    logic [31:28] reserved_link;
    link_mask_t   link_err;
    logic [23:22] reserved_cause;
    logic         model;
    logic         resync;
    logic         late;
    logic         misaligned;
    logic         missing;
    logic         framing;
    logic [15:12] reserved_crossing;
    crossing_t    crossing;
  } info_beat_t;

  typedef struct packed {
    err_cause_t cause;
    link_mask_t link_err;
  } carried_t;

  `NB_ASSERT_INIT(delay_fits, DecisionDelay >= 3)
  `NB_ASSERT_INIT(
      due_delay_fits,
      (PlaybackDueDelay >= 2) && ((PlaybackDueDelay + SlotCycles - 1) / SlotCycles < DueSlots))
  `NB_ASSERT_INIT(info_fits, $bits(dec_info_t) == InfoWordWidth)
  `NB_ASSERT_INIT(beat_fits, $bits(info_beat_t) == StreamBeatWidth)
  `NB_ASSERT_INIT(bank_is_beats, BeatsPerBank == 4)

  // register decode
  logic ctrl_hit;
  logic status_hit;
  logic first_hit;
  logic start_hit;
  logic len_hit;
  logic ctrl_write;
  logic len_write;
  logic start_write;
  logic [3:0] command;
  logic multiple_commands;
  logic ctrl_refused;
  logic len_refused;
  logic busy;
  logic arm_go;
  logic stop_go;
  logic read_go;
  logic play_go;
  count_t wdata_len;

  // capture state
  capture_e state_q, state_d;
  logic   stop_on_error_q;
  index_t start_q;
  count_t len_q;
  index_t first_q, first_d;
  count_t count_q, count_d;
  index_t wr_index_q, wr_index_d;
  index_t dec_index_q, dec_index_d;
  logic read_mark_q;
  logic captured;
  logic error_stop;
  logic [MarkStages-1:0] mark_q;
  carried_t [MarkStages-1:0] carried_q;
  logic marks_empty;
  logic dec_write;
  logic stopped_q;
  dec_info_t dec_info;

  // readout state
  logic reading_q;
  index_t rd_index_q;
  logic [ChunkIndexWidth-1:0] rd_chunk_q;
  count_t rd_left_q;
  count_t out_left_q;
  logic rd_issue;
  logic issue_q;
  logic [ChunkIndexWidth-1:0] issue_chunk_q;
  logic issue_half_q;
  bank_t chunk_data;
  bank_t [ChunkSlots-1:0] fifo_data_q;
  logic [ChunkSlots-1:0] fifo_info_q;
  logic fifo_wr_ptr_q;
  logic fifo_rd_ptr_q;
  logic [ChunkCountWidth-1:0] fifo_count_q;
  logic [BeatIndexWidth-1:0] beat_q;
  logic head_info;
  logic head_last_beat;
  logic transfer;
  logic pop;
  logic read_done;

  // playback state
  logic playing_q;
  logic pb_wait_q;
  index_t pb_index_q;
  count_t pb_left_q;
  logic [1:0] slot_phase_q;
  logic pb_read;
  logic pb_read_q;
  logic pb_half_q;
  logic present;
  // the replayed entry takes only its causes and link errors from the third word
  // verilator lint_off UNUSEDSIGNAL
  dec_info_t pb_info;
  // verilator lint_on UNUSEDSIGNAL
  logic play_done;
  logic [PlaybackDueDelay-1:0] due_line_q;
  algo_vec_t [DueSlots-1:0] due_fifo_q;
  logic [DuePtrWidth-1:0] due_wr_ptr_q;
  logic [DuePtrWidth-1:0] due_rd_ptr_q;
  logic [DuePtrWidth:0] due_count_q;
  logic done_q;

  // ram ports
  bank_t [Banks-1:0][Halves-1:0] pay_rdata;
  info_word_t [InfoWords-1:0][Halves-1:0] info_rdata;
  info_word_t [InfoWords-1:0] info_wdata;
  macro_addr_t read_addr;
  logic read_half;

  // register access
  assign ctrl_hit = reg_addr_i == AddrCtrl;
  assign status_hit = reg_addr_i == AddrStatus;
  assign first_hit = reg_addr_i == AddrFirst;
  assign start_hit = reg_addr_i == AddrStart;
  assign len_hit = reg_addr_i == AddrLen;

  assign ctrl_write = reg_req_i && reg_write_i && ctrl_hit;
  assign len_write = reg_req_i && reg_write_i && len_hit;
  assign start_write = reg_req_i && reg_write_i && start_hit;

  assign command = {
    reg_wdata_i[CtrlPlay], reg_wdata_i[CtrlRead], reg_wdata_i[CtrlStop], reg_wdata_i[CtrlArm]
  };
  assign multiple_commands = (command & (command - 1'b1)) != '0;
  assign busy = reading_q || playing_q;

  // a command that cannot act refuses the whole write, STOP_ON_ERROR included
  always_comb begin
    ctrl_refused = multiple_commands;
    if (reg_wdata_i[CtrlArm] && busy) begin
      ctrl_refused = 1'b1;
    end
    if (reg_wdata_i[CtrlRead] && ((state_q != CaptureStopped) || busy || (len_q == '0))) begin
      ctrl_refused = 1'b1;
    end
    if (reg_wdata_i[CtrlPlay] && ((state_q != CaptureStopped) || busy || (len_q == '0)
        || !running_i)) begin
      ctrl_refused = 1'b1;
    end
  end

  assign wdata_len = reg_wdata_i[CountWidth-1:0];
  assign len_refused = (wdata_len == '0) || (wdata_len > count_t'(Entries));

  assign arm_go = ctrl_write && !ctrl_refused && reg_wdata_i[CtrlArm];
  assign stop_go = ctrl_write && !ctrl_refused && reg_wdata_i[CtrlStop];
  assign read_go = ctrl_write && !ctrl_refused && reg_wdata_i[CtrlRead];
  assign play_go = ctrl_write && !ctrl_refused && reg_wdata_i[CtrlPlay];

  always_comb begin
    reg_rdata_o = '0;
    reg_err_o   = 1'b0;
    if (reg_req_i) begin
      if (ctrl_hit) begin
        reg_err_o = reg_write_i && ctrl_refused;
        if (!reg_write_i) begin
          reg_rdata_o[CtrlStopOnError] = stop_on_error_q;
        end
      end else if (status_hit) begin
        if (!reg_write_i) begin
          reg_rdata_o[0] = state_q == CaptureRun;
          reg_rdata_o[1] = state_q == CaptureStopped;
          reg_rdata_o[2] = reading_q;
          reg_rdata_o[3] = playing_q;
          reg_rdata_o[StatusCountLsb+:CountWidth] = count_q;
        end
      end else if (first_hit) begin
        if (!reg_write_i) begin
          reg_rdata_o[IndexWidth-1:0] = first_q;
        end
      end else if (start_hit) begin
        if (!reg_write_i) begin
          reg_rdata_o[IndexWidth-1:0] = start_q;
        end
      end else if (len_hit) begin
        reg_err_o = reg_write_i && len_refused;
        if (!reg_write_i) begin
          reg_rdata_o[CountWidth-1:0] = len_q;
        end
      end else begin
        reg_err_o = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stop_on_error_q <= 1'b1;
      start_q         <= '0;
      len_q           <= '0;
    end else begin
      if (ctrl_write && !ctrl_refused) begin
        stop_on_error_q <= reg_wdata_i[CtrlStopOnError];
      end
      if (start_write) begin
        start_q <= reg_wdata_i[IndexWidth-1:0];
      end
      if (len_write && !len_refused) begin
        len_q <= wdata_len;
      end
    end
  end

  // capture at the read
  assign captured = read_mark_q && evt_valid_i && !evt_tag_i.playback;
  assign error_stop = captured && stop_on_error_q && (evt_tag_i.cause != '0);
  assign marks_empty = !read_mark_q && (mark_q == '0);
  assign dec_write = mark_q[MarkStages-1] && !arm_go;

  always_comb begin
    state_d = state_q;
    first_d = first_q;
    count_d = count_q;
    wr_index_d = wr_index_q;
    dec_index_d = dec_index_q;

    if (captured) begin
      wr_index_d = wr_index_q + 1'b1;
      if (count_q == count_t'(Entries)) begin
        first_d = first_q + 1'b1;
      end else begin
        count_d = count_q + 1'b1;
      end
    end
    if (dec_write) begin
      dec_index_d = dec_index_q + 1'b1;
    end

    unique case (state_q)
      CaptureRun: begin
        if (stop_go || error_stop) begin
          state_d = CaptureDrain;
        end
      end
      CaptureDrain: begin
        if (marks_empty) begin
          state_d = CaptureStopped;
        end
      end
      default: ;
    endcase

    if (arm_go) begin
      state_d = CaptureRun;
      first_d = '0;
      count_d = '0;
      wr_index_d = '0;
      dec_index_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= CaptureIdle;
      first_q     <= '0;
      count_q     <= '0;
      wr_index_q  <= '0;
      dec_index_q <= '0;
      read_mark_q <= 1'b0;
      mark_q      <= '0;
      stopped_q   <= 1'b0;
    end else begin
      state_q     <= state_d;
      first_q     <= first_d;
      count_q     <= count_d;
      wr_index_q  <= wr_index_d;
      dec_index_q <= dec_index_d;
      read_mark_q <= evt_read_i && (state_q == CaptureRun) && !arm_go;
      if (arm_go) begin
        mark_q <= '0;
      end else begin
        mark_q <= {mark_q[MarkStages-2:0], captured};
      end
      stopped_q <= (state_q == CaptureDrain) && marks_empty && !arm_go;
    end
  end

  // causes and link errors ride beside the marks, qualified by them
  always_ff @(posedge clk_i) begin
    carried_q <= {carried_q[MarkStages-2:0], carried_t'({evt_tag_i.cause, evt_tag_i.link_err})};
  end

  always_comb begin
    dec_info          = '0;
    dec_info.link_err = carried_q[MarkStages-1].link_err;
    dec_info.cause    = carried_q[MarkStages-1].cause;
    dec_info.error    = dec_i.error;
    dec_info.accept   = dec_i.accept;
    dec_info.epoch    = dec_i.epoch;
    dec_info.crossing = dec_i.crossing;
  end

  assign info_wdata[WordTrigger] = dec_i.word;
  assign info_wdata[WordDue] = due_i;
  assign info_wdata[WordInfo] = dec_info;

  // readout issue, five chunks per entry: four payload banks, then the decision words
  assign rd_issue = reading_q && (rd_left_q != '0)
      && ((fifo_count_q + ChunkCountWidth'(issue_q)) < ChunkCountWidth'(ChunkSlots));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reading_q     <= 1'b0;
      rd_index_q    <= '0;
      rd_chunk_q    <= '0;
      rd_left_q     <= '0;
      out_left_q    <= '0;
      issue_q       <= 1'b0;
      issue_chunk_q <= '0;
      issue_half_q  <= 1'b0;
    end else begin
      if (read_go) begin
        reading_q  <= 1'b1;
        rd_index_q <= first_q + start_q;
        rd_chunk_q <= '0;
        rd_left_q  <= len_q;
        out_left_q <= len_q;
      end else begin
        if (rd_issue) begin
          if (rd_chunk_q == ChunkIndexWidth'(ChunkInfo)) begin
            rd_chunk_q <= '0;
            rd_index_q <= rd_index_q + 1'b1;
            rd_left_q  <= rd_left_q - 1'b1;
          end else begin
            rd_chunk_q <= rd_chunk_q + 1'b1;
          end
        end
        if (transfer && spy_tlast_o) begin
          out_left_q <= out_left_q - 1'b1;
        end
        if (read_done) begin
          reading_q <= 1'b0;
        end
      end
      issue_q       <= rd_issue;
      issue_chunk_q <= rd_chunk_q;
      issue_half_q  <= rd_index_q[IndexWidth-1];
    end
  end

  // chunk select from the macro outputs
  always_comb begin
    info_beat_t beat16;
    dec_info_t  info;
    info = dec_info_t'(info_rdata[WordInfo][issue_half_q]);
    beat16 = '0;
    beat16.error = info.error;
    beat16.accept = info.accept;
    beat16.epoch = info.epoch;
    beat16.link_err = info.link_err;
    beat16.model = info.cause.model;
    beat16.resync = info.cause.resync;
    beat16.late = info.cause.late;
    beat16.misaligned = info.cause.misaligned;
    beat16.missing = info.cause.missing;
    beat16.framing = info.cause.framing;
    beat16.crossing = info.crossing;
    chunk_data = '0;
    if (issue_chunk_q == ChunkIndexWidth'(ChunkInfo)) begin
      chunk_data[StreamBeatWidth-1:0] = beat16;
      chunk_data[StreamBeatWidth+:StreamBeatWidth] = {
        info_rdata[WordDue][issue_half_q], info_rdata[WordTrigger][issue_half_q]
      };
    end else begin
      for (int unsigned b = 0; b < Banks; b++) begin
        if (issue_chunk_q == ChunkIndexWidth'(b)) begin
          chunk_data = pay_rdata[b][issue_half_q];
        end
      end
    end
  end

  // chunk fifo and beat serializer
  assign head_info = fifo_info_q[fifo_rd_ptr_q];
  assign head_last_beat = head_info ? (beat_q == BeatIndexWidth'(1))
      : (beat_q == BeatIndexWidth'(BeatsPerBank - 1));
  assign spy_tvalid_o = fifo_count_q != '0;
  assign spy_tlast_o = spy_tvalid_o && head_info && head_last_beat;
  assign spy_tdata_o = fifo_data_q[fifo_rd_ptr_q][beat_q*StreamBeatWidth+:StreamBeatWidth];
  assign transfer = spy_tvalid_o && spy_tready_i;
  assign pop = transfer && head_last_beat;
  assign read_done = transfer && spy_tlast_o && (out_left_q == count_t'(1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_wr_ptr_q <= 1'b0;
      fifo_rd_ptr_q <= 1'b0;
      fifo_count_q  <= '0;
      fifo_info_q   <= '0;
      beat_q        <= '0;
    end else begin
      if (issue_q) begin
        fifo_wr_ptr_q <= !fifo_wr_ptr_q;
        fifo_info_q[fifo_wr_ptr_q] <= issue_chunk_q == ChunkIndexWidth'(ChunkInfo);
      end
      if (pop) begin
        fifo_rd_ptr_q <= !fifo_rd_ptr_q;
        beat_q <= '0;
      end else if (transfer) begin
        beat_q <= beat_q + 1'b1;
      end
      fifo_count_q <= fifo_count_q + ChunkCountWidth'(issue_q) - ChunkCountWidth'(pop);
    end
  end

  // chunk data is qualified by the fifo count
  always_ff @(posedge clk_i) begin
    if (issue_q) begin
      fifo_data_q[fifo_wr_ptr_q] <= chunk_data;
    end
  end

  // playback: the entry is read in the last cycle of a slot and handed over at the next read
  assign pb_read   = playing_q && !pb_wait_q && running_i && (slot_phase_q == 2'(SlotCycles - 1));
  assign present   = pb_read_q && playing_q && slot_start_i && !window_open_i;
  assign play_done = present && (pb_left_q == count_t'(1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      playing_q    <= 1'b0;
      pb_wait_q    <= 1'b0;
      pb_index_q   <= '0;
      pb_left_q    <= '0;
      slot_phase_q <= '0;
      pb_read_q    <= 1'b0;
      pb_half_q    <= 1'b0;
    end else begin
      if (play_go) begin
        playing_q  <= 1'b1;
        pb_wait_q  <= 1'b1;
        pb_index_q <= first_q + start_q;
        pb_left_q  <= len_q;
      end else begin
        if (slot_start_i) begin
          pb_wait_q <= 1'b0;
        end
        if (present) begin
          pb_index_q <= pb_index_q + 1'b1;
          pb_left_q  <= pb_left_q - 1'b1;
        end
        if (play_done) begin
          playing_q <= 1'b0;
        end
      end
      slot_phase_q <= slot_start_i ? 2'd1 : slot_phase_q + 1'b1;
      pb_read_q    <= pb_read;
      pb_half_q    <= pb_index_q[IndexWidth-1];
    end
  end

  assign pb_active_o = playing_q;
  assign playing_o = playing_q;
  assign pb_valid_o = present;

  assign pb_info = dec_info_t'(info_rdata[WordInfo][pb_half_q]);
  assign pb_cause_o = pb_info.cause;
  assign pb_link_err_o = pb_info.link_err;

  always_comb begin
    for (int unsigned b = 0; b < Banks; b++) begin
      pb_payload_o[b*BankWidth+:BankWidth] = pay_rdata[b][pb_half_q];
    end
  end

  // due vectors wait in a fifo, a delay line says when each one is due at nb_dec
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      due_line_q   <= '0;
      due_wr_ptr_q <= '0;
      due_rd_ptr_q <= '0;
      due_count_q  <= '0;
    end else begin
      due_line_q <= {due_line_q[PlaybackDueDelay-2:0], present};
      if (present) begin
        due_wr_ptr_q <= due_wr_ptr_q + 1'b1;
      end
      if (pb_due_valid_o) begin
        due_rd_ptr_q <= due_rd_ptr_q + 1'b1;
      end
      due_count_q <= due_count_q + (DuePtrWidth + 1)'(present) - (DuePtrWidth + 1)'(pb_due_valid_o);
    end
  end

  always_ff @(posedge clk_i) begin
    if (present) begin
      due_fifo_q[due_wr_ptr_q] <= info_rdata[WordDue][pb_half_q];
    end
  end

  assign pb_due_valid_o = due_line_q[PlaybackDueDelay-1];
  assign pb_due_o = due_fifo_q[due_rd_ptr_q];

  // interrupt causes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
    end else begin
      done_q <= read_done || play_done;
    end
  end

  assign stopped_o = stopped_q;
  assign done_o = done_q;

  // ring storage, capture and readout never run together
  assign read_addr = reading_q ? rd_index_q[MacroAddrWidth-1:0] : pb_index_q[MacroAddrWidth-1:0];
  assign read_half = reading_q ? rd_index_q[IndexWidth-1] : pb_index_q[IndexWidth-1];

  for (genvar h = 0; h < Halves; h++) begin : gen_half
    for (genvar b = 0; b < Banks; b++) begin : gen_bank
      logic we;
      logic ce;
      macro_addr_t addr;

      assign we = captured && (wr_index_q[IndexWidth-1] == 1'(h));
      assign ce = we || ((read_half == 1'(h))
          && ((rd_issue && (rd_chunk_q == ChunkIndexWidth'(b))) || pb_read));
      assign addr = we ? wr_index_q[MacroAddrWidth-1:0] : read_addr;

      nb_ram_sp #(
          .Width(BankWidth),
          .Depth(MacroDepth)
      ) u_payload (
          .clk_i,
          .ce_i   (ce),
          .we_i   (we),
          .addr_i (addr),
          .wdata_i(evt_payload_i[b*BankWidth+:BankWidth]),
          .rdata_o(pay_rdata[b][h])
      );
    end

    for (genvar w = 0; w < InfoWords; w++) begin : gen_word
      logic we;
      logic ce;
      macro_addr_t addr;

      assign we = dec_write && (dec_index_q[IndexWidth-1] == 1'(h));
      assign ce = we || ((read_half == 1'(h))
          && ((rd_issue && (rd_chunk_q == ChunkIndexWidth'(ChunkInfo))) || pb_read));
      assign addr = we ? dec_index_q[MacroAddrWidth-1:0] : read_addr;

      nb_ram_sp #(
          .Width(InfoWordWidth),
          .Depth(MacroDepth)
      ) u_decision (
          .clk_i,
          .ce_i   (ce),
          .we_i   (we),
          .addr_i (addr),
          .wdata_i(info_wdata[w]),
          .rdata_o(info_rdata[w][h])
      );
    end
  end

  // checks
  // the disable condition of each check reads the reset synchronously
  // verilator lint_off SYNCASYNCNET
  `NB_ASSERT(StreamHold, spy_tvalid_o && !spy_tready_i |=> spy_tvalid_o)
  `NB_ASSERT(StreamStable, spy_tvalid_o && !spy_tready_i |=> $stable(spy_tdata_o) && $stable
                           (spy_tlast_o))
  `NB_ASSERT_KNOWN(StreamValidKnown, spy_tvalid_o)
  `NB_ASSERT(StreamKnown, spy_tvalid_o |-> !$isunknown({spy_tdata_o, spy_tlast_o}))
  `NB_ASSERT(StreamOnlyReading, spy_tvalid_o |-> reading_q)
  `NB_ASSERT(ChunkFifoBound, fifo_count_q <= ChunkCountWidth'(ChunkSlots))
  `NB_ASSERT_NEVER(ChunkFifoOverflow,
                   issue_q && !pop && (fifo_count_q == ChunkCountWidth'(ChunkSlots)))
  `NB_ASSERT(CountBound, count_q <= count_t'(Entries))
  `NB_ASSERT(DecisionForMark, mark_q[MarkStages-1] |-> dec_valid_i)
  `NB_ASSERT(CaptureIsLive, captured |-> !evt_tag_i.playback && evt_valid_i)
  `NB_ASSERT(ReadOnlyStopped, reading_q || playing_q |-> state_q == CaptureStopped)
  `NB_ASSERT_NEVER(ReadAndPlay, reading_q && playing_q)
  `NB_ASSERT_NEVER(WriteWhileRead, (captured || dec_write) && (rd_issue || pb_read))
  `NB_ASSERT(StoppedEmpty, state_q == CaptureStopped |-> marks_empty)
  `NB_ASSERT(StoppedPulse, stopped_o |-> state_q == CaptureStopped)
  `NB_ASSERT(PresentInSlot, pb_valid_o |-> pb_active_o && slot_start_i && !window_open_i && $past
                            (pb_read))
  `NB_ASSERT(DueFifoBound, due_count_q <= (DuePtrWidth + 1)'(DueSlots))
  `NB_ASSERT(DuePopNonEmpty, pb_due_valid_o |-> due_count_q != '0)
  `NB_ASSERT_KNOWN(ControlKnown, {pb_active_o, pb_valid_o, pb_due_valid_o, playing_o, stopped_o,
                                  done_o, state_q, reading_q})
  `NB_ASSERT(PlaybackKnown, pb_valid_o |-> !$isunknown({pb_payload_o, pb_cause_o, pb_link_err_o}))
  `NB_ASSERT(DueKnown, pb_due_valid_o |-> !$isunknown(pb_due_o))
  `NB_ASSERT(RegKnown, reg_req_i |-> !$isunknown({reg_rdata_o, reg_err_o}))
  `NB_COVER(CoverBackpressure, spy_tvalid_o && !spy_tready_i)
  `NB_COVER(CoverWrap, captured && (count_q == count_t'(Entries)))
  `NB_COVER(CoverSkip, pb_read_q && playing_q && slot_start_i && window_open_i)
  // verilator lint_on SYNCASYNCNET

endmodule
