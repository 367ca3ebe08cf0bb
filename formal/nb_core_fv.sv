module nb_core_fv
  import nb_pkg::*;
#(
    parameter build_e Build = BuildObject,
    parameter int unsigned NumTrees = 4,
    localparam int unsigned NumLinks = (Build == BuildObject) ? ObjLinks : TwrLinks,
    localparam int unsigned LinkWidth = (Build == BuildObject) ? ObjLinkWidth : TwrLinkWidth
) (
    input logic                                     clk_i,
    input logic                                     rst_ni,
    input logic [NumLinks-1:0][      LinkWidth-1:0] lnk_tdata_i,
    input logic [NumLinks-1:0][      UserWidth-1:0] lnk_tuser_i,
    input logic [NumLinks-1:0]                      lnk_tlast_i,
    input logic [NumLinks-1:0]                      lnk_tvalid_i,
    input logic                                     ttc_resync_i,
    input logic                                     apb_psel_i,
    input logic                                     apb_penable_i,
    input logic                                     apb_pwrite_i,
    input logic [ApbAddrWidth-1:0]                  apb_paddr_i,
    input logic [ApbDataWidth-1:0]                  apb_pwdata_i,
    input logic [ApbDataWidth/8-1:0]                apb_pstrb_i,
    input logic [             2:0]                  apb_pprot_i,
    input logic                                     spy_tready_i
);

  logic [NumLinks-1:0] lnk_tready;
  logic [ApbDataWidth-1:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;
  logic irq;
  decision_t dec;
  logic [63:0] spy_tdata;
  logic spy_tlast;
  logic spy_tvalid;

  nb_core #(
      .Build   (Build),
      .NumTrees(NumTrees)
  ) u_core (
      .clk_i,
      .rst_ni,
      .test_mode_i  (1'b0),
      .lnk_tdata_i,
      .lnk_tuser_i,
      .lnk_tlast_i,
      .lnk_tvalid_i,
      .lnk_tready_o (lnk_tready),
      .ttc_resync_i,
      .apb_psel_i,
      .apb_penable_i,
      .apb_pwrite_i,
      .apb_paddr_i,
      .apb_pwdata_i,
      .apb_pstrb_i,
      .apb_pprot_i,
      .apb_prdata_o (apb_prdata),
      .apb_pready_o (apb_pready),
      .apb_pslverr_o(apb_pslverr),
      .irq_o        (irq),
      .dec_o        (dec),
      .spy_tdata_o  (spy_tdata),
      .spy_tlast_o  (spy_tlast),
      .spy_tvalid_o (spy_tvalid),
      .spy_tready_i
  );

  // the run starts in reset, which may assert again at any time
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume_reset_first : assume (!rst_ni);
    end
  end

  // apb4 requester rules
  logic setup_q;
  logic waiting_q;
  logic [ApbAddrWidth-1:0] paddr_q;
  logic pwrite_q;
  logic [ApbDataWidth-1:0] pwdata_q;
  logic [ApbDataWidth/8-1:0] pstrb_q;

  always_ff @(posedge clk_i) begin
    setup_q   <= apb_psel_i && !apb_penable_i;
    waiting_q <= apb_psel_i && apb_penable_i && !apb_pready;
    paddr_q   <= apb_paddr_i;
    pwrite_q  <= apb_pwrite_i;
    pwdata_q  <= apb_pwdata_i;
    pstrb_q   <= apb_pstrb_i;
  end

  always_comb begin
    assume_enable_selected : assume (!apb_penable_i || apb_psel_i);
    if (started_q && (setup_q || waiting_q)) begin
      assume_access_follows : assume (apb_psel_i && apb_penable_i);
      assume_access_stable :
      assume ((apb_paddr_i == paddr_q) && (apb_pwrite_i == pwrite_q) && (apb_pwdata_i == pwdata_q)
          && (apb_pstrb_i == pstrb_q));
    end
    if (started_q && !setup_q) begin
      assume_setup_first : assume (!apb_penable_i || waiting_q);
    end
  end

endmodule
