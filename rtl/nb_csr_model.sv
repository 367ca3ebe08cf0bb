`include "nb_assert.svh"

module nb_csr_model
  import nb_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // access decode of nb_csr
    input  logic                                 access_next_i,
    input  logic                                 access_i,
    input  logic                                 data_sel_i,
    input  logic                                 addr_write_i,
    input  logic                                 write_i,
    input  logic            [ApbStrobeWidth-1:0] strb_i,
    input  logic            [  ApbDataWidth-1:0] wdata_i,
    // answer
    output logic                                 wait_o,
    output logic                                 refused_o,
    output logic                                 error_o,
    output logic            [  ApbDataWidth-1:0] rdata_o,
    output model_addr_reg_t                      addr_read_o,
    // shadow model port
    output logic                                 shadow_req_o,
    output logic                                 shadow_write_o,
    output row_addr_t                            shadow_row_o,
    output logic            [WordIndexWidth-1:0] shadow_word_o,
    output logic            [  ApbDataWidth-1:0] shadow_wdata_o,
    input  logic                                 shadow_ack_i,
    input  logic                                 shadow_err_i,
    input  logic            [  ApbDataWidth-1:0] shadow_rdata_i
);

  // the reserved fields of MODEL_ADDR ignore writes
  // verilator lint_off UNUSEDSIGNAL
  model_addr_reg_t addr_wdata;
  // verilator lint_on UNUSEDSIGNAL

  row_addr_t row_q;
  logic [WordIndexWidth-1:0] word_q;
  logic req_q;
  logic write_q;
  logic [ApbDataWidth-1:0] wdata_q;
  logic read_wait_q;
  logic wait_q;
  logic full_strobe;
  logic req_next;

  assign addr_wdata = model_addr_reg_t'(wdata_i);
  assign full_strobe = strb_i == '1;

  // MODEL_DATA request, decoded a cycle ahead so that the port takes it in the first access cycle
  assign req_next = access_next_i && data_sel_i && (!write_i || full_strobe);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q   <= 1'b0;
      wait_q  <= 1'b0;
      write_q <= 1'b0;
      wdata_q <= '0;
    end else begin
      req_q  <= req_next;
      wait_q <= access_next_i && data_sel_i && !write_i;
      if (access_next_i) begin
        write_q <= write_i;
        wdata_q <= wdata_i;
      end
    end
  end

  // refusals of the completion cycle
  assign refused_o = data_sel_i && (write_i ? (!full_strobe || shadow_err_i) : shadow_err_i);
  assign error_o   = (read_wait_q || (req_q && write_q)) && shadow_err_i;

  // word address, stepping after every access that was not refused
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_q       <= '0;
      word_q      <= '0;
      read_wait_q <= 1'b0;
    end else begin
      read_wait_q <= req_q && !write_q;
      if (addr_write_i) begin
        row_q  <= addr_wdata.row;
        word_q <= addr_wdata.word;
      end else if (access_i && !wait_q && data_sel_i && !refused_o) begin
        {row_q, word_q} <= {row_q, word_q} + 1'b1;
      end
    end
  end

  always_comb begin
    addr_read_o = '0;
    addr_read_o.row = row_q;
    addr_read_o.word = word_q;
  end

  assign wait_o = wait_q;
  assign rdata_o = (read_wait_q && !shadow_err_i) ? shadow_rdata_i : '0;

  // shadow model port, writes answered at once and reads one cycle later
  assign shadow_req_o = req_q;
  assign shadow_write_o = write_q;
  assign shadow_row_o = row_q;
  assign shadow_word_o = word_q;
  assign shadow_wdata_o = wdata_q;

  // checks
  `NB_ASSERT_INIT(addr_layout_fits, $bits(model_addr_reg_t) == ApbDataWidth)
  `NB_ASSERT(request_in_first_access,
             shadow_req_o == (access_i && data_sel_i && (write_i ? full_strobe : !read_wait_q)))
  `NB_ASSERT(request_holds_data, shadow_req_o && shadow_write_o |-> write_i && (wdata_i == wdata_q))
  `NB_ASSERT(wait_for_read, wait_q |-> access_i && data_sel_i && !write_i)
  `NB_ASSERT(wait_is_one_cycle, wait_q |=> !wait_q)
  `NB_ASSERT_NEVER(address_written_while_waiting, addr_write_i && (wait_q || read_wait_q))
  `NB_ASSERT(read_answered, read_wait_q |-> shadow_ack_i)
  `NB_ASSERT(ack_expected, shadow_ack_i |-> read_wait_q || (shadow_req_o && shadow_write_o))
  `NB_ASSERT(write_answered, shadow_req_o && shadow_write_o |-> shadow_ack_i)
  `NB_ASSERT_KNOWN(request_known, shadow_req_o)
  `NB_COVER(read_completes, access_i && data_sel_i && !write_i && read_wait_q)

endmodule
