// Gather part of the close estimate, which counts the ingress beats to the link's next AxC close after every beat.

module cj_axg_close #(
    parameter AXC_N = 32  // containers per link, a power of two
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire [         4:0] axg_cwb_b0,
    input  wire [         4:0] axg_cwb_b1,
    input  wire [         2:0] axg_bpb_m1_b0,   // beat bytes less one
    input  wire [         2:0] axg_bpb_m1_b1,
    input  wire [         7:0] axg_nbf_m1_b0,
    input  wire [         7:0] axg_nbf_m1_b1,
    input  wire [ 2*AXC_N-1:0] axg_cfg_en,
    input  wire [24*AXC_N-1:0] axg_cfg_nc,
    input  wire [26*AXC_N-1:0] axg_cfg_end,
    input  wire [16*AXC_N-1:0] axg_cfg_phase,
    input  wire                trk_beat,
    input  wire [         8:0] trk_beat_off,
    input  wire                trk_beat_bank,
    input  wire                trk_resync,
    output wire                axg_beat,
    output wire [        15:0] axg_close_beats
);

  localparam N = AXC_N;
  localparam KEY_W = 18;  // {basic frames to the close, close byte}
  localparam BYTES_W = 17;
  localparam RECIP_W = 21;
  localparam RECIP_SHIFT = 20;
  localparam [KEY_W-1:0] KEY_NONE = {KEY_W{1'b1}};
  localparam [15:0] BEATS_NONE = 16'hFFFF;
  localparam [8:0] N_SAT = 9'd256;

  integer       i;

  // BEAT POSITION
  // The grid counts basic frames from the first one after a resynchronization
  // or a bank change, as the cut stage does. The state holds the grid index
  // of the basic frame that the next beat starts in.
  reg           pos_fresh;
  reg           pos_last_bank;
  reg     [7:0] pos_grid;
  reg     [8:0] pos_count;

  wire    [4:0] cwb_in = trk_beat_bank ? axg_cwb_b1 : axg_cwb_b0;
  wire    [3:0] bpb_in = {1'b0, trk_beat_bank ? axg_bpb_m1_b1 : axg_bpb_m1_b0} + 4'd1;
  wire    [7:0] nbf_m1_in = trk_beat_bank ? axg_nbf_m1_b1 : axg_nbf_m1_b0;
  wire    [8:0] bflen_in = {cwb_in, 4'd0};

  wire          restart = pos_fresh || (trk_beat_bank != pos_last_bank);
  wire          restart_now = restart && (trk_beat_off == 9'd0);
  wire    [7:0] cur_grid = restart_now ? 8'd0 : pos_grid;
  wire    [8:0] cur_count = restart_now ? 9'd0 : pos_count;
  wire    [9:0] beat_end = {1'b0, trk_beat_off} + {6'd0, bpb_in};
  wire          beat_wrap = beat_end >= {1'b0, bflen_in};
  wire          restart_wrap = beat_wrap && restart && !restart_now;
  wire    [8:0] next_off = beat_wrap ? beat_end[8:0] - bflen_in : beat_end[8:0];
  wire    [7:0] grid_step = (cur_grid == nbf_m1_in) ? 8'd0 : cur_grid + 8'd1;
  wire    [8:0] count_step = (cur_count == N_SAT) ? N_SAT : cur_count + 9'd1;
  wire    [7:0] next_grid = restart_wrap ? 8'd0 : (beat_wrap ? grid_step : cur_grid);
  wire    [8:0] next_count = restart_wrap ? 9'd0 : (beat_wrap ? count_step : cur_count);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pos_fresh     <= 1'b1;
      pos_last_bank <= 1'b0;
      pos_grid      <= 8'd0;
      pos_count     <= 9'd0;
    end else if (trk_resync) begin
      pos_fresh <= 1'b1;
    end else if (trk_beat) begin
      pos_grid  <= next_grid;
      pos_count <= next_count;
      if (restart_now || restart_wrap) begin
        pos_fresh     <= 1'b0;
        pos_last_bank <= trk_beat_bank;
      end
    end
  end

  // STAGE C1: NEXT BEAT AND CONTAINER CLOSE POINTS
  reg         beat_c1;
  reg [  7:0] grid_c1;
  reg [  8:0] count_c1;
  reg [  8:0] off_c1;
  reg [  8:0] nbf_c1;
  reg [  4:0] cwb_c1;
  reg [  3:0] bpb_c1;
  reg [N-1:0] live_c1;
  reg [  7:0] phase_c1 [0:N-1];
  reg [  7:0] last_c1  [0:N-1];  // grid index of the closing basic frame
  reg [  8:0] byte_c1  [0:N-1];  // closing byte inside the basic frame

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_c1 <= 1'b0;
    end else begin
      beat_c1 <= trk_beat && !trk_resync;
    end
  end

  genvar gi;

  generate
    for (gi = 0; gi < N; gi = gi + 1) begin : g_close_point
      localparam integer E0 = gi;
      localparam integer E1 = N + gi;
      wire [ 7:0] phase = trk_beat_bank ? axg_cfg_phase[8*E1+:8] : axg_cfg_phase[8*E0+:8];
      wire [12:0] end_bit = trk_beat_bank ? axg_cfg_end[13*E1+:13] : axg_cfg_end[13*E0+:13];
      wire [11:0] bits = trk_beat_bank ? axg_cfg_nc[12*E1+:12] : axg_cfg_nc[12*E0+:12];
      wire        en = trk_beat_bank ? axg_cfg_en[E1] : axg_cfg_en[E0];
      // Only the byte of the last bit is used.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [12:0] last_bit = end_bit - 13'd1;
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        live_c1[gi]  <= en && (bits != 12'd0);
        phase_c1[gi] <= phase;
        last_c1[gi]  <= (phase == 8'd0) ? nbf_m1_in : phase - 8'd1;
        byte_c1[gi]  <= {4'd0, cwb_in} + last_bit[11:3];
      end
    end
  endgenerate

  always @(posedge clk) begin
    grid_c1  <= next_grid;
    count_c1 <= next_count;
    off_c1   <= next_off;
    nbf_c1   <= {1'b0, nbf_m1_in} + 9'd1;
    cwb_c1   <= cwb_in;
    bpb_c1   <= bpb_in;
  end

  // STAGE C2: DISTANCE KEY PER CONTAINER
  // A container counts once its first packet has opened. Its next close lies
  // in the grid's closing basic frame, one period on when that frame's close
  // byte is already behind the next beat.
  reg             beat_c2;
  reg [KEY_W-1:0] key_c2  [0:N-1];
  reg [      8:0] off_c2;
  reg [      4:0] cwb_c2;
  reg [      3:0] bpb_c2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_c2 <= 1'b0;
    end else begin
      beat_c2 <= beat_c1 && !trk_resync;
    end
  end

  generate
    for (gi = 0; gi < N; gi = gi + 1) begin : g_key
      wire [8:0] ahead = {1'b0, last_c1[gi]} - {1'b0, grid_c1};
      wire [8:0] wrapped = ahead[8] ? ahead + nbf_c1 : ahead;
      wire       passed = (wrapped == 9'd0) && (byte_c1[gi] < off_c1);
      wire [8:0] frames = passed ? nbf_c1 : wrapped;
      wire       opened = live_c1[gi] && (count_c1 >= {1'b0, phase_c1[gi]});

      always @(posedge clk) begin
        key_c2[gi] <= opened ? {frames, byte_c1[gi]} : KEY_NONE;
      end
    end
  endgenerate

  always @(posedge clk) begin
    off_c2 <= off_c1;
    cwb_c2 <= cwb_c1;
    bpb_c2 <= bpb_c1;
  end

  // STAGES C3 AND C4: NEAREST CLOSE
  reg             beat_c3;
  reg [KEY_W-1:0] min4_c3 [0:N/4-1];
  reg [      8:0] off_c3;
  reg [      4:0] cwb_c3;
  reg [      3:0] bpb_c3;
  reg             beat_c4;
  reg [KEY_W-1:0] key_c4;
  reg [      8:0] off_c4;
  reg [      4:0] cwb_c4;
  reg [      3:0] bpb_c4;

  // Both minima are trees of pairs, two compare levels in C3 and three in
  // C4 at 32 containers.
  function automatic [KEY_W-1:0] key_min;
    input [KEY_W-1:0] key_a;
    input [KEY_W-1:0] key_b;
    begin
      key_min = (key_b < key_a) ? key_b : key_a;
    end
  endfunction

  reg     [KEY_W-1:0] min4    [0:N/4-1];
  reg     [KEY_W-1:0] min_tree[0:N/4-1];
  reg     [KEY_W-1:0] min_all;
  integer             width;

  always @(*) begin
    for (i = 0; i < N / 4; i = i + 1) begin
      min4[i] = key_min(key_min(key_c2[4*i], key_c2[4*i+1]), key_min(key_c2[4*i+2], key_c2[4*i+3]));
      min_tree[i] = min4_c3[i];
    end
    for (width = N / 8; width >= 1; width = width / 2) begin
      for (i = 0; i < width; i = i + 1) begin
        min_tree[i] = key_min(min_tree[2*i], min_tree[2*i+1]);
      end
    end
    min_all = min_tree[0];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_c3 <= 1'b0;
      beat_c4 <= 1'b0;
    end else begin
      beat_c3 <= beat_c2 && !trk_resync;
      beat_c4 <= beat_c3 && !trk_resync;
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < N / 4; i = i + 1) begin
      min4_c3[i] <= min4[i];
    end
    off_c3 <= off_c2;
    cwb_c3 <= cwb_c2;
    bpb_c3 <= bpb_c2;
    key_c4 <= min_all;
    off_c4 <= off_c3;
    cwb_c4 <= cwb_c3;
    bpb_c4 <= bpb_c3;
  end

  // STAGE C5: BYTES TO THE CLOSE
  // Counted from the first byte of the next beat, so the closing beat is
  // beat floor(bytes / beat bytes) after it.
  reg                beat_c5;
  reg                none_c5;
  reg  [BYTES_W-1:0] bytes_c5;
  reg  [RECIP_W-1:0] recip_c5;

  wire [        8:0] key_frames = key_c4[KEY_W-1:9];
  wire [        8:0] key_byte = key_c4[8:0];
  wire [       13:0] frame_words = key_frames * cwb_c4;
  // The top bit stays clear, a period holds at most 256 * 320 bytes.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  BYTES_W:0] close_bytes = {frame_words, 4'd0} + {9'd0, key_byte} - {9'd0, off_c4};
  /* verilator lint_on UNUSEDSIGNAL */

  // Reciprocal of the beat bytes, ceil(2^20 / b), exact for every byte count
  // below 2^18.
  reg  [RECIP_W-1:0] recip;

  always @(*) begin
    case (bpb_c4)
      4'd2:    recip = 21'd524288;
      4'd3:    recip = 21'd349526;
      4'd4:    recip = 21'd262144;
      4'd5:    recip = 21'd209716;
      4'd6:    recip = 21'd174763;
      4'd7:    recip = 21'd149797;
      4'd8:    recip = 21'd131072;
      default: recip = 21'd1048576;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_c5 <= 1'b0;
      none_c5 <= 1'b1;
    end else begin
      beat_c5 <= beat_c4 && !trk_resync;
      none_c5 <= (key_c4 == KEY_NONE);
    end
  end

  always @(posedge clk) begin
    bytes_c5 <= close_bytes[BYTES_W-1:0];
    recip_c5 <= recip;
  end

  // STAGES C6 AND C7: BEATS TO THE CLOSE
  reg beat_c6;
  reg none_c6;
  reg [BYTES_W+10:0] part_lo_c6;  // bytes times the low 11 bits of the reciprocal
  reg [BYTES_W+9:0] part_hi_c6;  // bytes times the high 10 bits
  reg beat_c7;
  reg [15:0] beats_c7;

  /* verilator lint_off UNUSEDSIGNAL */
  wire [BYTES_W+RECIP_W-1:0] quot_full = {10'd0, part_lo_c6} + {part_hi_c6, 11'd0};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [BYTES_W+RECIP_W-RECIP_SHIFT-1:0] quot = quot_full[BYTES_W+RECIP_W-1:RECIP_SHIFT];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_c6  <= 1'b0;
      none_c6  <= 1'b1;
      beat_c7  <= 1'b0;
      beats_c7 <= BEATS_NONE;
    end else begin
      beat_c6 <= beat_c5 && !trk_resync;
      none_c6 <= none_c5;
      beat_c7 <= beat_c6 && !trk_resync;
      if (trk_resync) begin
        beats_c7 <= BEATS_NONE;
      end else if (beat_c6) begin
        beats_c7 <= (none_c6 || quot >= {2'd0, BEATS_NONE - 16'd1}) ? BEATS_NONE :
            quot[15:0] + 16'd1;
      end
    end
  end

  always @(posedge clk) begin
    part_lo_c6 <= {11'd0, bytes_c5} * {17'd0, recip_c5[10:0]};
    part_hi_c6 <= {10'd0, bytes_c5} * {17'd0, recip_c5[20:11]};
  end

  assign axg_beat = beat_c7;
  assign axg_close_beats = beats_c7;

endmodule
