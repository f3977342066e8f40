// Cuts the VSD and Ctrl_AxC byte stream into packet and segment pieces

module cj_pkt_cb (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        cwd_cb_valid,
    output wire        pkt_cb_ready,
    input  wire        cwd_cb_ctrl,
    input  wire [63:0] cwd_cb_data,
    input  wire [ 3:0] cwd_cb_count,
    input  wire        cwd_cb_hfs,
    input  wire [19:0] cwd_cb_hf,
    input  wire        cwd_cb_bank,
    input  wire [43:0] ft_lim,
    input  wire [ 3:0] ft_seg_mode,
    input  wire [43:0] ft_seg,
    input  wire [51:0] ft_vbytes,
    output wire        cb_op_valid,
    input  wire        cb_op_ready,
    output wire        cb_op_ctrl,
    output wire [63:0] cb_op_data,
    output wire [ 3:0] cb_op_count,
    output wire        cb_op_last,
    output wire [19:0] cb_op_hf,
    output wire [ 7:0] cb_op_seg,
    output wire        cb_op_s,
    output wire        cb_op_bank
);

  // CURRENT WORD
  reg cb_cur_valid;
  reg cb_cur_ctrl;
  reg [63:0] cb_cur_data;
  reg [3:0] cb_cur_count;
  reg cb_cur_hfs;
  reg [19:0] cb_cur_hf;
  reg cb_cur_bank;

  // PER-FLOW STATE
  reg [10:0] cb_rem[0:1];  // bytes left in the open packet, 0 when none is open
  reg [12:0] cb_hf_rem[0:1];  // bytes left in the hyperframe, segmented flows
  reg [7:0] cb_seg_idx[0:1];

  // OUTPUT PIECE
  reg cb_out_valid;
  reg cb_out_ctrl;
  reg [63:0] cb_out_data;
  reg [3:0] cb_out_count;
  reg cb_out_last;
  reg [19:0] cb_out_hf;
  reg [7:0] cb_out_seg;
  reg cb_out_s;
  reg cb_out_bank;

  reg cb_run;

  wire cb_out_free = !cb_out_valid || cb_op_ready;
  wire cb_k = cb_cur_ctrl;
  wire [1:0] cb_slot = {cb_cur_bank, cb_k};

  wire cb_segm = ft_seg_mode[cb_slot];
  wire [10:0] cb_lim = ft_lim[11*cb_slot+:11];
  wire [10:0] cb_segl = ft_seg[11*cb_slot+:11];
  wire [12:0] cb_vb = ft_vbytes[13*cb_slot+:13];

  wire [10:0] cb_rem_k = cb_rem[cb_k];
  wire [12:0] cb_hfr_k = cb_hf_rem[cb_k];
  wire cb_open = (cb_rem_k != 11'd0);

  // PACKET START
  // A segmented flow closes its open segment early when a new hyperframe
  // begins, so a short hyperframe never leaks into the next one.
  wire cb_flush = cb_cur_hfs && cb_segm && cb_open;
  wire cb_start_hf = cb_cur_hfs && !cb_open;
  wire cb_start_seg = !cb_cur_hfs && !cb_open && cb_segm && (cb_hfr_k != 13'd0);
  wire [12:0] cb_hf_bytes = cb_start_hf ? cb_vb : cb_hfr_k;
  wire [10:0] cb_seg_first = ({2'b00, cb_segl} < cb_hf_bytes) ? cb_segl : cb_hf_bytes[10:0];
  wire [10:0] cb_rem_eff = (cb_start_hf || cb_start_seg) ? (cb_segm ? cb_seg_first : cb_lim) :
      cb_rem_k;
  wire [7:0] cb_seg_eff = cb_start_hf ? 8'd0 : (cb_start_seg ? cb_seg_idx[cb_k] + 8'd1 :
      cb_seg_idx[cb_k]);

  // PIECE
  wire cb_take_ok = (cb_rem_eff != 11'd0) && (cb_open || cb_start_hf || cb_start_seg);
  wire cb_fits = {7'd0, cb_cur_count} <= cb_rem_eff;
  wire [3:0] cb_take = cb_fits ? cb_cur_count : cb_rem_eff[3:0];
  wire cb_split = cb_take_ok && !cb_fits;
  wire [63:0] cb_rest = cb_cur_data >> {cb_take, 3'b000};
  wire cb_step = cb_cur_valid && cb_out_free;
  wire cb_emit = cb_step && (cb_flush || (cb_take_ok && (cb_cur_count != 4'd0)));
  wire cb_done = cb_step && !cb_flush && !cb_split;

  assign pkt_cb_ready = cb_run && !cb_cur_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cb_run <= 1'b0;
      cb_cur_valid <= 1'b0;
      cb_cur_ctrl <= 1'b0;
      cb_cur_data <= 64'd0;
      cb_cur_count <= 4'd0;
      cb_cur_hfs <= 1'b0;
      cb_cur_hf <= 20'd0;
      cb_cur_bank <= 1'b0;
      cb_rem[0] <= 11'd0;
      cb_rem[1] <= 11'd0;
      cb_hf_rem[0] <= 13'd0;
      cb_hf_rem[1] <= 13'd0;
      cb_seg_idx[0] <= 8'd0;
      cb_seg_idx[1] <= 8'd0;
      cb_out_valid <= 1'b0;
      cb_out_ctrl <= 1'b0;
      cb_out_data <= 64'd0;
      cb_out_count <= 4'd0;
      cb_out_last <= 1'b0;
      cb_out_hf <= 20'd0;
      cb_out_seg <= 8'd0;
      cb_out_s <= 1'b0;
      cb_out_bank <= 1'b0;
    end else begin
      cb_run <= 1'b1;

      // Input word
      if (cwd_cb_valid && pkt_cb_ready) begin
        cb_cur_valid <= 1'b1;
        cb_cur_ctrl <= cwd_cb_ctrl;
        cb_cur_data <= cwd_cb_data;
        cb_cur_count <= cwd_cb_count;
        cb_cur_hfs <= cwd_cb_hfs;
        cb_cur_hf <= cwd_cb_hf;
        cb_cur_bank <= cwd_cb_bank;
      end else if (cb_done) begin
        cb_cur_valid <= 1'b0;
      end else if (cb_step && cb_split) begin
        cb_cur_data  <= cb_rest;
        cb_cur_count <= cb_cur_count - cb_take;
        cb_cur_hfs   <= 1'b0;
      end

      // Flow state
      if (cb_step) begin
        if (cb_flush) begin
          cb_rem[cb_k] <= 11'd0;
          cb_hf_rem[cb_k] <= 13'd0;
        end else if (cb_take_ok) begin
          cb_rem[cb_k] <= cb_rem_eff - {7'd0, cb_take};
          cb_hf_rem[cb_k] <= cb_hf_bytes - {9'd0, cb_take};
          cb_seg_idx[cb_k] <= cb_seg_eff;
        end else if (cb_cur_hfs) begin
          cb_hf_rem[cb_k] <= 13'd0;
        end
      end

      // Output piece
      if (cb_emit) begin
        cb_out_valid <= 1'b1;
        cb_out_ctrl <= cb_k;
        cb_out_data <= cb_cur_data;
        cb_out_count <= cb_flush ? 4'd0 : cb_take;
        cb_out_last <= cb_flush || ({7'd0, cb_take} == cb_rem_eff);
        cb_out_hf <= cb_cur_hf;
        cb_out_seg <= cb_seg_eff;
        cb_out_s <= cb_start_hf;
        cb_out_bank <= cb_cur_bank;
      end else if (cb_op_ready) begin
        cb_out_valid <= 1'b0;
      end
    end
  end

  assign cb_op_valid = cb_out_valid;
  assign cb_op_ctrl = cb_out_ctrl;
  assign cb_op_data = cb_out_data;
  assign cb_op_count = cb_out_count;
  assign cb_op_last = cb_out_last;
  assign cb_op_hf = cb_out_hf;
  assign cb_op_seg = cb_out_seg;
  assign cb_op_s = cb_out_s;
  assign cb_op_bank = cb_out_bank;

endmodule
