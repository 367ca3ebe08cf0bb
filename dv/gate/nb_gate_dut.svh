  localparam time ClockPeriod = 10ns;
  localparam int unsigned ResetCycles = 8;
  localparam int unsigned ApbWaitLimit = 16;

  logic                                               clk;
  logic                                               rst_n;
  logic [             ObjLinks-1:0][ObjLinkWidth-1:0] lnk_tdata;
  logic [             ObjLinks-1:0][   UserWidth-1:0] lnk_tuser;
  logic [             ObjLinks-1:0]                   lnk_tlast;
  logic [             ObjLinks-1:0]                   lnk_tvalid;
  wire  [             ObjLinks-1:0]                   lnk_tready;
  logic                                               ttc_resync;
  logic                                               psel;
  logic                                               penable;
  logic                                               pwrite;
  logic [         ApbAddrWidth-1:0]                   paddr;
  logic [         ApbDataWidth-1:0]                   pwdata;
  logic [       ApbDataWidth/8-1:0]                   pstrb;
  wire  [         ApbDataWidth-1:0]                   prdata;
  wire                                                pready;
  wire                                                pslverr;
  wire                                                irq;
  wire                                                dec_valid;
  wire  [             NumAlgos-1:0]                   dec_word;
  wire                                                dec_accept;
  wire                                                dec_error;
  wire                                                dec_playback;
  wire  [        CrossingWidth-1:0]                   dec_crossing;
  wire  [           EpochWidth-1:0]                   dec_epoch;
  wire  [NumClasses*ScoreWidth-1:0]                   dec_score;
  wire  [                     63:0]                   spy_tdata;
  wire                                                spy_tlast;
  wire                                                spy_tvalid;
  logic                                               spy_tready;

  nb_top_obj dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .test_mode_i   (1'b0),
      .lnk_tdata_i   (lnk_tdata),
      .lnk_tuser_i   (lnk_tuser),
      .lnk_tlast_i   (lnk_tlast),
      .lnk_tvalid_i  (lnk_tvalid),
      .lnk_tready_o  (lnk_tready),
      .ttc_resync_i  (ttc_resync),
      .apb_psel_i    (psel),
      .apb_penable_i (penable),
      .apb_pwrite_i  (pwrite),
      .apb_paddr_i   (paddr),
      .apb_pwdata_i  (pwdata),
      .apb_pstrb_i   (pstrb),
      .apb_pprot_i   (3'b000),
      .apb_prdata_o  (prdata),
      .apb_pready_o  (pready),
      .apb_pslverr_o (pslverr),
      .irq_o         (irq),
      .dec_valid_o   (dec_valid),
      .dec_word_o    (dec_word),
      .dec_accept_o  (dec_accept),
      .dec_error_o   (dec_error),
      .dec_playback_o(dec_playback),
      .dec_crossing_o(dec_crossing),
      .dec_epoch_o   (dec_epoch),
      .dec_score_o   (dec_score),
      .spy_tdata_o   (spy_tdata),
      .spy_tlast_o   (spy_tlast),
      .spy_tvalid_o  (spy_tvalid),
      .spy_tready_i  (spy_tready)
  );

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = ~clk;
  end

  // inputs idle, reset asserted
  task automatic drive_idle();
    rst_n      = 1'b0;
    lnk_tdata  = '0;
    lnk_tuser  = '0;
    lnk_tlast  = '0;
    lnk_tvalid = '0;
    ttc_resync = 1'b0;
    psel       = 1'b0;
    penable    = 1'b0;
    pwrite     = 1'b0;
    paddr      = '0;
    pwdata     = '0;
    pstrb      = '0;
    spy_tready = 1'b1;
  endtask

  // one apb transfer, driven between clock edges
  task automatic apb_access(input logic write, input logic [ApbAddrWidth-1:0] addr,
                            input logic [ApbDataWidth-1:0] data,
                            output logic [ApbDataWidth-1:0] rdata, output logic error,
                            output logic timed_out);
    int unsigned waits = 0;
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = data;
    pstrb   = write ? '1 : '0;
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    while (pready !== 1'b1 && waits < ApbWaitLimit) begin
      waits++;
      @(posedge clk);
    end
    timed_out = pready !== 1'b1;
    rdata = prdata;
    error = pslverr;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask
