// APB4 slave on pclk, handing each access to the core over a four-phase handshake.

module cj_reg_apb (
    input  wire        pclk,
    input  wire        presetn,
    input  wire        psel,
    input  wire        penable,
    input  wire        pwrite,
    input  wire [17:0] paddr,
    input  wire [31:0] pwdata,
    input  wire [ 3:0] pstrb,
    output wire        pready,
    output wire [31:0] prdata,
    output wire        pslverr,
    output wire        apb_req,
    output wire        apb_req_write,
    output wire [17:0] apb_req_addr,
    output wire [31:0] apb_req_wdata,
    input  wire        core_ack,
    input  wire        core_ready,
    input  wire [31:0] core_rdata,
    input  wire        core_err
);

  localparam [3:0] APB_STRB_ALL = 4'hF;

  // STATE
  reg         apb_wait;  // request raised, answer pending
  reg         apb_done;  // drives pready
  reg         apb_known;  // core has reported ready since the APB reset
  reg         apb_ack_seen;  // acknowledge high on the previous edge
  reg         apb_write_q;
  reg  [17:0] apb_addr_q;
  reg  [31:0] apb_wdata_q;
  reg  [31:0] apb_rdata_q;
  reg         apb_err_q;

  wire [ 1:0] apb_from_core;
  wire        apb_ack_p;
  wire        apb_core_ready_p;
  wire        apb_open;
  wire        apb_bad_strb;
  wire        apb_refuse;
  wire        apb_start;

  /* verilator lint_off UNUSEDSIGNAL */
  wire        apb_penable_unused = penable;  // transfers are taken on psel alone
  /* verilator lint_on UNUSEDSIGNAL */

  // CORE STATUS INTO PCLK
  cj_sync #(
      .WIDTH(2)
  ) u_core_sync (
      .clk  (pclk),
      .rst_n(presetn),
      .d    ({core_ready, core_ack}),
      .q    (apb_from_core)
  );

  assign apb_ack_p        = apb_from_core[0];
  assign apb_core_ready_p = apb_from_core[1];

  // ACCESS DECISION
  // A transfer is taken in its SETUP phase, so a refusal shows pready in the
  // first access cycle. The bridge also takes a transfer first seen in its
  // ACCESS phase, which happens when presetn cut the SETUP phase. A transfer
  // that finds the acknowledge of the previous access still high waits for it
  // to fall.
  assign apb_open         = psel && !apb_wait && !apb_done;
  assign apb_bad_strb     = pwrite && (pstrb != APB_STRB_ALL);
  assign apb_refuse       = apb_open && (apb_bad_strb || (apb_known && !apb_core_ready_p));
  assign apb_start        = apb_open && !apb_bad_strb && apb_core_ready_p && !apb_ack_p;

  // ACCESS SEQUENCE
  // Until the core has reported ready once after an APB reset, a low ready
  // only means that the core has not yet settled after that reset, so the
  // transfer is held instead of refused. While waiting, a high acknowledge is
  // always the answer to this request, and a low ready always a core reset.
  // Either can be seen first, and both outcomes are correct. The answer is
  // taken only after the acknowledge has been high on two edges in a row,
  // because a core reset just after the edge that raises it leaves a runt
  // pulse over answer registers that may hold a mix of old and new bits. A
  // real acknowledge stays high until the request falls.
  always @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      apb_wait    <= 1'b0;
      apb_done    <= 1'b0;
      apb_known   <= 1'b0;
      apb_ack_seen <= 1'b0;
      apb_rdata_q <= 32'd0;
      apb_err_q   <= 1'b0;
    end else begin
      apb_done <= 1'b0;
      apb_ack_seen <= apb_wait && apb_ack_p;
      if (apb_core_ready_p) begin
        apb_known <= 1'b1;
      end

      if (apb_wait) begin
        if (apb_ack_p && apb_ack_seen) begin
          apb_wait    <= 1'b0;
          apb_done    <= 1'b1;
          apb_rdata_q <= core_err ? 32'd0 : core_rdata;
          apb_err_q   <= core_err;
        end else if (!apb_core_ready_p) begin
          apb_wait    <= 1'b0;
          apb_done    <= 1'b1;
          apb_rdata_q <= 32'd0;
          apb_err_q   <= 1'b1;
        end
      end else if (apb_refuse) begin
        apb_done    <= 1'b1;
        apb_rdata_q <= 32'd0;
        apb_err_q   <= 1'b1;
      end else if (apb_start) begin
        apb_wait <= 1'b1;
      end
    end
  end

  // REQUEST PAYLOAD
  // No reset. A request raised just before presetn falls can still be in the
  // core synchronizer, and the core must then read the payload that came with
  // it. The core reports ready again only once such a request is gone.
  always @(posedge pclk) begin
    if (apb_start) begin
      apb_write_q <= pwrite;
      apb_addr_q  <= paddr;
      apb_wdata_q <= pwdata;
    end
  end

  assign pready        = apb_done;
  assign prdata        = apb_done ? apb_rdata_q : 32'd0;
  assign pslverr       = apb_done && apb_err_q;

  assign apb_req       = apb_wait;
  assign apb_req_write = apb_write_q;
  assign apb_req_addr  = apb_addr_q;
  assign apb_req_wdata = apb_wdata_q;

endmodule
