`timescale 1ns / 1ps

module tb_lnk;
  import nb_pkg::*;
  import tb_lnk_pkg::*;

  localparam int unsigned Watchdog = 200000;

  // clock and dut signals
  logic                                                    clk = 1'b0;
  logic                                                    rst_n = 1'b1;
  logic                                                    enable = 1'b0;
  logic                                                    ttc_resync = 1'b0;
  logic                                                    sw_resync = 1'b0;
  logic         [   OrbitLenWidth-1:0]                     orbit_len = 13'(OrbitLenDefault);
  logic         [ResyncDelayWidth-1:0]                     resync_delay = 8'(ResyncDelayDefault);
  crossing_t                                               quiet_start = '0;
  logic         [   OrbitLenWidth-1:0]                     quiet_len = '0;
  logic         [        NumLinks-1:0]                     link_en = '1;
  bank_t                                                   bank = '0;
  epoch_t                                                  epoch = '0;
  logic                                                    model_valid = 1'b1;
  logic                                                    rst_n_last = 1'b0;

  logic         [        NumLinks-1:0][     LinkWidth-1:0] tdata = '0;
  logic         [        NumLinks-1:0][     UserWidth-1:0] tuser = '0;
  logic         [        NumLinks-1:0]                     tlast = '0;
  logic         [        NumLinks-1:0]                     tvalid = '0;
  logic         [        NumLinks-1:0]                     tready;

  logic                                                    running;
  phase_t                                                  phase;
  crossing_t                                               crossing;
  logic         [ OrbitCountWidth-1:0]                     orbit;
  logic                                                    restart;
  logic                                                    restart_scheduled;
  logic                                                    window_open;
  logic         [ WindowLeftWidth-1:0]                     window_left;
  logic                                                    phase_valid;
  logic                                                    resync_pulse;
  logic         [       SlotTable-1:0]                     slot_valid;
  crossing_t    [       SlotTable-1:0]                     slot_crossing;

  logic                                                    event_valid;
  payload_t                                                event_payload;
  tag_t                                                    event_tag;
  logic                                                    event_read;
  link_status_t [        NumLinks-1:0]                     status;
  logic         [        NumLinks-1:0][LinkStickyBits-1:0] status_clear = '0;
  logic         [        NumLinks-1:0][LinkCountWidth-1:0] err_count;
  logic                                                    link_error;
  logic                                                    event_error;
  logic                                                    event_live;
  logic                                                    replay_active = 1'b0;
  logic                                                    playback_valid = 1'b0;
  payload_t                                                playback_payload = '0;
  err_cause_t                                              playback_cause = '0;
  link_mask_t                                              playback_link_err = '0;

  always #5 clk = !clk;

  // a falling edge at time 0 applies the asynchronous reset before the first clock, from any
  // initial state
  initial rst_n = 1'b0;

  nb_ttc u_ttc (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .enable_i           (enable),
      .resync_i           (ttc_resync),
      .sw_resync_i        (sw_resync),
      .orbit_len_i        (orbit_len),
      .resync_delay_i     (resync_delay),
      .quiet_start_i      (quiet_start),
      .quiet_len_i        (quiet_len),
      .running_o          (running),
      .phase_o            (phase),
      .crossing_o         (crossing),
      .orbit_o            (orbit),
      .restart_o          (restart),
      .restart_scheduled_o(restart_scheduled),
      .window_open_o      (window_open),
      .window_left_o      (window_left),
      .phase_valid_o      (phase_valid),
      .resync_pulse_o     (resync_pulse),
      .slot_valid_o       (slot_valid),
      .slot_crossing_o    (slot_crossing)
  );

  nb_lnk #(
      .NumLinks (NumLinks),
      .LinkWidth(LinkWidth)
  ) u_lnk (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .tdata_i        (tdata),
      .tuser_i        (tuser),
      .tlast_i        (tlast),
      .tvalid_i       (tvalid),
      .tready_o       (tready),
      .enable_i       (enable),
      .link_en_i      (link_en),
      .bank_i         (bank),
      .epoch_i        (epoch),
      .model_valid_i  (model_valid),
      .running_i      (running),
      .phase_i        (phase),
      .phase_valid_i  (phase_valid),
      .resync_pulse_i (resync_pulse),
      .slot_valid_i   (slot_valid),
      .slot_crossing_i(slot_crossing),
      .orbit_lsb_i    (orbit[OrbitLsbWidth-1:0]),
      .window_open_i  (window_open),
      .replay_active_i    (replay_active),
      .playback_valid_i     (playback_valid),
      .playback_payload_i   (playback_payload),
      .playback_cause_i     (playback_cause),
      .playback_link_err_i  (playback_link_err),
      .event_valid_o    (event_valid),
      .event_payload_o  (event_payload),
      .event_tag_o      (event_tag),
      .event_read_o     (event_read),
      .event_live_o     (event_live),
      .status_o       (status),
      .status_clear_i (status_clear),
      .err_count_o    (err_count),
      .link_error_o   (link_error),
      .event_error_o  (event_error)
  );

  // test state
  string    test_name;
  int       cur = 0;
  int       checks = 0;
  int       errors = 0;
  segment   seg = new;
  lnk_model mdl = new;
  int       pulses_seen;
  int       events_seen;
  bit       no_error_expected = 1'b0;
  int       latency_expected = -1;
  bit       rst_plan = 1'b0;
  bit       en_plan = 1'b0;
  bit       first_cycle_beat = 1'b0;
  bit       from_reset = 1'b0;
  bit       pb_active_plan           [int];
  replay_t  pb_plan                  [int];
  int       status_next              [NumLinks];
  bit [4:0] status_bits              [NumLinks];
  int       status_errors            [NumLinks];
  bit       saturated_seen           [NumLinks];
  bit [4:0] sticky_seen              [NumLinks][int];
  bit       link_error_seen          [int];

  function automatic void fail(string msg);
    errors++;
    $display("%0d: MISMATCH %s", cur, msg);
    if (errors > 20) begin
      $display("TEST FAILED");
      $fatal(1, "too many mismatches");
    end
  endfunction

  function automatic void check_eq(string what, longint actual, longint expected);
    checks++;
    if (actual != expected) begin
      fail($sformatf("%s: got %0d expected %0d", what, actual, expected));
    end
  endfunction

  // outputs of cycle cur, before the inputs of cycle cur change
  function automatic void check_outputs();
    if (rst_n == 1'b0) return;
    link_error_seen[cur] = link_error;
    for (int l = 0; l < NumLinks; l++) sticky_seen[l][cur] = status[l].sticky;

    // event record
    if (mdl.events.exists(cur)) begin
      expected_t e = mdl.events[cur];
      check_eq("event_valid", event_valid, 1);
      if (event_valid) begin
        events_seen++;
        check_eq("crossing", event_tag.crossing, e.crossing);
        check_eq("orbit_lsb", event_tag.orbit_lsb, e.orbit_lsb);
        check_eq("cause", event_tag.cause, e.cause);
        check_eq("link_err", event_tag.link_err, e.link_err);
        check_eq("epoch", event_tag.epoch, e.epoch);
        check_eq("bank", event_tag.bank, e.epoch % 2);
        check_eq("playback", event_tag.playback, e.playback);
        check_eq("tag valid", event_tag.valid, 1);
        checks++;
        if (event_payload !== e.payload) begin
          fail($sformatf("payload of crossing %0d", e.crossing));
        end
        check_eq("event_error", event_error, !e.playback && (e.cause != 0));
        if (no_error_expected) check_eq("unexpected error", e.cause, 0);
        if (latency_expected >= 0) check_eq("latency", cur - e.last_beat3, latency_expected);
        mdl.events[cur].seen = 1'b1;
      end
    end else begin
      check_eq("event_valid", event_valid, 0);
      check_eq("event_error", event_error, 0);
    end
    if (link_error) begin
      pulses_seen++;
      check_eq("link_error cycle", mdl.pulse_cycles.exists(cur - 1), 1);
    end

    // slot timing
    if (cur > seg.enable_at && cur < seg.end_at && mdl.state.exists(cur)) begin
      slot_state_t st;
      st = mdl.state[cur];
      check_eq("phase", phase, st.phase);
      check_eq("running", running, st.running);
      if (st.running) begin
        check_eq("crossing_o", crossing, st.crossing);
        check_eq("orbit_o", orbit, st.orbit);
        check_eq("restart_o", restart, st.restart);
      end
      check_eq("window_open", window_open, st.window_open);
      check_eq("window_left", window_left, st.window_left);
    end

    // link status, one cycle after the model writes it
    if (cur > seg.enable_at && cur <= seg.end_at) begin
      for (int l = 0; l < NumLinks; l++) begin
        while (status_next[l] < mdl.status_points[l].size()
               && mdl.status_points[l][status_next[l]].cycle <= cur - 1) begin
          status_bits[l] = mdl.status_points[l][status_next[l]].sticky;
          status_errors[l] = mdl.status_points[l][status_next[l]].errors;
          status_next[l]++;
        end
        check_eq($sformatf("link %0d sticky", l), status[l].sticky, status_bits[l]);
        check_eq($sformatf("link %0d errors", l), err_count[l], status_errors[l]);
        if (err_count[l] == 16'hFFFF) saturated_seen[l] = 1'b1;
      end
    end
  endfunction

  // inputs of cycle cur
  task automatic drive_inputs();
    rst_n = rst_plan;
    enable = en_plan;
    ttc_resync = seg.hw_resync_level.exists(cur);
    sw_resync = seg.sw_resync.exists(cur);
    model_valid = mdl.model_ok_at(seg, cur);
    epoch = epoch_t'(mdl.epoch_at(cur));
    bank = epoch[0];
    orbit_len = OrbitLenWidth'(seg.orbit_len);
    resync_delay = ResyncDelayWidth'(seg.delay);
    quiet_start = crossing_t'(seg.quiet_start);
    quiet_len = OrbitLenWidth'(seg.quiet_len);
    link_en = seg.link_en;
    // a planned clear reaches the unit in the access cycle of its register write, as from the csr
    for (int l = 0; l < NumLinks; l++) begin
      if (seg.clear_at[l].exists(cur)) status_clear[l] = seg.clear_at[l][cur];
      else if (seg.clear_at[l].exists(cur - 1)) status_clear[l] = '0;
    end
    replay_active = pb_active_plan.exists(cur);
    playback_valid = pb_plan.exists(cur);
    if (playback_valid) begin
      playback_payload  = pb_plan[cur].payload;
      playback_cause    = pb_plan[cur].cause;
      playback_link_err = pb_plan[cur].link_err;
    end else begin
      playback_payload  = '0;
      playback_cause    = '0;
      playback_link_err = '0;
    end
    for (int l = 0; l < NumLinks; l++) begin
      if (seg.beats[l].exists(cur)) begin
        beat_t b = seg.beats[l][cur];
        tvalid[l] = 1'b1;
        tdata[l]  = b.data;
        tuser[l]  = {b.num, b.id};
        tlast[l]  = b.last;
      end else begin
        tvalid[l] = 1'b0;
        tdata[l]  = '0;
        tuser[l]  = '0;
        tlast[l]  = 1'b0;
      end
    end
  endtask

  task automatic step();
    @(negedge clk);
    cur++;
    check_outputs();
    rst_n_last = rst_n;
    drive_inputs();
    #1;
    // the read pulses depend on the playback inputs of this cycle, so they are checked after them
    if (rst_n) begin
      check_eq("event_read", event_read, mdl.events.exists(cur + 1));
      check_eq("event_live", event_live, mdl.events.exists(cur + 1) && !mdl.events[cur+1].playback);
    end
    // ready rises one cycle after reset ends
    checks++;
    if (tready !== {NumLinks{rst_n && rst_n_last}}) fail("tready does not follow reset");
    if (cur > Watchdog) begin
      $display("TEST FAILED");
      $fatal(1, "watchdog");
    end
  endtask

  task automatic run_until(int cycle);
    while (cur < cycle) step();
  endtask

  // run one segment: enable, resyncs and traffic planned in seg, from cur on
  task automatic run_segment();
    pulses_seen = 0;
    events_seen = 0;
    link_error_seen.delete();
    foreach (sticky_seen[l]) sticky_seen[l].delete();
    foreach (status_next[l]) begin
      status_next[l] = 0;
      status_bits[l] = '0;
      status_errors[l] = 0;
    end
    rst_plan = 1'b1;
    run_until(seg.enable_at - 1);
    en_plan = 1'b1;
    run_until(seg.end_at - 1);
    en_plan = 1'b0;
    if (!seg.disable_at_end) rst_plan = 1'b0;
    step();
    check_segment();
    from_reset = 1'b0;
  endtask

  function automatic void check_segment();
    int expected_events = 0;
    foreach (mdl.events[c]) begin
      if (c <= cur) begin
        expected_events++;
        if (!mdl.events[c].seen) begin
          fail($sformatf("event of crossing %0d due at %0d not seen", mdl.events[c].crossing, c));
        end
      end
    end
    checks++;
    if (expected_events == 0) fail("segment expected no events");
    check_eq("events seen", events_seen, expected_events);
    check_eq("link_error pulses", pulses_seen, mdl.pulse_cycles.num());
    // a reset at the end clears the status, so it is only compared after a disable
    for (int l = 0; l < NumLinks && seg.disable_at_end; l++) begin
      check_eq($sformatf("link %0d sticky", l), status[l].sticky, mdl.sticky[l]);
      check_eq($sformatf("link %0d errors", l), err_count[l], mdl.count[l]);
      if (seg.enable_at_end) begin
        check_eq($sformatf("link %0d locked", l), status[l].locked, mdl.locked[l]);
        if (mdl.locked[l]) check_eq($sformatf("link %0d lead", l), status[l].lead, mdl.lead[l]);
      end
      // with no beat 3 since the run start the phase is kept, 0 from reset
      if (mdl.beat3_phase[l] >= 0) begin
        check_eq($sformatf("link %0d beat3 phase", l), status[l].beat3_phase, mdl.beat3_phase[l]);
      end else if (from_reset) begin
        check_eq($sformatf("link %0d beat3 phase from reset", l), status[l].beat3_phase, 0);
      end
    end
    $display("%0d: segment done, %0d events, %0d errored, %0d checks so far", cur, events_seen,
             mdl.errored, checks);
  endfunction

  // status clear, written one cycle, gone the next
  task automatic clear_status();
    status_clear = '1;
    step();
    status_clear = '0;
    step();
    for (int l = 0; l < NumLinks; l++) begin
      check_eq("sticky after clear", status[l].sticky, 0);
    end
  endtask

  task automatic reset_block(int cycles);
    rst_plan   = 1'b0;
    en_plan    = 1'b0;
    from_reset = 1'b1;
    repeat (cycles) begin
      step();
      check_eq("no event in reset", event_valid, 0);
      check_eq("not running in reset", running, 0);
    end
  endtask

  `include "tb_lnk_tests.svh"

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "faults";
    $display("test %s", test_name);
    reset_block(3);
    case (test_name)
      "faults", "faults_xinit": test_faults();
      "disabled": test_disabled();
      "orbit3561": test_orbit3561();
      "resync_early": test_resync_early();
      "lead3_min_delay": test_lead3_min_delay();
      "resync_ambiguous", "resync_ambiguous_xinit": test_resync_ambiguous();
      "wrong_id": test_wrong_id();
      "all_faulty": test_all_faulty();
      "single_link": test_single_link();
      "quiet": test_quiet();
      "reset_traffic": test_reset_traffic();
      "reset_phase": test_reset_phase();
      "playback": test_playback();
      "err_saturate": test_err_saturate();
      "read_misaligned": test_read_misaligned();
      "relock_flagged": test_relock_flagged();
      "read_misaligned_flagged": test_read_misaligned_flagged();
      "run_start_end": test_run_start_end();
      "run_start_beat3": test_run_start_beat3();
      "status_clear_cycle": test_status_clear_cycle();
      "status_clear_set": test_status_clear_set();
      default: begin
        $display("TEST FAILED");
        $fatal(1, "unknown test %s", test_name);
      end
    endcase
    if (errors == 0 && checks > 100) begin
      $display("%0d checks", checks);
      $display("TEST PASSED");
    end else begin
      $display("%0d checks, %0d mismatches", checks, errors);
      $display("TEST FAILED");
      $fatal(1, "failed");
    end
    $finish;
  end

endmodule
