// Egress timeline control: start label, start delay or start time, run and drain.

module cj_bld_tl (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        tl_en,
    input  wire        tl_timed,
    input  wire [31:0] tl_delay,
    input  wire [63:0] tl_start_tod,
    input  wire [11:0] tl_start_bfn,
    input  wire [ 7:0] tl_start_hfn,
    input  wire [63:0] tod,
    input  wire        trk_hf_start,
    input  wire [19:0] trk_hf_label,
    input  wire        tl_drained,
    output wire        tl_active,
    output wire        tl_load,
    output wire [19:0] tl_hf,
    output wire [ 7:0] tl_hfn,
    output wire [11:0] tl_bfn,
    output wire        tl_window,
    output wire        tl_go,
    output wire        tl_run
);

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_WAIT_HF = 3'd1;
  localparam [2:0] ST_DIV = 3'd2;
  localparam [2:0] ST_MUL = 3'd3;
  localparam [2:0] ST_SETTLE = 3'd4;
  localparam [2:0] ST_ARMED = 3'd5;
  localparam [2:0] ST_RUN = 3'd6;
  localparam [2:0] ST_DRAIN = 3'd7;

  localparam [31:0] LEAD_CYCLES = 32'd450;  // three basic frames
  localparam [31:0] LEAD_NS = 32'd780;
  localparam [31:0] NS_PER_S = 32'd1000000000;
  localparam [3:0] SETTLE_CYCLES = 4'd6;
  localparam [19:0] HFN_MOD_W = 20'd150;

  reg  [ 2:0] tl_state;
  reg  [ 3:0] tl_step;
  reg  [19:0] tl_hf_q;
  reg  [19:0] tl_rem;
  reg  [11:0] tl_quot;
  reg  [31:0] tl_count;
  reg         tl_load_q;
  reg  [ 1:0] tl_run_pipe;

  wire        tl_local_go;
  wire        tl_local_window;
  wire        tl_timed_go;
  wire        tl_timed_window;
  wire        tl_go_now;
  wire        tl_window_now;
  wire [19:0] tl_div_sub;
  wire        tl_div_take;

  // LOCAL START, delay counted from the hyperframe start
  assign tl_local_go     = (tl_count == 32'd0);
  assign tl_local_window = (tl_count <= LEAD_CYCLES);

  // TIMED START, ToD compares in two stages
  // The start fields are registered first to keep the register ports and
  // the bank select out of the compares and the label product. The state
  // machine reads them no earlier than one cycle after the enable.
  reg [63:0] start_tod_q;
  reg [11:0] start_bfn_q;
  reg [ 7:0] start_hfn_q;
  reg        tod_hi_gt;
  reg        tod_hi_eq;
  reg        tod_lo_ge;
  reg        tod_ge_start;
  reg [32:0] lead_ns_diff;
  reg [31:0] lead_s_dec;
  reg [31:0] lead_s;
  reg        lead_s_zero;
  reg [63:0] lead_tod;
  reg        lead_hi_gt;
  reg        lead_hi_eq;
  reg        lead_lo_ge;
  reg        tod_ge_lead;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_tod_q  <= 64'd0;
      start_bfn_q  <= 12'd0;
      start_hfn_q  <= 8'd0;
      tod_hi_gt    <= 1'b0;
      tod_hi_eq    <= 1'b0;
      tod_lo_ge    <= 1'b0;
      tod_ge_start <= 1'b0;
      lead_ns_diff <= 33'd0;
      lead_s_dec   <= 32'd0;
      lead_s       <= 32'd0;
      lead_s_zero  <= 1'b0;
      lead_tod     <= 64'd0;
      lead_hi_gt   <= 1'b0;
      lead_hi_eq   <= 1'b0;
      lead_lo_ge   <= 1'b0;
      tod_ge_lead  <= 1'b0;
    end else begin
      start_tod_q  <= tl_start_tod;
      start_bfn_q  <= tl_start_bfn;
      start_hfn_q  <= tl_start_hfn;
      tod_hi_gt    <= (tod[63:32] > start_tod_q[63:32]);
      tod_hi_eq    <= (tod[63:32] == start_tod_q[63:32]);
      tod_lo_ge    <= (tod[31:0] >= start_tod_q[31:0]);
      tod_ge_start <= tod_hi_gt || (tod_hi_eq && tod_lo_ge);

      // Start time less the prefetch lead, borrowing a second when needed
      lead_ns_diff <= {1'b0, start_tod_q[31:0]} - {1'b0, LEAD_NS};
      lead_s_dec   <= start_tod_q[63:32] - 32'd1;
      lead_s       <= start_tod_q[63:32];
      lead_s_zero  <= (start_tod_q[63:32] == 32'd0);
      if (!lead_ns_diff[32]) begin
        lead_tod <= {lead_s, lead_ns_diff[31:0]};
      end else if (lead_s_zero) begin
        lead_tod <= 64'd0;
      end else begin
        lead_tod <= {lead_s_dec, lead_ns_diff[31:0] + NS_PER_S};
      end
      lead_hi_gt  <= (tod[63:32] > lead_tod[63:32]);
      lead_hi_eq  <= (tod[63:32] == lead_tod[63:32]);
      lead_lo_ge  <= (tod[31:0] >= lead_tod[31:0]);
      tod_ge_lead <= lead_hi_gt || (lead_hi_eq && lead_lo_ge);
    end
  end

  assign tl_timed_go     = tod_ge_start;
  assign tl_timed_window = tod_ge_lead;
  assign tl_go_now       = tl_timed ? tl_timed_go : tl_local_go;
  assign tl_window_now   = tl_timed ? tl_timed_window : tl_local_window;

  // LABEL TO HFN AND BFN, one quotient bit per cycle
  assign tl_div_sub      = HFN_MOD_W << tl_step;
  assign tl_div_take     = (tl_rem >= tl_div_sub);

  // STATE MACHINE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tl_state    <= ST_IDLE;
      tl_step     <= 4'd0;
      tl_hf_q     <= 20'd0;
      tl_rem      <= 20'd0;
      tl_quot     <= 12'd0;
      tl_count    <= 32'd0;
      tl_load_q   <= 1'b0;
      tl_run_pipe <= 2'b00;
    end else begin
      tl_load_q <= 1'b0;
      if (tl_count != 32'd0) begin
        tl_count <= tl_count - 32'd1;
      end
      tl_run_pipe <= {tl_run_pipe[0], (tl_state == ST_RUN)};

      if (!tl_en && (tl_state != ST_IDLE) && (tl_state != ST_DRAIN)) begin
        tl_state <= ST_DRAIN;
      end else begin
        case (tl_state)
          ST_IDLE: begin
            if (tl_en) begin
              tl_state <= tl_timed ? ST_MUL : ST_WAIT_HF;
              tl_step  <= 4'd0;
            end
          end
          ST_WAIT_HF: begin
            if (trk_hf_start) begin
              tl_hf_q  <= trk_hf_label;
              tl_rem   <= trk_hf_label;
              tl_quot  <= 12'd0;
              tl_count <= tl_delay;
              tl_step  <= 4'd11;
              tl_state <= ST_DIV;
            end
          end
          ST_DIV: begin
            if (tl_div_take) begin
              tl_rem <= tl_rem - tl_div_sub;
            end
            tl_quot[tl_step] <= tl_div_take;
            if (tl_step == 4'd0) begin
              tl_state  <= ST_SETTLE;
              tl_step   <= SETTLE_CYCLES;
              tl_load_q <= 1'b1;
            end else begin
              tl_step <= tl_step - 4'd1;
            end
          end
          ST_MUL: begin
            // BFN * 150 = BFN * 128 + BFN * 16 + BFN * 4 + BFN * 2
            tl_step <= tl_step + 4'd1;
            if (tl_step == 4'd0) begin
              tl_rem <= {1'b0, start_bfn_q, 7'd0} + {4'd0, start_bfn_q, 4'd0};
              tl_hf_q <= {6'd0, start_bfn_q, 2'd0} + {7'd0, start_bfn_q, 1'd0} +
                         {12'd0, start_hfn_q};
            end else begin
              tl_hf_q   <= tl_hf_q + tl_rem;
              tl_rem    <= {12'd0, start_hfn_q};
              tl_quot   <= start_bfn_q;
              tl_state  <= ST_SETTLE;
              tl_step   <= SETTLE_CYCLES;
              tl_load_q <= 1'b1;
            end
          end
          ST_SETTLE: begin
            if (tl_step == 4'd0) begin
              tl_state <= ST_ARMED;
            end else begin
              tl_step <= tl_step - 4'd1;
            end
          end
          ST_ARMED: begin
            if (tl_go_now) begin
              tl_state <= ST_RUN;
            end
          end
          ST_RUN: begin
          end
          default: begin
            if (tl_drained) begin
              tl_state <= ST_IDLE;
            end
          end
        endcase
      end
    end
  end

  assign tl_active = (tl_state == ST_SETTLE) || (tl_state == ST_ARMED) || (tl_state == ST_RUN);
  assign tl_load   = tl_load_q;
  assign tl_hf     = tl_hf_q;
  assign tl_hfn    = tl_rem[7:0];
  assign tl_bfn    = tl_quot;
  assign tl_window = ((tl_state == ST_ARMED) && tl_window_now) || (tl_state == ST_RUN);
  assign tl_go     = (tl_state == ST_RUN);
  assign tl_run    = (tl_state == ST_RUN) && tl_run_pipe[1];

endmodule
