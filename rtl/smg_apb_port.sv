`include "smg_assert.svh"

module smg_apb_port
  import smg_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  apb_req_t              apb_req_i,
    output apb_rsp_t              apb_rsp_o,
    output logic                  req_valid_o,
    output logic                  req_write_o,
    output logic     [APB_AW-1:0] req_addr_o,
    output word_t                 req_wdata_o,
    input  logic                  rsp_valid_i,
    input  logic                  rsp_err_i,
    input  word_t                 rsp_rdata_i
);

  // Every register here takes an APB input or drives PREADY, PRDATA and PSLVERR, and rst_ni is
  // the debug port reset, which falls with dbg_rst_ni between clock edges. The debug unit takes
  // the request only through registers of its own reset.
  logic busy_q, take;
  logic req_valid_q, req_write_q;
  logic [APB_AW-1:0] req_addr_q;
  word_t req_wdata_q;
  logic pready_q, pslverr_q;
  word_t prdata_q;

  // A transfer is taken in its first cycle with PSEL, which is its access phase when its setup
  // phase fell in the reset. The port stays busy through the cycle of PREADY, so that access
  // phase is not taken again.
  assign take = !busy_q && apb_req_i.psel;

  // the access phase is known from the setup that was taken, so PENABLE is read only by the checks
  logic unused_penable;
  assign unused_penable = apb_req_i.penable;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q      <= 1'b0;
      req_valid_q <= 1'b0;
      req_write_q <= 1'b0;
      req_addr_q  <= '0;
      req_wdata_q <= '0;
    end else begin
      busy_q      <= take || (busy_q && !pready_q);
      req_valid_q <= take;
      if (take) begin
        req_write_q <= apb_req_i.pwrite;
        req_addr_q  <= apb_req_i.paddr;
        req_wdata_q <= apb_req_i.pwdata;
      end
    end
  end

  assign req_valid_o = req_valid_q;
  assign req_write_o = req_write_q;
  assign req_addr_o  = req_addr_q;
  assign req_wdata_o = req_wdata_q;

  // answer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q  <= '0;
    end else begin
      pready_q  <= rsp_valid_i;
      pslverr_q <= rsp_valid_i && rsp_err_i;
      if (rsp_valid_i) prdata_q <= rsp_rdata_i;
    end
  end

  always_comb begin
    apb_rsp_o.pready  = pready_q;
    apb_rsp_o.pslverr = pslverr_q;
    apb_rsp_o.prdata  = prdata_q;
  end

  // The first edge is not checked, because a port reset that starts low in a simulation from
  // random state clears nothing before it.

  // APB protocol of the requester
  `SMG_ASSERT(ApbAccessAfterSetup_A, ##1 apb_req_i.psel && apb_req_i.penable |-> $past
                                     (apb_req_i.psel), clk_i, rst_ni === 1'b1)
  `SMG_ASSERT(
      ApbHeld_A,
      ##1 apb_req_i.psel && apb_req_i.penable && !apb_rsp_o.pready |=> apb_req_i.psel && apb_req_i.penable && $stable
      (apb_req_i.paddr) && $stable(apb_req_i.pwrite) && $stable(apb_req_i.pwdata), clk_i,
      rst_ni === 1'b1)
  `SMG_ASSERT(ApbSetupToAccess_A,
              ##1 apb_req_i.psel && !apb_req_i.penable |=> apb_req_i.psel && apb_req_i.penable,
              clk_i, rst_ni === 1'b1)

  // APB protocol of this port
  `SMG_ASSERT(ApbReadyInAccess_A, ##1 apb_rsp_o.pready |-> apb_req_i.psel && apb_req_i.penable,
              clk_i, rst_ni === 1'b1)
  `SMG_ASSERT(ApbErrWithReady_A, ##1 apb_rsp_o.pslverr |-> apb_rsp_o.pready, clk_i, rst_ni === 1'b1)
  `SMG_ASSERT_KNOWN(ApbReadyKnown_A, apb_rsp_o.pready, clk_i, rst_ni === 1'b1)

  // one answer for each request, while it is open
  `SMG_ASSERT(AnswerOpen_A, ##1 rsp_valid_i |-> busy_q && !pready_q, clk_i, rst_ni === 1'b1)
  `SMG_ASSERT(OneRequest_A, ##1 req_valid_q |=> !req_valid_q, clk_i, rst_ni === 1'b1)

endmodule
