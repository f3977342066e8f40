// Slow C&M transmitter: registered decode of the frame at the window head

module cj_hdlc_tx_head #(
    parameter SEG_AW = 5,  // window of 32 sequence numbers
    parameter USED_W = 15  // ring byte count
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire [           10:0] pcm_q,
    input  wire                   rs_idle,
    input  wire                   rs_move,
    input  wire [(1<<SEG_AW)-1:0] rs_map,
    input  wire [(1<<SEG_AW)-1:0] rs_fmap,
    input  wire [(1<<SEG_AW)-1:0] rs_emap,
    input  wire [(1<<SEG_AW)-1:0] rs_dmap,           // discards within 32 of the head
    input  wire [           30:0] rs_f0,
    input  wire [     USED_W-1:0] rs_base,
    input  wire                   rs_dval,
    input  wire [           30:0] rs_dmax,
    input  wire [           30:0] rs_low,
    input  wire                   rs_tail,
    input  wire [           30:0] rs_next,
    input  wire                   rs_hole,
    input  wire [           23:0] rs_timer,
    input  wire [           23:0] reg_reorder_wait,
    input  wire                   end_we,
    input  wire [     SEG_AW-1:0] end_addr,
    input  wire [           10:0] end_bytes,
    input  wire [            2:0] end_lbits,
    input  wire                   end_abort,
    output reg                    dc_dirty,
    output reg                    dc_complete,
    output reg                    dc_broken,
    output reg                    dc_good,
    output reg                    dc_later_end,
    output reg                    dc_later_drop,
    output reg                    dc_empty_drop,
    output reg  [       SEG_AW:0] dc_shift_end,
    output reg  [       SEG_AW:0] dc_shift_drop,
    output reg  [     USED_W-1:0] dc_len,
    output reg  [     USED_W-1:0] dc_adv,            // window space to the frame end
    output reg  [     USED_W-1:0] dc_base_end,       // start past a dropped whole frame
    output reg  [     USED_W-1:0] dc_base_drop,
    output reg  [           10:0] dc_slack,
    output reg  [            2:0] dc_lbits,
    output reg                    dc_at_disc,        // head at or below a discard
    output reg                    dc_over_end,       // a commit passes the discard
    output reg                    dc_over_drop,      // a drop takes the discard
    output reg                    dc_low_far,        // repeats no longer reach rs_low
    output reg                    dc_follow,         // head continues the last loss
    output reg                    rs_expired,        // reorder wait passed
    output reg  [       SEG_AW:0] fl_held            // frames held in the window
);

  localparam SEGS = 1 << SEG_AW;
  localparam IDX_W = SEG_AW + 1;  // index or count 0..SEGS
  localparam [IDX_W-1:0] IDX_SEGS = SEGS;

  // END DETAILS
  // Kept by the low bits of the sequence number, so they never move
  reg [10:0] el_bytes[0:SEGS-1];
  reg [2:0] el_lbits[0:SEGS-1];
  reg el_abort[0:SEGS-1];

  always @(posedge clk) begin
    if (end_we) begin
      el_bytes[end_addr] <= end_bytes;
      el_lbits[end_addr] <= end_lbits;
      el_abort[end_addr] <= end_abort;
    end
  end

  // LOWEST END AND NEXT FIRST SEGMENT
  reg [SEG_AW-1:0] hf_e_idx;
  reg [SEG_AW-1:0] hf_k_idx;
  reg [SEG_AW-1:0] hf_top_idx;
  integer scan;
  always @(*) begin
    hf_e_idx   = {SEG_AW{1'b0}};
    hf_k_idx   = {SEG_AW{1'b0}};
    hf_top_idx = {SEG_AW{1'b0}};
    for (scan = SEGS - 1; scan >= 0; scan = scan - 1) begin
      if (rs_emap[scan]) begin
        hf_e_idx = scan[SEG_AW-1:0];
      end
      if (rs_fmap[scan] && (scan != 0)) begin
        hf_k_idx = scan[SEG_AW-1:0];
      end
    end
    for (scan = 0; scan < SEGS; scan = scan + 1) begin
      if (rs_map[scan]) begin
        hf_top_idx = scan[SEG_AW-1:0];
      end
    end
  end

  // FRAME AT THE HEAD
  wire hf_e_any = (rs_emap != {SEGS{1'b0}});
  wire hf_k_any = (rs_fmap[SEGS-1:1] != {(SEGS - 1) {1'b0}});
  wire [SEGS-1:0] hf_e_mask = {SEGS{1'b1}} >> ({1'b0, {SEG_AW{1'b1}}} - {1'b0, hf_e_idx});
  wire [SEGS-1:0] hf_k_mask = {SEGS{1'b1}} >> ({1'b1, {SEG_AW{1'b0}}} - {1'b0, hf_k_idx});
  wire hf_k_in_run = hf_k_any && (hf_k_idx <= hf_e_idx);
  wire hf_e_below_k = hf_e_any && (hf_e_idx < hf_k_idx);
  wire hf_complete = rs_map[0] && rs_fmap[0] && hf_e_any && ((rs_map & hf_e_mask) == hf_e_mask) && !hf_k_in_run;
  wire hf_broken = rs_map[0] && (!rs_fmap[0] ||
      (hf_k_any && ((rs_map & hf_k_mask) == hf_k_mask) && !hf_e_below_k));

  wire [SEG_AW-1:0] hf_e_abs = rs_f0[SEG_AW-1:0] + hf_e_idx;
  wire [10:0] hf_last_bytes = el_bytes[hf_e_abs];
  // Held places lie inside the ring, so offsets of held segments fit USED_W
  wire [USED_W-1:0] pcm_u = {{(USED_W - 11) {1'b0}}, pcm_q};
  wire [USED_W-1:0] hf_e_off = {{(USED_W - SEG_AW) {1'b0}}, hf_e_idx} * pcm_u;
  wire [USED_W-1:0] hf_len = hf_e_off + {{(USED_W - 11) {1'b0}}, hf_last_bytes};

  // A drop goes past the lowest held end when no first segment comes before
  // it, so the next frame keeps its segments.
  wire hf_to_end = hf_e_any && !hf_k_in_run;
  wire [IDX_W-1:0] hf_shift_end = {1'b0, hf_e_idx} + 1'b1;
  wire [IDX_W-1:0] hf_shift_drop = hf_to_end ? hf_shift_end :
      hf_k_any ? {1'b0, hf_k_idx} : ({1'b0, hf_top_idx} + 1'b1);
  wire hf_empty_drop = !hf_to_end && !hf_k_any;
  wire [SEGS-1:0] hf_keep_end = ~({SEGS{1'b1}} >> ({1'b1, {SEG_AW{1'b0}}} - hf_shift_end));
  wire [SEGS-1:0] hf_keep_drop = ~({SEGS{1'b1}} >> ({1'b1, {SEG_AW{1'b0}}} - hf_shift_drop));

  // Window starts after a move
  // Every place index is multiplied on its own and the choice is made on the
  // sums, so the compare and increment of the drop shift and the second add
  // stay off the multiplier paths. (n + 1) * P_cm is taken as n * P_cm + P_cm.
  wire [USED_W-1:0] hf_k_off = {{(USED_W - SEG_AW) {1'b0}}, hf_k_idx} * pcm_u;
  wire [USED_W-1:0] hf_top_off = {{(USED_W - SEG_AW) {1'b0}}, hf_top_idx} * pcm_u;
  wire [USED_W-1:0] hf_base_pcm = rs_base + pcm_u;
  wire [USED_W-1:0] hf_base_bytes = rs_base + {{(USED_W - 11) {1'b0}}, hf_last_bytes};
  wire [USED_W-1:0] hf_base_end = hf_base_pcm + hf_e_off;
  wire [USED_W-1:0] hf_base_drop = hf_to_end ? hf_base_end : hf_k_any ? (rs_base + hf_k_off) :
      (hf_base_pcm + hf_top_off);

  // DISCARDED NUMBER AGAINST THE HEAD
  // A frame spans at most 32 numbers, so a drop that empties the window
  // holds the discarded number only when it lies within 32 of the head.
  wire [30:0] dm_d = rs_dmax - rs_f0;
  // Only the sign and the high bits are used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [30:0] lw_d = rs_f0 - rs_low;
  /* verilator lint_on UNUSEDSIGNAL */
  wire dm_ahead = rs_dval && !dm_d[30];
  wire dm_near = (dm_d[30:IDX_W] == {(31 - IDX_W) {1'b0}});
  wire [IDX_W-1:0] dm_idx = dm_d[IDX_W-1:0];
  wire [IDX_W-1:0] dm_span = hf_empty_drop ? IDX_SEGS : hf_shift_drop;
  // A frame whose first segment is held ends within 32 numbers of it, so a
  // discard that can belong to it lies within 64 of the head
  wire dm_in_run = (rs_dmap & (hf_empty_drop ? {SEGS{1'b1}} : ~hf_keep_drop)) != {SEGS{1'b0}};
  wire dm_any = (rs_dmap != {SEGS{1'b0}});

  // HEAD DECODE
  // The decode is registered to keep the multiplies and priority encoders
  // out of the head move. It is used only after an idle cycle without a move,
  // when the window it was taken from is still current.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_dirty     <= 1'b1;
      dc_complete  <= 1'b0;
      dc_broken    <= 1'b0;
      dc_at_disc   <= 1'b0;
      dc_over_end  <= 1'b0;
      dc_over_drop <= 1'b0;
      dc_low_far   <= 1'b0;
      dc_follow    <= 1'b0;
      rs_expired   <= 1'b0;
    end else begin
      dc_dirty     <= rs_move || !rs_idle;
      dc_complete  <= hf_complete;
      dc_broken    <= hf_broken;
      dc_at_disc   <= (dm_ahead || dm_any) && (rs_map != {SEGS{1'b0}});
      dc_over_end  <= dm_ahead && dm_near && (dm_idx < hf_shift_end);
      dc_over_drop <= (dm_ahead && dm_near && (dm_idx < dm_span)) || dm_in_run;
      dc_low_far   <= (lw_d[30:10] != 21'd0);
      dc_follow    <= rs_tail && (rs_next == rs_f0) && rs_map[0] && !rs_fmap[0];
      // One cycle late, which keeps the wait compare off the head move
      rs_expired   <= rs_hole && (rs_timer >= reg_reorder_wait);
    end
  end

  always @(posedge clk) begin
    dc_good <= !el_abort[hf_e_abs] && ((hf_e_idx != {SEG_AW{1'b0}}) || (hf_last_bytes != 11'd0));
    dc_later_end <= (rs_map & hf_keep_end) != {SEGS{1'b0}};
    dc_later_drop <= ((rs_map & hf_keep_drop) != {SEGS{1'b0}}) && !hf_empty_drop;
    dc_empty_drop <= hf_empty_drop;
    dc_shift_end <= hf_shift_end;
    dc_shift_drop <= hf_shift_drop;
    dc_len <= hf_len;
    dc_adv <= hf_base_bytes + hf_e_off;
    dc_base_end <= hf_base_end;
    dc_base_drop <= hf_base_drop;
    dc_slack <= pcm_q - hf_last_bytes;
    dc_lbits <= el_lbits[hf_e_abs];
  end

  // HELD FRAME COUNT
  // Place 0 counts once whether it holds a first segment or a run without F,
  // so the count is the number of set bits of the first segment map with
  // place 0 taken from the window map. It is summed as a tree of adders.
  wire [SEGS-1:0] fl_first = {rs_fmap[SEGS-1:1], rs_fmap[0] || rs_map[0]};

  genvar fl_level;
  genvar fl_node;
  generate
    for (fl_level = 0; fl_level < SEG_AW; fl_level = fl_level + 1) begin : g_fl_sum
      localparam NODES = SEGS >> (fl_level + 1);
      localparam SUM_W = fl_level + 2;
      wire [NODES*SUM_W-1:0] part;
      for (fl_node = 0; fl_node < NODES; fl_node = fl_node + 1) begin : g_node
        if (fl_level == 0) begin : g_leaf
          assign part[SUM_W*fl_node+:SUM_W] = {1'b0, fl_first[2*fl_node]} + {1'b0, fl_first[2*fl_node+1]};
        end else begin : g_pair
          assign part[SUM_W*fl_node+:SUM_W] =
              {1'b0, g_fl_sum[fl_level-1].part[(SUM_W-1)*(2*fl_node)+:SUM_W-1]} +
              {1'b0, g_fl_sum[fl_level-1].part[(SUM_W-1)*(2*fl_node+1)+:SUM_W-1]};
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    fl_held <= g_fl_sum[SEG_AW-1].part;
  end

endmodule
