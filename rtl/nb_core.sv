`include "nb_assert.svh"

module nb_core
  import nb_pkg::*;
#(
    parameter build_e Build = BuildObject,
    parameter int unsigned NumTrees = 128,
    localparam int unsigned NumLinks = (Build == BuildObject) ? ObjLinks : TwrLinks,
    localparam int unsigned LinkWidth = (Build == BuildObject) ? ObjLinkWidth : TwrLinkWidth
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    // links
    input  logic      [      NumLinks-1:0][LinkWidth-1:0] lnk_tdata_i,
    input  logic      [      NumLinks-1:0][UserWidth-1:0] lnk_tuser_i,
    input  logic      [      NumLinks-1:0]                lnk_tlast_i,
    input  logic      [      NumLinks-1:0]                lnk_tvalid_i,
    output logic      [      NumLinks-1:0]                lnk_tready_o,
    // ttc
    input  logic                                          ttc_resync_i,
    // apb
    input  logic                                          apb_psel_i,
    input  logic                                          apb_penable_i,
    input  logic                                          apb_pwrite_i,
    input  logic      [  ApbAddrWidth-1:0]                apb_paddr_i,
    input  logic      [  ApbDataWidth-1:0]                apb_pwdata_i,
    input  logic      [ApbDataWidth/8-1:0]                apb_pstrb_i,
    input  logic      [               2:0]                apb_pprot_i,
    output logic      [  ApbDataWidth-1:0]                apb_prdata_o,
    output logic                                          apb_pready_o,
    output logic                                          apb_pslverr_o,
    output logic                                          irq_o,
    // decision
    output decision_t                                     dec_o,
    // spy readout
    output logic      [              63:0]                spy_tdata_o,
    output logic                                          spy_tlast_o,
    output logic                                          spy_tvalid_o,
    // the spy readout is not built in this release
    // verilator lint_off UNUSEDSIGNAL
    input  logic                                          spy_tready_i
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int unsigned NumEngines = NumTrees / 4;
  localparam int unsigned Latency = (Build == BuildObject) ? LatencyObj : LatencyTwr;
  localparam int unsigned InFlightCycles = Latency - LatLnk + 1;

  `NB_ASSERT_INIT(trees_multiple_of_four,
                  (NumTrees % 4 == 0) && (NumTrees >= 4) && (NumTrees <= 128))

  // reset
  logic rst_n;

  nb_rst_sync u_rst_sync (
      .clk_i,
      .rst_ni,
      .rst_no(rst_n)
  );

  // configuration and status
  logic                                                 enable;
  logic                                                 sw_resync;
  logic                                                 commit_req;
  logic      [   OrbitLenWidth-1:0]                     orbit_len;
  logic      [ResyncDelayWidth-1:0]                     resync_delay;
  logic      [   OutDelayWidth-1:0]                     out_delay;
  logic      [        NumLinks-1:0]                     link_en;
  logic      [   CrossingWidth-1:0]                     quiet_start;
  logic      [   OrbitLenWidth-1:0]                     quiet_len;
  logic      [         PtWidth-1:0]                     ht_threshold;
  algo_vec_t                                            default_word;
  logic                                                 default_accept;
  algo_vec_t                                            mask;
  algo_vec_t                                            veto;
  logic      [        NumAlgos-1:0][ PrescaleWidth-1:0] prescale;
  logic      [        NumAlgos-1:0]                     prescale_clear;
  logic                                                 counter_clear;
  logic                                                 sine_we;
  logic      [  SineIndexWidth-1:0]                     sine_addr;
  logic      [       SineWidth-1:0]                     sine_wdata;
  logic      [  SineIndexWidth-1:0]                     sine_raddr;
  logic      [       SineWidth-1:0]                     sine_rdata;
  logic      [        NumLinks-1:0][LinkStickyBits-1:0] status_clear;

  // timing
  logic                                                 running;
  phase_t                                               phase;
  crossing_t                                            crossing;
  logic      [ OrbitCountWidth-1:0]                     orbit;
  logic                                                 restart;
  logic                                                 restart_scheduled;
  logic                                                 window_open;
  logic      [ WindowLeftWidth-1:0]                     window_left;

  // slot table for the link writers
  localparam int unsigned SlotsBehind = 2;
  localparam int unsigned SlotTable = SlotsBehind + 1 + AlignDepth;
  logic                                                  phase_valid;
  logic                                                  resync_pulse;
  logic         [     SlotTable-1:0]                     slot_valid;
  crossing_t    [     SlotTable-1:0]                     slot_crossing;

  // links
  logic                                                  evt_valid;
  payload_t                                              evt_payload;
  tag_t                                                  evt_tag;
  logic                                                  evt_read;
  link_status_t [      NumLinks-1:0]                     link_status;
  logic         [      NumLinks-1:0][LinkCountWidth-1:0] link_errors;
  logic                                                  link_error;
  logic                                                  event_error;

  // model
  model_wr_t                                             model_wr;
  epoch_t                                                epoch;
  logic                                                  model_valid;
  logic                                                  copying;
  logic                                                  pending;
  logic                                                  commit_done;
  logic                                                  commit_abort;
  logic         [              15:0]                     abort_count;
  logic                                                  shd_req;
  logic                                                  shd_write;
  row_addr_t                                             shd_row;
  logic         [WordIndexWidth-1:0]                     shd_word;
  logic         [              31:0]                     shd_wdata;
  logic                                                  shd_ack;
  logic                                                  shd_err;
  logic         [              31:0]                     shd_rdata;

  // pipeline
  logic                                                  fv_valid;
  feature_vec_t                                          fv;
  tag_t                                                  fv_tag;
  logic                                                  leaf_valid;
  phase_t                                                leaf_phase;
  leaf_t        [    NumEngines-1:0]                     leaf;
  class_t       [    NumEngines-1:0]                     leaf_class;
  tag_t                                                  leaf_tag;
  logic                                                  score_valid;
  score_vec_t                                            score;
  tag_t                                                  score_tag;
  // the spy takes the early decision and the due vector, and it is not built in this release
  // verilator lint_off UNUSEDSIGNAL
  decision_t                                             early;
  algo_vec_t                                             due;
  // verilator lint_on UNUSEDSIGNAL

  // registers
  nb_csr #(
      .Build   (Build),
      .NumTrees(NumTrees)
  ) u_csr (
      .clk_i,
      .rst_ni             (rst_n),
      .apb_psel_i,
      .apb_penable_i,
      .apb_pwrite_i,
      .apb_paddr_i,
      .apb_pwdata_i,
      .apb_pstrb_i,
      .apb_pprot_i,
      .apb_prdata_o,
      .apb_pready_o,
      .apb_pslverr_o,
      .irq_o,
      .enable_o           (enable),
      .sw_resync_o        (sw_resync),
      .commit_req_o       (commit_req),
      .orbit_len_o        (orbit_len),
      .resync_delay_o     (resync_delay),
      .out_delay_o        (out_delay),
      .link_en_o          (link_en),
      .quiet_start_o      (quiet_start),
      .quiet_len_o        (quiet_len),
      .ht_threshold_o     (ht_threshold),
      .default_word_o     (default_word),
      .default_accept_o   (default_accept),
      .mask_o             (mask),
      .veto_o             (veto),
      .prescale_o         (prescale),
      .prescale_clear_o   (prescale_clear),
      .counter_clear_o    (counter_clear),
      .sine_we_o          (sine_we),
      .sine_addr_o        (sine_addr),
      .sine_wdata_o       (sine_wdata),
      .sine_raddr_o       (sine_raddr),
      .sine_rdata_i       (sine_rdata),
      .shd_req_o          (shd_req),
      .shd_write_o        (shd_write),
      .shd_row_o          (shd_row),
      .shd_word_o         (shd_word),
      .shd_wdata_o        (shd_wdata),
      .shd_ack_i          (shd_ack),
      .shd_err_i          (shd_err),
      .shd_rdata_i        (shd_rdata),
      .running_i          (running),
      .crossing_i         (crossing),
      .orbit_i            (orbit),
      .restart_i          (restart),
      .restart_scheduled_i(restart_scheduled),
      .evt_read_i         (evt_read),
      .event_error_i      (event_error),
      .link_status_i      (link_status),
      .link_errors_i      (link_errors),
      .link_error_i       (link_error),
      .status_clear_o     (status_clear),
      .epoch_i            (epoch),
      .model_valid_i      (model_valid),
      .copying_i          (copying),
      .pending_i          (pending),
      .commit_done_i      (commit_done),
      .commit_abort_i     (commit_abort),
      .abort_count_i      (abort_count)
  );

  // timing and links
  nb_ttc u_ttc (
      .clk_i,
      .rst_ni             (rst_n),
      .enable_i           (enable),
      .resync_i           (ttc_resync_i),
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
      .clk_i,
      .rst_ni         (rst_n),
      .tdata_i        (lnk_tdata_i),
      .tuser_i        (lnk_tuser_i),
      .tlast_i        (lnk_tlast_i),
      .tvalid_i       (lnk_tvalid_i),
      .tready_o       (lnk_tready_o),
      .enable_i       (enable),
      .link_en_i      (link_en),
      .epoch_i        (epoch),
      .model_ok_i     (model_valid && !copying),
      .running_i      (running),
      .phase_i        (phase),
      .phase_valid_i  (phase_valid),
      .resync_pulse_i (resync_pulse),
      .slot_valid_i   (slot_valid),
      .slot_crossing_i(slot_crossing),
      .orbit_lsb_i    (orbit[OrbitLsbWidth-1:0]),
      .window_open_i  (window_open),
      .evt_valid_o    (evt_valid),
      .evt_payload_o  (evt_payload),
      .evt_tag_o      (evt_tag),
      .evt_read_o     (evt_read),
      .status_o       (link_status),
      .status_clear_i (status_clear),
      .err_count_o    (link_errors),
      .link_error_o   (link_error),
      .event_error_o  (event_error)
  );

  // model store
  nb_mdl #(
      .NumTrees      (NumTrees),
      .InFlightCycles(InFlightCycles)
  ) u_mdl (
      .clk_i,
      .rst_ni             (rst_n),
      .shd_req_i          (shd_req),
      .shd_write_i        (shd_write),
      .shd_row_i          (shd_row),
      .shd_word_i         (shd_word),
      .shd_wdata_i        (shd_wdata),
      .shd_ack_o          (shd_ack),
      .shd_err_o          (shd_err),
      .shd_rdata_o        (shd_rdata),
      .commit_req_i       (commit_req),
      .window_open_i      (window_open),
      .window_left_i      (window_left),
      .restart_scheduled_i(restart_scheduled),
      .evt_read_i         (evt_read),
      .playback_active_i  (1'b0),
      .model_wr_o         (model_wr),
      .epoch_o            (epoch),
      .model_valid_o      (model_valid),
      .copying_o          (copying),
      .pending_o          (pending),
      .done_o             (commit_done),
      .abort_o            (commit_abort),
      .abort_count_o      (abort_count)
  );

  // features
  nb_feat #(
      .Build(Build)
  ) u_feat (
      .clk_i,
      .rst_ni        (rst_n),
      .evt_valid_i   (evt_valid),
      .evt_payload_i (evt_payload),
      .evt_tag_i     (evt_tag),
      .ht_threshold_i(ht_threshold),
      .sine_we_i     (sine_we),
      .sine_addr_i   (sine_addr),
      .sine_wdata_i  (sine_wdata),
      .sine_raddr_i  (sine_raddr),
      .sine_rdata_o  (sine_rdata),
      .fv_valid_o    (fv_valid),
      .fv_o          (fv),
      .fv_tag_o      (fv_tag)
  );

  // trees
  nb_tree #(
      .NumTrees(NumTrees)
  ) u_tree (
      .clk_i,
      .rst_ni      (rst_n),
      .fv_valid_i  (fv_valid),
      .fv_i        (fv),
      .fv_tag_i    (fv_tag),
      .model_wr_i  (model_wr),
      .leaf_valid_o(leaf_valid),
      .leaf_phase_o(leaf_phase),
      .leaf_o      (leaf),
      .leaf_class_o(leaf_class),
      .leaf_tag_o  (leaf_tag)
  );

  // scores
  nb_acc #(
      .Build   (Build),
      .NumTrees(NumTrees)
  ) u_acc (
      .clk_i,
      .rst_ni       (rst_n),
      .leaf_valid_i (leaf_valid),
      .leaf_phase_i (leaf_phase),
      .leaf_i       (leaf),
      .leaf_class_i (leaf_class),
      .leaf_tag_i   (leaf_tag),
      .model_wr_i   (model_wr),
      .score_valid_o(score_valid),
      .score_o      (score),
      .score_tag_o  (score_tag)
  );

  // decision
  nb_dec u_dec (
      .clk_i,
      .rst_ni          (rst_n),
      .score_valid_i   (score_valid),
      .score_i         (score),
      .score_tag_i     (score_tag),
      .model_wr_i      (model_wr),
      .prescale_i      (prescale),
      .prescale_clear_i(prescale_clear),
      .counter_clear_i (counter_clear),
      .mask_i          (mask),
      .veto_i          (veto),
      .default_word_i  (default_word),
      .default_accept_i(default_accept),
      .out_delay_i     (out_delay),
      .early_o         (early),
      .due_o           (due),
      .dec_o
  );

  // spy readout is not built in this release
  assign spy_tdata_o  = '0;
  assign spy_tlast_o  = 1'b0;
  assign spy_tvalid_o = 1'b0;

  // fixed latency and order from the read to the decision
`ifndef SYNTHESIS
  localparam int unsigned Flight = Latency - LatLnk;

  logic [Flight-1:0] flight_valid_q;
  crossing_t [Flight-1:0] flight_crossing_q;
  epoch_t [Flight-1:0] flight_epoch_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      flight_valid_q <= '0;
    end else begin
      flight_valid_q <= {flight_valid_q[Flight-2:0], evt_valid};
    end
  end

  always_ff @(posedge clk_i) begin
    flight_crossing_q <= {flight_crossing_q[Flight-2:0], evt_tag.crossing};
    flight_epoch_q <= {flight_epoch_q[Flight-2:0], evt_tag.epoch};
  end

  `NB_ASSERT(DecisionAtFixedLatency, early.valid == flight_valid_q[Flight-1], clk_i, rst_n)
  `NB_ASSERT(DecisionInOrder, early.valid |-> early.crossing == flight_crossing_q[Flight-1], clk_i,
             rst_n)
  `NB_ASSERT(DecisionEpochBound, early.valid |-> early.epoch == flight_epoch_q[Flight-1], clk_i,
             rst_n)
  `NB_ASSERT(CopyOnlyWhenEmpty, model_wr.valid |-> !evt_valid && (flight_valid_q == '0), clk_i,
             rst_n)
`endif

endmodule
