// Playout staging buffer: two packet buffers between the parser and the ring writer

module cj_pob_stage (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        stg_hold,
    input  wire        prs_pb_valid,
    output wire        pob_pb_ready,
    input  wire [63:0] prs_pb_data,
    input  wire        prs_pb_first,
    input  wire        prs_pb_last,
    input  wire [ 5:0] prs_pb_flow,
    input  wire [27:0] prs_pb_pos,
    input  wire [ 7:0] prs_pb_seg,
    output wire        stg_valid,
    output wire [ 5:0] stg_flow,
    output wire [27:0] stg_pos,
    output wire [ 7:0] stg_seg,
    input  wire        wr_stg_take,
    input  wire        wr_stg_ren,
    input  wire [ 7:0] wr_stg_raddr,
    output wire [63:0] stg_rdata,
    input  wire        wr_stg_release
);

  localparam BUF_AW = 8;  // 256 words, a 1500-byte payload needs 188

  // BUFFER STATE
  reg  [       1:0] stg_full;
  reg               stg_wbuf;  // buffer being filled
  reg               stg_rbuf;  // buffer owned by the ring writer
  reg               stg_dbuf;  // next buffer for the writer decision
  reg  [       1:0] stg_taken;  // decided, not yet released
  reg  [BUF_AW-1:0] stg_widx;
  reg  [       5:0] stg_flow_q                                       [0:1];
  reg  [      27:0] stg_pos_q                                        [0:1];
  reg  [       7:0] stg_seg_q                                        [0:1];

  wire              stg_take;
  wire              stg_wr_en;

  assign pob_pb_ready = !stg_full[stg_wbuf] && !stg_hold;
  assign stg_take = prs_pb_valid && pob_pb_ready;

  // Words past the buffer are dropped. Slot lengths come from the configuration, not the packet.
  assign stg_wr_en = stg_take && (prs_pb_first || stg_widx != {BUF_AW{1'b1}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stg_full  <= 2'b00;
      stg_wbuf  <= 1'b0;
      stg_rbuf  <= 1'b0;
      stg_dbuf  <= 1'b0;
      stg_taken <= 2'b00;
      stg_widx  <= {BUF_AW{1'b0}};
    end else begin
      if (stg_take) begin
        if (prs_pb_last) begin
          stg_full[stg_wbuf] <= 1'b1;
          stg_wbuf <= ~stg_wbuf;
          stg_widx <= {BUF_AW{1'b0}};
        end else if (prs_pb_first) begin
          stg_widx <= {{(BUF_AW - 1) {1'b0}}, 1'b1};
        end else if (stg_widx != {BUF_AW{1'b1}}) begin
          stg_widx <= stg_widx + 1'b1;
        end
      end
      if (wr_stg_take) begin
        stg_taken[stg_dbuf] <= 1'b1;
        stg_dbuf <= ~stg_dbuf;
      end
      if (wr_stg_release) begin
        stg_full[stg_rbuf] <= 1'b0;
        stg_taken[stg_rbuf] <= 1'b0;
        stg_rbuf <= ~stg_rbuf;
      end
    end
  end

  // DESCRIPTORS
  always @(posedge clk) begin
    if (stg_take && prs_pb_first) begin
      stg_flow_q[stg_wbuf] <= prs_pb_flow;
      stg_pos_q[stg_wbuf]  <= prs_pb_pos;
      stg_seg_q[stg_wbuf]  <= prs_pb_seg;
    end
  end

  // The writer decides the next buffer while it still streams the one in stg_rbuf
  assign stg_valid = stg_full[stg_dbuf] && !stg_taken[stg_dbuf];
  assign stg_flow  = stg_flow_q[stg_dbuf];
  assign stg_pos   = stg_pos_q[stg_dbuf];
  assign stg_seg   = stg_seg_q[stg_dbuf];

  // PAYLOAD RAM
  cj_ram_dp #(
      .DW(64),
      .AW(BUF_AW + 1)
  ) u_stage_ram (
      .clk  (clk),
      .wen  (stg_wr_en),
      .waddr({stg_wbuf, prs_pb_first ? {BUF_AW{1'b0}} : stg_widx}),
      .wdata(prs_pb_data),
      .ren  (wr_stg_ren),
      .raddr({stg_rbuf, wr_stg_raddr}),
      .rdata(stg_rdata)
  );

endmodule
