module nb_spy_ring_fv
  import nb_pkg::*;
#(
    parameter bit          Playback         = 1'b0,
    parameter int unsigned DecisionDelay    = 4,
    parameter int unsigned PlaybackDueDelay = 2
) (
    input logic                               clk_i,
    input logic                               rst_ni,
    input spy_index_t                         watch_index_i,
    // slot timing
    input logic                               running_i,
    input phase_t                             phase_i,
    input logic                               window_open_i,
    // register port
    input logic                               reg_setup_i,
    input logic                               reg_req_i,
    input logic                               reg_write_i,
    input logic            [ApbAddrWidth-1:0] reg_addr_i,
    input logic            [ApbDataWidth-1:0] reg_wdata_i,
    input logic                               commit_done_i,
    // events and decisions
    input logic                               event_read_i,
    input logic                               event_valid_i,
    input payload_t                           event_payload_i,
    input tag_t                               event_tag_i,
    input decision_t                          dec_i,
    input algo_vec_t                          due_i,
    // ring contents other than the watched entry
    input spy_payload_rd_t                    payload_free_i,
    input spy_words_rd_t                      words_free_i,
    // readout stream
    input logic                               spy_tready_i
);

  localparam int unsigned EntryBeats = 18;
  localparam int unsigned BeatWidth = 64;
  localparam int unsigned PayloadBeats = PayloadWidth / BeatWidth;
  localparam int unsigned PendingStages = DecisionDelay - 1;

  typedef logic [$clog2(EntryBeats)-1:0] beat_t;

  // reset first
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume_reset_first : assume (!rst_ni);
    end
  end

  // watched ring index, fixed from the start
  spy_index_t watch_q;

  always_ff @(posedge clk_i) begin
    if (!started_q) begin
      watch_q <= watch_index_i;
    end
  end

  // slot timing as nb_ttc gives it: while running the phase steps every cycle, a slot starts in
  // phase 0, and at most one event is read per slot, in its first cycle
  logic   running_q;
  phase_t phase_q;
  logic   slot_start;

  always_ff @(posedge clk_i) begin
    running_q <= running_i;
    phase_q   <= phase_i;
  end

  assign slot_start = running_i && (phase_i == '0);

  always_comb begin
    if (!rst_ni) begin
      assume_quiet_in_reset : assume (!running_i && !event_read_i);
    end
    if (started_q && running_q && running_i) begin
      assume_phase_steps : assume (phase_i == phase_q + phase_t'(1));
    end
    if (event_read_i) begin
      assume_read_in_slot : assume (slot_start);
    end
  end

  // the event record of a read follows it by one cycle, as nb_lnk registers it, and only then
  logic event_read_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_read_q <= 1'b0;
    end else begin
      event_read_q <= event_read_i;
    end
  end

  always_comb begin
    if (started_q) begin
      assume_record_after_read : assume (event_valid_i == event_read_q);
    end
  end

  // the design under test
  logic                      arm_go;
  logic                      stop_go;
  logic                      read_go;
  logic                      play_go;
  logic                      stop_on_error;
  spy_index_t                start;
  spy_count_t                len;
  logic                      payload_load;
  logic                      payload_we;
  spy_index_t                payload_index;
  logic                      decision_we;
  spy_index_t                decision_index;
  spy_word_t  [SpyWords-1:0] decision_wdata;
  logic                      capturing;
  logic                      stopped;
  logic                      drained;
  logic                      committed;
  spy_count_t                count;
  spy_index_t                first;

  nb_spy_capture #(
      .DecisionDelay(DecisionDelay)
  ) u_capture (
      .clk_i,
      .rst_ni,
      .arm_i           (arm_go),
      .stop_i          (stop_go),
      .stop_on_error_i (stop_on_error),
      .commit_done_i,
      .event_read_i,
      .event_valid_i,
      .event_tag_i,
      .dec_i,
      .due_i,
      .payload_load_o  (payload_load),
      .payload_we_o    (payload_we),
      .payload_index_o (payload_index),
      .decision_we_o   (decision_we),
      .decision_index_o(decision_index),
      .decision_wdata_o(decision_wdata),
      .capturing_o     (capturing),
      .stopped_o       (stopped),
      .drained_o       (drained),
      .committed_o     (committed),
      .count_o         (count),
      .first_o         (first)
  );

  // ring reads of the reader under test
  spy_index_t                      read_index;
  logic            [ SpyBanks-1:0] read_payload;
  logic                            read_decision;
  logic                            reading;
  logic                            playing;

  // readout stream
  logic            [BeatWidth-1:0] spy_tdata;
  logic                            spy_tlast;
  logic                            spy_tvalid;

  // playback hand-over
  logic                            playback_valid;
  payload_t                        playback_payload;
  err_cause_t                      playback_cause;
  link_mask_t                      playback_link_err;
  logic                            playback_due_valid;
  algo_vec_t                       playback_due;

  spy_payload_rd_t                 payload_rdata;
  spy_words_rd_t                   decision_rdata;

  if (Playback) begin : gen_playback
    logic play_read;
    logic play_done;

    nb_spy_playback #(
        .PlaybackDueDelay(PlaybackDueDelay)
    ) u_playback (
        .clk_i,
        .rst_ni,
        .running_i,
        .slot_start_i        (slot_start),
        .window_open_i,
        .play_i              (play_go),
        .stop_i              (stop_go),
        .first_i             (first),
        .start_i             (start),
        .len_i               (len),
        .count_i             (count),
        .playing_o           (playing),
        .index_o             (read_index),
        .read_o              (play_read),
        .payload_rdata_i     (payload_rdata),
        .decision_rdata_i    (decision_rdata),
        .done_o              (play_done),
        .playback_valid_o    (playback_valid),
        .playback_payload_o  (playback_payload),
        .playback_cause_o    (playback_cause),
        .playback_link_err_o (playback_link_err),
        .playback_due_valid_o(playback_due_valid),
        .playback_due_o      (playback_due)
    );

    assign read_payload = {SpyBanks{play_read}};
    assign read_decision = play_read;
    assign reading = 1'b0;
    assign spy_tdata = '0;
    assign spy_tlast = 1'b0;
    assign spy_tvalid = 1'b0;
  end else begin : gen_readout
    logic read_done;

    nb_spy_readout u_readout (
        .clk_i,
        .rst_ni,
        .read_i          (read_go),
        .first_i         (first),
        .start_i         (start),
        .len_i           (len),
        .count_i         (count),
        .reading_o       (reading),
        .index_o         (read_index),
        .payload_read_o  (read_payload),
        .decision_read_o (read_decision),
        .payload_rdata_i (payload_rdata),
        .decision_rdata_i(decision_rdata),
        .done_o          (read_done),
        .spy_tdata_o     (spy_tdata),
        .spy_tlast_o     (spy_tlast),
        .spy_tvalid_o    (spy_tvalid),
        .spy_tready_i
    );

    assign playing = 1'b0;
    assign playback_valid = 1'b0;
    assign playback_payload = '0;
    assign playback_cause = '0;
    assign playback_link_err = '0;
    assign playback_due_valid = 1'b0;
    assign playback_due = '0;
  end

  // nb_lnk reads a handed-over entry in the slot of the hand-over, and its record alone carries
  // the playback bit
  logic handover_read_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      handover_read_q <= 1'b0;
    end else begin
      handover_read_q <= playback_valid;
    end
  end

  always_comb begin
    if (started_q) begin
      if (playback_valid) begin
        assume_handover_read : assume (event_read_i);
      end
      if (event_valid_i) begin
        assume_playback_record : assume (event_tag_i.playback == handover_read_q);
      end
    end
  end

  logic [ApbDataWidth-1:0] reg_rdata;
  logic                    reg_err;

  nb_spy_regs u_regs (
      .clk_i,
      .rst_ni,
      .running_i,
      .reg_setup_i,
      .reg_req_i,
      .reg_write_i,
      .reg_addr_i,
      .reg_wdata_i,
      .reg_rdata_o    (reg_rdata),
      .reg_err_o      (reg_err),
      .capturing_i    (capturing),
      .stopped_i      (stopped),
      .committed_i    (committed),
      .count_i        (count),
      .first_i        (first),
      .reading_i      (reading),
      .playing_i      (playing),
      .arm_o          (arm_go),
      .stop_o         (stop_go),
      .read_o         (read_go),
      .play_o         (play_go),
      .stop_on_error_o(stop_on_error),
      .start_o        (start),
      .len_o          (len)
  );

  // Ring storage. Only the watched entry is kept, and every other read returns free data, as
  // does a macro half that was not read. Writes land one cycle after the capture outputs give
  // them, as behind the write register of the ring.
  payload_t                 cell_payload_q;
  spy_word_t [SpyWords-1:0] cell_words_q;
  logic                     payload_write_q;
  payload_t                 payload_wdata_q;
  logic                     words_write_q;
  spy_word_t [SpyWords-1:0] words_wdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      payload_write_q <= 1'b0;
      words_write_q   <= 1'b0;
    end else begin
      payload_write_q <= payload_we && (payload_index == watch_q);
      words_write_q   <= decision_we && (decision_index == watch_q);
    end
  end

  always_ff @(posedge clk_i) begin
    payload_wdata_q <= event_payload_i;
    words_wdata_q   <= decision_wdata;
    if (payload_write_q) begin
      cell_payload_q <= payload_wdata_q;
    end
    if (words_write_q) begin
      cell_words_q <= words_wdata_q;
    end
  end

  logic [SpyHalves-1:0] read_half;
  logic                 read_watched;

  assign read_watched = read_index == watch_q;

  for (genvar h = 0; h < SpyHalves; h++) begin : gen_half
    assign read_half[h] = read_index[SpyIndexWidth-1] == 1'(h);

    for (genvar b = 0; b < SpyBanks; b++) begin : gen_bank
      always_ff @(posedge clk_i) begin
        payload_rdata[b][h] <= (read_payload[b] && read_half[h] && read_watched) ?
            cell_payload_q[b*SpyBankWidth+:SpyBankWidth] : payload_free_i[b][h];
      end
    end

    for (genvar w = 0; w < SpyWords; w++) begin : gen_word
      always_ff @(posedge clk_i) begin
        decision_rdata[w][h] <= (read_decision && read_half[h] && read_watched) ?
            cell_words_q[w] : words_free_i[w][h];
      end
    end
  end

  // reference commands and settings, accepted by the register rules below
  logic                           arm_cmd;
  logic                           stop_cmd;
  logic                           read_cmd;
  logic                           play_cmd;
  logic                           ref_stop_on_error;
  spy_index_t                     ref_start;
  spy_count_t                     ref_len;

  // reference ring, from the capture rules of the specification: an event read while the
  // capture is open goes to the next index, the ring holds at most SpyEntries and then the
  // oldest is the next to be written
  logic                           open_q;
  logic                           read_q;
  logic                           read_open_q;
  logic                           arm_q;
  logic                           capture;
  spy_index_t                     next_q;
  logic                           full_q;
  spy_count_t                     ref_count;
  spy_index_t                     ref_first;
  logic       [PendingStages-1:0] pending_q;
  logic       [PendingStages-1:0] watch_pending_q;
  logic                           decision_stored;
  logic                           watch_decision;

  assign capture = read_q && read_open_q && !arm_q && !arm_cmd && event_valid_i
      && !event_tag_i.playback;
  assign ref_count = full_q ? spy_count_t'(SpyEntries) : spy_count_t'(next_q);
  assign ref_first = full_q ? next_q : '0;
  assign decision_stored = pending_q[PendingStages-1] && !arm_cmd;
  assign watch_decision = watch_pending_q[PendingStages-1] && !arm_cmd;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q          <= 1'b0;
      read_q          <= 1'b0;
      read_open_q     <= 1'b0;
      arm_q           <= 1'b0;
      next_q          <= '0;
      full_q          <= 1'b0;
      pending_q       <= '0;
      watch_pending_q <= '0;
    end else begin
      read_q      <= event_read_i;
      read_open_q <= open_q;
      arm_q       <= arm_cmd;
      if (arm_cmd) begin
        open_q          <= 1'b1;
        next_q          <= '0;
        full_q          <= 1'b0;
        pending_q       <= '0;
        watch_pending_q <= '0;
      end else begin
        if (stop_cmd || (capture && ref_stop_on_error && (event_tag_i.cause != '0))) begin
          open_q <= 1'b0;
        end
        if (capture) begin
          next_q <= next_q + 1'b1;
          if (next_q == spy_index_t'(SpyEntries - 1)) begin
            full_q <= 1'b1;
          end
        end
        pending_q       <= {pending_q[PendingStages-2:0], capture};
        watch_pending_q <= {watch_pending_q[PendingStages-2:0], capture && (next_q == watch_q)};
      end
    end
  end

  // A stopped capture reports stopped once the decision of its last event is in the ring, and
  // no earlier than the second cycle after the stop. An ARM before that abandons it.
  logic armed_q;
  logic stopped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q   <= 1'b0;
      stopped_q <= 1'b0;
    end else if (arm_cmd) begin
      armed_q   <= 1'b1;
      stopped_q <= 1'b0;
    end else if (armed_q && !open_q && (pending_q == '0) && !capture) begin
      stopped_q <= 1'b1;
    end
  end

  // expected contents of the watched entry
  logic       watch_payload_valid_q;
  logic       watch_decision_valid_q;
  payload_t   expect_payload_q;
  crossing_t  expect_crossing_q;
  err_cause_t expect_cause_q;
  link_mask_t expect_link_err_q;
  algo_vec_t  expect_word_q;
  logic       expect_accept_q;
  logic       expect_error_q;
  epoch_t     expect_epoch_q;
  algo_vec_t  expect_due_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_payload_valid_q  <= 1'b0;
      watch_decision_valid_q <= 1'b0;
    end else if (arm_cmd) begin
      watch_payload_valid_q  <= 1'b0;
      watch_decision_valid_q <= 1'b0;
    end else if (capture && (next_q == watch_q)) begin
      watch_payload_valid_q  <= 1'b1;
      watch_decision_valid_q <= 1'b0;
    end else if (watch_decision) begin
      watch_decision_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (capture && (next_q == watch_q)) begin
      expect_payload_q  <= event_payload_i;
      expect_crossing_q <= event_tag_i.crossing;
      expect_cause_q    <= event_tag_i.cause;
      expect_link_err_q <= event_tag_i.link_err;
    end
    if (watch_decision) begin
      expect_word_q   <= dec_i.word;
      expect_accept_q <= dec_i.accept;
      expect_error_q  <= dec_i.error;
      expect_epoch_q  <= dec_i.epoch;
      expect_due_q    <= due_i;
    end
  end

  // the early decision of an event carries its crossing, by the order proof of nb_core
  always_comb begin
    if (rst_ni && watch_pending_q[PendingStages-1]) begin
      assume_decision_crossing : assume (dec_i.crossing == expect_crossing_q);
    end
  end

  // reference reader state
  logic                          ref_reading_q;
  logic                          ref_playing_q;
  logic                          ref_wait_q;
  spy_index_t                    range_start_q;
  spy_count_t                    range_len_q;
  spy_count_t                    done_q;
  beat_t                         beat_q;

  // Register port as nb_csr drives it. The address, direction and data hold from a setup
  // cycle, which lasts one cycle, falls outside reset and raises the setup strobe for an
  // address of the spy range, into the completion cycle, in which the request is raised. The
  // bus is free between accesses.
  logic                          reg_setup_q;
  logic                          reg_req_q;
  logic                          reg_write_q;
  logic       [ApbAddrWidth-1:0] reg_addr_q;
  logic       [ApbDataWidth-1:0] reg_wdata_q;
  logic                          setup_ok_q;
  logic                          live_q;

  always_ff @(posedge clk_i) begin
    reg_setup_q <= reg_setup_i;
    reg_req_q   <= reg_req_i;
    reg_write_q <= reg_write_i;
    reg_addr_q  <= reg_addr_i;
    reg_wdata_q <= reg_wdata_i;
    setup_ok_q  <= started_q && rst_ni && !reg_req_i;
    live_q      <= started_q && rst_ni;
  end

  always_comb begin
    if (!rst_ni || !started_q) begin
      assume_no_access_in_reset : assume (!reg_req_i && !reg_setup_i);
    end
    if (reg_setup_i) begin
      assume_setup_in_range :
      assume (!reg_req_i && addr_in_range(reg_addr_i, SpyAddrBase, UnitRangeShift));
    end
    if (reg_req_i) begin
      assume_setup_first :
      assume (setup_ok_q && reg_setup_q && !reg_req_q && (reg_write_i == reg_write_q)
          && (reg_addr_i == reg_addr_q) && (reg_wdata_i == reg_wdata_q));
    end
  end

  // register rules of the specification
  localparam logic [ApbAddrWidth-1:0] SpyCtrlAddr = ApbAddrWidth'('hA00);

  logic                    write_read;
  logic                    write_play;
  logic                    reader_busy;
  logic                    refused;
  logic [ApbDataWidth-1:0] expect_rdata;
  logic                    ref_committed;

  assign write_read  = reg_wdata_i[3];
  assign write_play  = reg_wdata_i[4];
  assign reader_busy = ref_reading_q || ref_playing_q;

  nb_spy_regs_ref u_regs_ref (
      .clk_i,
      .rst_ni,
      .running_i,
      .commit_done_i,
      .reg_setup_i,
      .reg_req_i,
      .reg_write_i,
      .reg_addr_i,
      .reg_wdata_i,
      .capturing_i    (open_q),
      .stopped_i      (stopped_q),
      .reading_i      (ref_reading_q),
      .playing_i      (ref_playing_q),
      .count_i        (ref_count),
      .first_i        (ref_first),
      .refused_o      (refused),
      .rdata_o        (expect_rdata),
      .arm_o          (arm_cmd),
      .stop_o         (stop_cmd),
      .read_o         (read_cmd),
      .play_o         (play_cmd),
      .stop_on_error_o(ref_stop_on_error),
      .start_o        (ref_start),
      .len_o          (ref_len),
      .committed_o    (ref_committed)
  );

  // The readout task has no playback and the playback task no readout, so there a PLAY or READ
  // is written only while the other reader runs, where it must be refused.
  always_comb begin
    if (reg_req_i && reg_write_i && (reg_addr_i == SpyCtrlAddr)) begin
      if (Playback) begin
        assume_read_refused : assume (!write_read || ref_playing_q);
      end else begin
        assume_play_refused : assume (!write_play || ref_reading_q);
      end
    end
  end

  // register checks
  always_comb begin
    if (rst_ni && started_q) begin
      if (reg_req_i) begin
        refusal_matches : assert (reg_err == refused);
        if (!reg_write_i) begin
          read_data_matches : assert (reg_rdata == expect_rdata);
        end
      end
      commands_match :
      assert ((arm_go == arm_cmd) && (stop_go == stop_cmd) && (read_go == read_cmd)
          && (play_go == play_cmd));
      settings_match :
      assert ((stop_on_error == ref_stop_on_error) && (start == ref_start) && (len == ref_len));
      committed_matches : assert (committed == ref_committed);
      if (live_q) begin
        helper_register_answer :
        assert ((u_regs.err_q == refused) && (u_regs.rdata_q == expect_rdata));
      end
    end
  end

  // ring position of entry j of a range, counted from the oldest and continuing at the oldest
  // past the newest
  function automatic spy_index_t range_offset(spy_index_t start, spy_count_t j,
                                              spy_count_t entries);
    logic [SpyCountWidth:0] sum;
    sum = (SpyCountWidth + 1)'(start) + (SpyCountWidth + 1)'(j);
    return spy_index_t'((sum >= (SpyCountWidth + 1)'(entries)) ?
        sum - (SpyCountWidth + 1)'(entries) : sum);
  endfunction

  function automatic spy_index_t range_index(spy_index_t oldest, spy_index_t start, spy_count_t j,
                                             spy_count_t entries);
    return oldest + range_offset(start, j, entries);
  endfunction

  spy_index_t ref_index;

  assign ref_index = range_index(ref_first, range_start_q, done_q, ref_count);

  // capture checks
  always_comb begin
    if (rst_ni && started_q) begin
      count_matches : assert (count == ref_count);
      first_matches : assert (first == ref_first);
      capturing_matches : assert (capturing == open_q);
      stopped_matches : assert (stopped == stopped_q);
    end
  end

  // Ring ownership. Capture writes no entry while a readout or playback runs, the write
  // register lands no write beside a read, and every read takes an entry of the range.
  function automatic logic in_range(spy_index_t index, spy_index_t oldest, spy_index_t start,
                                    spy_count_t entries, spy_count_t range_len);
    spy_index_t                   offset;
    logic       [SpyCountWidth:0] position;
    offset = index - oldest;
    position = (offset >= start) ? (SpyCountWidth + 1)'(offset - start)
        : (SpyCountWidth + 1)'(entries) - (SpyCountWidth + 1)'(start)
        + (SpyCountWidth + 1)'(offset);
    return (spy_count_t'(offset) < entries) && (position < (SpyCountWidth + 1)'(range_len));
  endfunction

  logic ring_write;
  logic ring_write_q;
  logic ring_read;

  assign ring_write = payload_we || decision_we;
  assign ring_read  = (read_payload != '0) || read_decision;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_write_q <= 1'b0;
    end else begin
      ring_write_q <= ring_write;
    end
  end

  always_comb begin
    if (rst_ni && started_q) begin
      no_write_while_owned : assert (!(ring_write && reader_busy));
      no_write_beside_read : assert (!(ring_write_q && ring_read));
      if (ring_read) begin
        read_in_range :
        assert (reader_busy && in_range(
            read_index, ref_first, range_start_q, ref_count, range_len_q
        ));
      end
    end
  end

  // Induction helpers on the capture and the ring model. Stage i of the pending decisions
  // belongs to the capture placed i + 1 captures before the next index, counting only the
  // stages that hold one.
  function automatic spy_index_t captures_since(logic [PendingStages-1:0] pending,
                                                int unsigned stage);
    spy_index_t total;
    total = '0;
    for (int unsigned i = 0; i <= stage; i++) begin
      total = total + spy_index_t'(pending[i]);
    end
    return total;
  endfunction

  spy_info_t                expect_info;
  spy_word_t [SpyWords-1:0] expect_words;

  always_comb begin
    expect_info                  = '0;
    expect_info.link_err         = expect_link_err_q;
    expect_info.cause            = expect_cause_q;
    expect_info.error            = expect_error_q;
    expect_info.accept           = expect_accept_q;
    expect_info.epoch            = expect_epoch_q;
    expect_info.crossing         = expect_crossing_q;
    expect_words[SpyWordTrigger] = expect_word_q;
    expect_words[SpyWordDue]     = expect_due_q;
    expect_words[SpyWordInfo]    = expect_info;
  end

  always_comb begin
    if (rst_ni && started_q) begin
      // capture states in their order of declaration: idle, run, drain, stopped
      helper_state :
      assert (u_capture.state_q == (!armed_q ? 2'd0 : open_q ? 2'd1 : stopped_q ? 2'd3 : 2'd2));
      helper_write_index : assert (u_capture.wr_index_q == next_q);
      helper_read_mark : assert (u_capture.read_mark_q == (read_q && read_open_q && !arm_q));
      helper_marks : assert (u_capture.mark_q == pending_q);
      helper_decision_index :
      assert (u_capture.dec_index_q == next_q - captures_since(pending_q, PendingStages - 1));
      helper_watch_flags :
      assert ((watch_payload_valid_q && !watch_decision_valid_q) == (watch_pending_q != '0));
      helper_watch_order : assert (!watch_decision_valid_q || watch_payload_valid_q);
      if (ref_reading_q || ref_playing_q) begin
        helper_stopped_while_busy : assert (stopped);
      end
      if (stopped_q) begin
        helper_stopped_quiet : assert (!open_q && !read_open_q && (pending_q == '0));
      end
      if (watch_payload_valid_q) begin
        helper_cell_payload :
        assert ((payload_write_q ? payload_wdata_q : cell_payload_q) == expect_payload_q);
      end
      if (watch_decision_valid_q) begin
        helper_cell_words : assert ((words_write_q ? words_wdata_q : cell_words_q) == expect_words);
      end
    end
  end

  for (genvar i = 0; i < PendingStages; i++) begin : gen_stage_helpers
    always_comb begin
      if (rst_ni && started_q) begin
        helper_watch_stage :
        assert (watch_pending_q[i] == (pending_q[i] && (next_q - captures_since(
            pending_q, i
        ) == watch_q)));
        if (watch_pending_q[i]) begin
          helper_carried : assert (u_capture.carried_q[i] == {expect_cause_q, expect_link_err_q});
        end
      end
    end
  end

  // readout
  logic transfer;
  logic last_beat;
  logic [$clog2(PayloadBeats)-1:0] stream_word;
  logic watched_entry;

  assign transfer = spy_tvalid && spy_tready_i;
  assign last_beat = beat_q == beat_t'(EntryBeats - 1);
  assign stream_word = beat_q[$clog2(PayloadBeats)-1:0];
  assign watched_entry = (ref_index == watch_q) && watch_payload_valid_q && watch_decision_valid_q;

  logic [BeatWidth-1:0] info_beat;

  always_comb begin
    info_beat        = '0;
    info_beat[11:0]  = expect_crossing_q;
    info_beat[16]    = expect_cause_q.framing;
    info_beat[17]    = expect_cause_q.missing;
    info_beat[18]    = expect_cause_q.misaligned;
    info_beat[19]    = expect_cause_q.late;
    info_beat[20]    = expect_cause_q.resync;
    info_beat[21]    = expect_cause_q.model;
    info_beat[27:24] = expect_link_err_q;
    info_beat[39:32] = expect_epoch_q;
    info_beat[40]    = expect_accept_q;
    info_beat[41]    = expect_error_q;
  end

  if (!Playback) begin : gen_readout_checks
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ref_reading_q <= 1'b0;
        range_start_q <= '0;
        range_len_q   <= '0;
        done_q        <= '0;
        beat_q        <= '0;
      end else if (read_cmd) begin
        ref_reading_q <= 1'b1;
        range_start_q <= ref_start;
        range_len_q   <= ref_len;
        done_q        <= '0;
        beat_q        <= '0;
      end else if (transfer) begin
        beat_q <= last_beat ? '0 : beat_q + 1'b1;
        if (last_beat) begin
          done_q <= done_q + 1'b1;
          if (done_q + 1'b1 == range_len_q) begin
            ref_reading_q <= 1'b0;
          end
        end
      end
    end

    assign ref_playing_q = 1'b0;
    assign ref_wait_q = 1'b0;

    always_comb begin
      if (rst_ni && started_q) begin
        reading_matches : assert (reading == ref_reading_q);
        if (spy_tvalid) begin
          stream_in_range : assert (ref_reading_q && (done_q < range_len_q));
          tlast_on_last_beat : assert (spy_tlast == last_beat);
          if (watched_entry) begin
            if (beat_q < beat_t'(PayloadBeats)) begin
              payload_beat :
              assert (spy_tdata == expect_payload_q[stream_word*BeatWidth+:BeatWidth]);
            end else if (beat_q == beat_t'(PayloadBeats)) begin
              info_beat_matches : assert (spy_tdata == info_beat);
            end else begin
              decision_beat : assert (spy_tdata == {expect_due_q, expect_word_q});
            end
          end
        end
      end
    end

    always_comb begin
      if (rst_ni && started_q) begin
        cover_watched_wrap :
        cover (transfer && last_beat && watched_entry
            && ((SpyCountWidth + 1)'(range_start_q) + (SpyCountWidth + 1)'(done_q)
                >= (SpyCountWidth + 1)'(ref_count)));
      end
    end

    // Induction helpers on the readout. The stream is a sequence of 5 chunks per entry, 4 of
    // payload and one of decision words. The chunks issued to the ring run ahead of the head of
    // the stream by the chunks in the fifo and the one in the read stage.
    localparam int unsigned EntryChunks = SpyBanks + 1;
    localparam int unsigned InfoChunk = SpyBanks;
    localparam int unsigned PositionWidth = SpyCountWidth + 3;

    typedef logic [2:0] chunk_t;
    typedef logic [PositionWidth-1:0] position_t;

    function automatic logic [SpyBankWidth-1:0] expect_chunk(chunk_t chunk);
      if (chunk == chunk_t'(InfoChunk)) begin
        return SpyBankWidth'({expect_due_q, expect_word_q, info_beat});
      end
      return expect_payload_q[chunk[1:0]*SpyBankWidth+:SpyBankWidth];
    endfunction

    function automatic logic watched_at(spy_count_t entry);
      return (range_index(ref_first, range_start_q, entry, ref_count) == watch_q) &&
          watch_payload_valid_q && watch_decision_valid_q;
    endfunction

    spy_count_t [3:0] slot_entry;
    chunk_t     [3:0] slot_chunk;
    spy_count_t       issued_entries;
    position_t        issued;
    position_t        consumed;
    logic       [1:0] queued;

    always_comb begin
      slot_entry[0] = done_q;
      slot_chunk[0] = (beat_q < beat_t'(PayloadBeats)) ? chunk_t'(beat_q[3:2]) : chunk_t'(InfoChunk);
      for (int unsigned k = 1; k < 4; k++) begin
        if (slot_chunk[k-1] == chunk_t'(InfoChunk)) begin
          slot_entry[k] = slot_entry[k-1] + 1'b1;
          slot_chunk[k] = '0;
        end else begin
          slot_entry[k] = slot_entry[k-1];
          slot_chunk[k] = slot_chunk[k-1] + 1'b1;
        end
      end
    end

    assign issued_entries = range_len_q - gen_readout.u_readout.u_range.left_q;
    assign issued = position_t'(issued_entries) * position_t'(EntryChunks)
        + position_t'(gen_readout.u_readout.read_chunk_q);
    assign consumed = position_t'(done_q) * position_t'(EntryChunks) + position_t'(slot_chunk[0]);
    assign queued = gen_readout.u_readout.fifo_count_q;

    always_comb begin
      if (rst_ni && started_q) begin
        helper_out_left : assert (gen_readout.u_readout.out_left_q == range_len_q - done_q);
        helper_serializer_beat : assert (gen_readout.u_readout.beat_q == beat_q[1:0]);
        helper_beat_bound : assert (beat_q < beat_t'(EntryBeats));
        helper_done_bound : assert (done_q <= range_len_q);
        helper_left_bound : assert (gen_readout.u_readout.u_range.left_q <= range_len_q - done_q);
        helper_chunk_bound : assert (gen_readout.u_readout.read_chunk_q <= chunk_t'(InfoChunk));
        if (gen_readout.u_readout.u_range.left_q == '0) begin
          helper_chunk_after_range : assert (gen_readout.u_readout.read_chunk_q == '0);
        end
        helper_queue_bound : assert (queued + 2'(gen_readout.u_readout.issue_q) <= 2'd2);
        helper_fifo_pointers :
        assert (gen_readout.u_readout.fifo_wr_ptr_q
            == (gen_readout.u_readout.fifo_rd_ptr_q ^ queued[0]));
        helper_issue_position :
        assert (issued == consumed + position_t'(queued)
            + position_t'(gen_readout.u_readout.issue_q));
        if (!ref_reading_q) begin
          helper_idle :
          assert ((queued == '0) && !gen_readout.u_readout.issue_q
              && (gen_readout.u_readout.u_range.left_q == '0) && (beat_q == '0)
              && (gen_readout.u_readout.beat_q == '0));
        end
        if (gen_readout.u_readout.u_range.left_q != '0) begin
          helper_range_offset :
          assert (gen_readout.u_readout.u_range.offset_q == range_offset(
              range_start_q, issued_entries, ref_count
          ));
        end
        if (ref_reading_q) begin
          helper_range_held :
          assert (range_len_q <= ref_count
              && spy_count_t'(range_start_q) < ref_count && range_len_q != '0);
        end
      end
    end

    for (genvar k = 0; k < 2; k++) begin : gen_fifo_helpers
      logic slot;

      assign slot = gen_readout.u_readout.fifo_rd_ptr_q ^ 1'(k);

      always_comb begin
        if (rst_ni && started_q && (queued > 2'(k))) begin
          helper_fifo_info :
          assert (gen_readout.u_readout.fifo_info_q[slot] == (slot_chunk[k] == chunk_t'(InfoChunk)));
          if (watched_at(slot_entry[k])) begin
            if (slot_chunk[k] == chunk_t'(InfoChunk)) begin
              helper_fifo_info_data :
              assert (gen_readout.u_readout.fifo_data_q[slot][127:0] == expect_chunk(
                  slot_chunk[k]
              ) [127:0]);
            end else begin
              helper_fifo_data :
              assert (gen_readout.u_readout.fifo_data_q[slot] == expect_chunk(slot_chunk[k]));
            end
          end
        end
      end
    end

    always_comb begin
      if (rst_ni && started_q && gen_readout.u_readout.issue_q) begin
        helper_issue_chunk : assert (gen_readout.u_readout.issue_chunk_q == slot_chunk[queued]);
        helper_issue_half :
        assert (gen_readout.u_readout.issue_half_q == range_index(
            ref_first, range_start_q, slot_entry[queued], ref_count
        ) [SpyIndexWidth-1]);
        if (watched_at(slot_entry[queued])) begin
          if (slot_chunk[queued] == chunk_t'(InfoChunk)) begin
            helper_issue_words :
            assert (decision_rdata[SpyWordTrigger][watch_q[SpyIndexWidth-1]] == expect_word_q
                && decision_rdata[SpyWordDue][watch_q[SpyIndexWidth-1]] == expect_due_q
                && decision_rdata[SpyWordInfo][watch_q[SpyIndexWidth-1]] == expect_info);
          end else begin
            helper_issue_payload :
            assert (payload_rdata[slot_chunk[queued][1:0]][watch_q[SpyIndexWidth-1]]
                == expect_chunk(
                slot_chunk[queued]
            ));
          end
        end
      end
    end
  end else begin : gen_playback_checks
    logic                             handover;
    logic      [PlaybackDueDelay-1:0] handover_q;
    logic      [PlaybackDueDelay-1:0] watch_handover_q;
    algo_vec_t [PlaybackDueDelay-1:0] handed_due_q;

    // the first entry goes in the second slot after the command, then one per slot outside the
    // quiet window, until the range ends, a STOP, or the end of the run
    assign handover = ref_playing_q && !ref_wait_q && slot_start && !window_open_i;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ref_playing_q    <= 1'b0;
        ref_wait_q       <= 1'b0;
        range_start_q    <= '0;
        range_len_q      <= '0;
        done_q           <= '0;
        handover_q       <= '0;
        watch_handover_q <= '0;
      end else begin
        handover_q       <= {handover_q[PlaybackDueDelay-2:0], handover};
        watch_handover_q <= {watch_handover_q[PlaybackDueDelay-2:0], handover && watched_entry};
        if (play_cmd) begin
          ref_playing_q <= 1'b1;
          ref_wait_q    <= 1'b1;
          range_start_q <= ref_start;
          range_len_q   <= ref_len;
          done_q        <= '0;
        end else begin
          if (slot_start) begin
            ref_wait_q <= 1'b0;
          end
          if (handover) begin
            done_q <= done_q + 1'b1;
          end
          if ((handover && (done_q + 1'b1 == range_len_q)) || stop_cmd || !running_i) begin
            ref_playing_q <= 1'b0;
          end
        end
      end
    end

    // due vector of the watched entry beside each hand-over in flight
    always_ff @(posedge clk_i) begin
      handed_due_q <= {handed_due_q[PlaybackDueDelay-2:0], expect_due_q};
    end

    assign ref_reading_q = 1'b0;
    assign beat_q = '0;

    always_comb begin
      if (rst_ni && started_q) begin
        playing_matches : assert (playing == ref_playing_q);
        handover_matches : assert (playback_valid == handover);
        if (handover && watched_entry) begin
          handover_payload : assert (playback_payload == expect_payload_q);
          handover_cause : assert (playback_cause == expect_cause_q);
          handover_link_err : assert (playback_link_err == expect_link_err_q);
        end
        due_follows_handover : assert (playback_due_valid == handover_q[PlaybackDueDelay-1]);
        if (read_decision) begin
          read_next_entry : assert ((read_index == ref_index) && (done_q < range_len_q));
        end
        if (watch_handover_q[PlaybackDueDelay-1]) begin
          due_matches : assert (playback_due == handed_due_q[PlaybackDueDelay-1]);
        end
      end
    end

    always_comb begin
      if (rst_ni && started_q) begin
        cover_watched_wrap :
        cover (watch_handover_q[PlaybackDueDelay-1]
            && ((SpyCountWidth + 1)'(range_start_q) + (SpyCountWidth + 1)'(done_q)
                > (SpyCountWidth + 1)'(ref_count)));
      end
    end

    // Induction helpers on the playback. The due vector of a hand-over in stage i of the delay
    // line waits in the fifo behind those of the older stages.
    localparam int unsigned DueCountWidth = $clog2(PlaybackDueDelay + 1);

    function automatic logic [DueCountWidth-1:0] handovers_from(logic [PlaybackDueDelay-1:0] line,
                                                                int unsigned stage);
      logic [DueCountWidth-1:0] total;
      total = '0;
      for (int unsigned i = stage; i < PlaybackDueDelay; i++) begin
        total = total + DueCountWidth'(line[i]);
      end
      return total;
    endfunction

    // no two hand-overs in the delay line closer than one slot
    function automatic logic one_per_slot(logic [PlaybackDueDelay-1:0] line);
      logic apart;
      apart = 1'b1;
      for (int unsigned i = 0; i + 1 < PlaybackDueDelay; i++) begin
        for (int unsigned j = i + 1; (j < i + SlotCycles) && (j < PlaybackDueDelay); j++) begin
          apart = apart && !(line[i] && line[j]);
        end
      end
      return apart;
    endfunction

    logic [DueCountWidth-1:0] due_in_flight;

    assign due_in_flight = handovers_from(handover_q, 0);

    always_comb begin
      if (rst_ni && started_q) begin
        helper_range_left :
        assert (gen_playback.u_playback.u_range.left_q
            == (ref_playing_q ? range_len_q - done_q : '0));
        if (ref_playing_q) begin
          helper_range_offset :
          assert (gen_playback.u_playback.u_range.offset_q == range_offset(
              range_start_q, done_q, ref_count
          ));
          helper_range_held :
          assert (range_len_q <= ref_count
              && spy_count_t'(range_start_q) < ref_count && done_q < range_len_q);
        end
        helper_wait : assert (gen_playback.u_playback.playback_wait_q == ref_wait_q);
        if (ref_playing_q && !ref_wait_q) begin
          helper_phase : assert (gen_playback.u_playback.slot_phase_q == phase_q + phase_t'(1));
        end
        helper_read :
        assert (gen_playback.u_playback.playback_read_q
            == (ref_playing_q && !ref_wait_q && running_q && (phase_q == phase_t'(SlotCycles - 2))));
        helper_due_line : assert (gen_playback.u_playback.due_line_q == handover_q);
        helper_due_count : assert (gen_playback.u_playback.due_count_q == due_in_flight);
        helper_due_pointers :
        assert (gen_playback.u_playback.due_wr_ptr_q - gen_playback.u_playback.due_rd_ptr_q
            == 3'(due_in_flight));
        helper_watch_handover : assert ((watch_handover_q & ~handover_q) == '0);
        helper_one_per_slot : assert (one_per_slot(handover_q));
      end
    end

    for (genvar i = 0; i < PlaybackDueDelay; i++) begin : gen_due_helpers
      always_comb begin
        if (rst_ni && started_q && watch_handover_q[i]) begin
          helper_due_entry :
          assert (gen_playback.u_playback.due_fifo_q[gen_playback.u_playback.due_rd_ptr_q
              + 3'(handovers_from(
              handover_q, i+1
          ))] == handed_due_q[i]);
        end
      end
    end
  end

endmodule
