`include "nb_assert.svh"

module nb_spy_playback
  import nb_pkg::*;
#(
    parameter int unsigned PlaybackDueDelay = 18
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    // slot timing
    input  logic            running_i,
    input  logic            slot_start_i,
    input  logic            window_open_i,
    // command and range
    input  logic            play_i,
    input  logic            stop_i,
    input  spy_index_t      first_i,
    input  spy_index_t      start_i,
    input  spy_count_t      len_i,
    input  spy_count_t      count_i,
    // ring reads
    output logic            playing_o,
    output spy_index_t      index_o,
    output logic            read_o,
    input  spy_payload_rd_t payload_rdata_i,
    input  spy_words_rd_t   decision_rdata_i,
    output logic            done_o,
    // playback into nb_lnk
    output logic            pb_valid_o,
    output payload_t        pb_payload_o,
    output err_cause_t      pb_cause_o,
    output link_mask_t      pb_link_err_o,
    // playback due vectors into nb_dec
    output logic            pb_due_valid_o,
    output algo_vec_t       pb_due_o
);

  localparam int unsigned DueSlots = 8;
  localparam int unsigned DuePtrWidth = $clog2(DueSlots);

  `NB_ASSERT_INIT(
      due_delay_fits,
      (PlaybackDueDelay >= 2) && ((PlaybackDueDelay + SlotCycles - 1) / SlotCycles < DueSlots))

  logic playing_q;
  logic playing_d;
  logic pb_wait_q;
  logic pb_wait_d;
  spy_index_t pb_index;
  spy_count_t pb_left;
  phase_t slot_phase_q;
  phase_t slot_phase_d;
  logic pb_read_d;
  logic pb_read_q;
  logic pb_data_q;
  logic pb_half_q;
  logic present;
  // the replayed entry takes only its causes and link errors from the third word
  // verilator lint_off UNUSEDSIGNAL
  spy_info_t pb_info;
  // verilator lint_on UNUSEDSIGNAL
  logic play_done;
  logic play_end;
  logic [PlaybackDueDelay-1:0] due_line_q;
  algo_vec_t [DueSlots-1:0] due_fifo_q;
  logic [DuePtrWidth-1:0] due_wr_ptr_q;
  logic [DuePtrWidth-1:0] due_rd_ptr_q;
  logic [DuePtrWidth:0] due_count_q;

  // the entry is read in the last cycle of a slot and handed over at the next read
  assign present   = pb_data_q && playing_q && slot_start_i && !window_open_i;
  assign play_done = present && (pb_left == spy_count_t'(1));

  // a stop command or the end of the run cuts the playback short
  assign play_end  = playing_q && (play_done || stop_i || !running_i);

  nb_spy_range u_range (
      .clk_i,
      .rst_ni,
      .first_i,
      .count_i,
      .load_i  (play_i),
      .start_i,
      .len_i,
      .step_i  (present),
      .cancel_i(play_end),
      .index_o (pb_index),
      .left_o  (pb_left)
  );

  always_comb begin
    playing_d = playing_q;
    pb_wait_d = pb_wait_q;
    if (play_i) begin
      playing_d = 1'b1;
      pb_wait_d = 1'b1;
    end else begin
      if (slot_start_i) begin
        pb_wait_d = 1'b0;
      end
      if (play_end) begin
        playing_d = 1'b0;
      end
    end
  end

  assign slot_phase_d = slot_start_i ? phase_t'(1) : slot_phase_q + phase_t'(1);

  // The read strobe is registered because it drives the macro enables. It is decided one cycle
  // ahead, so it sees running_i one cycle early, which changes nothing because the run starts
  // and the slots restart together.
  assign pb_read_d = playing_d && !pb_wait_d && running_i
      && (slot_phase_d == phase_t'(SlotCycles - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      playing_q    <= 1'b0;
      pb_wait_q    <= 1'b0;
      slot_phase_q <= '0;
      pb_read_q    <= 1'b0;
      pb_data_q    <= 1'b0;
      pb_half_q    <= 1'b0;
    end else begin
      playing_q    <= playing_d;
      pb_wait_q    <= pb_wait_d;
      slot_phase_q <= slot_phase_d;
      pb_read_q    <= pb_read_d;
      pb_data_q    <= pb_read_q;
      pb_half_q    <= pb_index[SpyIndexWidth-1];
    end
  end

  assign playing_o = playing_q;
  assign index_o = pb_index;
  assign read_o = pb_read_q;
  assign done_o = play_end;
  assign pb_valid_o = present;

  // entry to nb_lnk
  assign pb_info = spy_info_t'(decision_rdata_i[SpyWordInfo][pb_half_q]);
  assign pb_cause_o = pb_info.cause;
  assign pb_link_err_o = pb_info.link_err;

  always_comb begin
    for (int unsigned b = 0; b < SpyBanks; b++) begin
      pb_payload_o[b*SpyBankWidth+:SpyBankWidth] = payload_rdata_i[b][pb_half_q];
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
      due_fifo_q[due_wr_ptr_q] <= decision_rdata_i[SpyWordDue][pb_half_q];
    end
  end

  assign pb_due_valid_o = due_line_q[PlaybackDueDelay-1];
  assign pb_due_o = due_fifo_q[due_rd_ptr_q];

  // checks
  `NB_ASSERT(present_in_slot, pb_valid_o |-> playing_q && slot_start_i && !window_open_i && $past
                              (pb_read_q))
  `NB_ASSERT(read_in_last_phase,
             pb_read_q |-> playing_q && !pb_wait_q && (slot_phase_q == phase_t'(SlotCycles - 1)))
  `NB_ASSERT(due_fifo_bound, due_count_q <= (DuePtrWidth + 1)'(DueSlots))
  `NB_ASSERT(due_pop_non_empty, pb_due_valid_o |-> due_count_q != '0)
  `NB_ASSERT(due_count_matches, due_count_q == (DuePtrWidth + 1)'($countones(due_line_q)))
  `NB_ASSERT(playing_has_entries, playing_q == (pb_left != '0))
  `NB_ASSERT(play_ends_with_run, playing_q && !running_i |=> !playing_q)
  `NB_ASSERT(play_ends_on_stop, playing_q && stop_i |=> !playing_q)
  `NB_ASSERT_KNOWN(state_known, {playing_q, pb_wait_q, pb_read_q, pb_data_q, slot_phase_q,
                                 due_line_q})
  `NB_ASSERT(playback_known, pb_valid_o |-> !$isunknown({pb_payload_o, pb_cause_o, pb_link_err_o}))
  `NB_ASSERT(due_known, pb_due_valid_o |-> !$isunknown(pb_due_o))
  `NB_COVER(cover_skip, pb_data_q && playing_q && slot_start_i && window_open_i)

endmodule
