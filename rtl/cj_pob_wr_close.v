// Playout ring writer close stage: slot validity after the words are written

module cj_pob_wr_close (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        cl_take,
    input  wire        st_ctl,
    input  wire [ 5:0] st_flow,
    input  wire [ 2:0] st_seg,
    input  wire [ 9:0] st_slot0,
    input  wire [ 1:0] st_lap0,
    input  wire [ 8:0] st_vcount,
    input  wire [10:0] st_slots,
    input  wire [15:0] st_nc,
    input  wire [15:0] st_vlen,
    input  wire [13:0] run_base,
    input  wire [ 1:0] run_lap,
    input  wire [ 9:0] run_slot,
    input  wire [ 8:0] run_vbase,
    input  wire [ 8:0] run_n,
    input  wire [ 5:0] run_first_bit,
    input  wire [13:0] wq_retired,
    output wire        cl_busy,
    output wire [ 5:0] cl_flow,
    output wire [ 2:0] cl_seg,
    output wire [ 9:0] cl_slot0,
    output wire [ 1:0] cl_lap0,
    output wire [ 8:0] cl_vcount,
    output wire [10:0] cl_slots,
    output wire        wr_vwr_ctl,
    output wire        wr_vwr_req,
    output wire [11:0] wr_vwr_addr,
    output wire [ 2:0] wr_vwr_data,
    input  wire        wr_vwr_gnt,
    output wire [ 3:0] wr_avw_req,
    output wire [51:0] wr_avw_addr,
    input  wire [ 3:0] wr_avw_free
);

  localparam CNT_W = 14;  // queue push and retire counts, as in the stream stage
  localparam VAL_LANES = 4;

  // RUN IN THE CLOSE STAGE
  reg cl_busy_q;
  reg cl_ctl;
  reg [5:0] cl_flow_q;
  reg [2:0] cl_seg_q;
  reg [9:0] cl_slot0_q;
  reg [1:0] cl_lap0_q;
  reg [8:0] cl_vcount_q;
  reg [10:0] cl_slots_q;
  reg [CNT_W-1:0] cl_base;
  reg [CNT_W-1:0] cl_committed;  // words of the run written, negative while older runs retire
  reg cl_init;  // lane ends are filled in the cycle after the take
  reg [1:0] cl_lap;
  reg [8:0] cl_rem;  // slots of the run still to pass
  reg [9:0] cl_vrem;  // slots still to set valid, may go negative
  reg [9:0] cl_vslot;
  reg [18:0] cl_mul[0:3];  // one to four slot pitches
  reg [18:0] cl_rb[0:3];  // end bit of each lane's slot after the run's first word

  // AxC slots are set up to four per cycle, one per validity bank (slot bits [1:0]), and
  // control slots one per cycle.
  // Each lane keeps the bit after the run start where its slot ends, so a step only selects
  // among registered values and four parallel adds, to keep the cursor inside one cycle.
  wire [VAL_LANES-1:0] v_ok;  // slot k of the cursor may be passed this cycle
  wire [VAL_LANES-1:0] v_adv;  // prefix of passable slots
  wire [VAL_LANES-1:0] v_set;  // slot k is written this cycle
  wire [VAL_LANES-1:0] v_skip;
  wire [18:0] cl_ahead[0:VAL_LANES-1];  // lane end four slots on
  reg [2:0] v_count;
  integer vk;

  genvar lane;
  generate
    for (lane = 0; lane < VAL_LANES; lane = lane + 1) begin : g_lane
      wire [1:0] bank = cl_vslot[1:0] + lane;
      wire       free = cl_ctl ? wr_vwr_gnt : wr_avw_free[bank];
      wire       ready = !cl_committed[CNT_W-1] && {1'b0, cl_rb[lane][18:6]} < cl_committed;

      assign cl_ahead[lane] = cl_rb[lane] + cl_mul[VAL_LANES-1];
      assign v_skip[lane] = $signed(cl_vrem) <= lane;
      assign v_ok[lane] = cl_busy_q && !cl_init && cl_rem > lane && ready && (v_skip[lane] || free) &&
                          (lane == 0 || !cl_ctl);
      if (lane == 0) begin : g_first
        assign v_adv[lane] = v_ok[lane];
      end else begin : g_next
        assign v_adv[lane] = v_ok[lane] && v_adv[lane-1];
      end
      assign v_set[lane] = v_adv[lane] && !v_skip[lane];
    end
  endgenerate

  // Lane k moves count lanes on; past lane 3 that is a lane four slots ahead
  wire [18:0] cl_rb_nx[  0:VAL_LANES-1];
  wire [18:0] cl_pick [0:2*VAL_LANES-1];

  generate
    for (lane = 0; lane < VAL_LANES; lane = lane + 1) begin : g_pick
      assign cl_pick[lane] = cl_rb[lane];
      assign cl_pick[lane+VAL_LANES] = cl_ahead[lane];
    end
    for (lane = 0; lane < VAL_LANES; lane = lane + 1) begin : g_step
      assign cl_rb_nx[lane] = v_count == 3'd1 ? cl_pick[lane+1] :
                              v_count == 3'd2 ? cl_pick[lane+2] :
                              v_count == 3'd3 ? cl_pick[lane+3] : cl_pick[lane+4];
    end
  endgenerate

  always @(*) begin
    v_count = 3'd0;
    for (vk = 0; vk < VAL_LANES; vk = vk + 1) begin
      v_count = v_count + {2'd0, v_adv[vk]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cl_busy_q <= 1'b0;
      cl_init   <= 1'b0;
      cl_rem    <= 9'd0;
    end else begin
      cl_init <= cl_take;
      if (cl_take) begin
        cl_busy_q <= 1'b1;
        cl_rem    <= run_n;
      end else begin
        if (cl_busy_q && !cl_init && cl_rem == {6'd0, v_count}) begin
          cl_busy_q <= 1'b0;
        end
        cl_rem <= cl_rem - {6'd0, v_count};
      end
    end
  end

  // The retired count lags a cycle, which only delays a slot
  always @(posedge clk) begin
    cl_committed <= wq_retired - (cl_take ? run_base : cl_base);
  end

  always @(posedge clk) begin
    if (cl_take) begin
      cl_ctl      <= st_ctl;
      cl_flow_q   <= st_flow;
      cl_seg_q    <= st_seg;
      cl_slot0_q  <= st_slot0;
      cl_lap0_q   <= st_lap0;
      cl_vcount_q <= st_vcount;
      cl_slots_q  <= st_slots;
      cl_base     <= run_base;
      cl_lap      <= run_lap;
      cl_vslot    <= run_slot;
      cl_vrem     <= {1'b0, st_vcount} - {1'b0, run_vbase};
      cl_mul[0]   <= {3'd0, st_nc};
      cl_mul[1]   <= {2'd0, st_nc, 1'b0};
      cl_mul[2]   <= {3'd0, st_nc} + {2'd0, st_nc, 1'b0};
      cl_mul[3]   <= {1'd0, st_nc, 2'b0};
      cl_rb[0]    <= {13'd0, run_first_bit} + {3'd0, st_vlen} - 19'd1;
    end else if (cl_init) begin
      cl_rb[1] <= cl_rb[0] + cl_mul[0];
      cl_rb[2] <= cl_rb[0] + cl_mul[1];
      cl_rb[3] <= cl_rb[0] + cl_mul[2];
    end else if (v_count != 3'd0) begin
      cl_vslot <= cl_vslot + {7'd0, v_count};
      cl_vrem  <= cl_vrem - {7'd0, v_count};
      for (vk = 0; vk < VAL_LANES; vk = vk + 1) begin
        cl_rb[vk] <= cl_rb_nx[vk];
      end
    end
  end

  // Control slots are addressed {flow, segment, slot} in the control reader's RAMs
  assign wr_vwr_ctl  = cl_ctl;
  assign wr_vwr_req  = cl_ctl && v_set[0];
  assign wr_vwr_addr = {cl_flow_q[0], cl_seg_q, cl_vslot[7:0]};
  assign wr_vwr_data = {1'b1, cl_lap};

  // AxC slot writes by bank, address {flow, slot} without the bank bits
  generate
    for (lane = 0; lane < VAL_LANES; lane = lane + 1) begin : g_bank_req
      wire [1:0] k = lane[1:0] - cl_vslot[1:0];  // cursor lane that lands in this bank
      // the low slot bits are the bank itself
      /* verilator lint_off UNUSEDSIGNAL */
      wire [9:0] slot = cl_vslot + {8'd0, k};
      /* verilator lint_on UNUSEDSIGNAL */
      wire [7:0] row = slot[9:2];
      assign wr_avw_req[lane] = !cl_ctl && v_set[k];
      assign wr_avw_addr[13*lane+:13] = {cl_flow_q[4:0], row};
    end
  endgenerate

  assign cl_busy = cl_busy_q;
  assign cl_flow = cl_flow_q;
  assign cl_seg = cl_seg_q;
  assign cl_slot0 = cl_slot0_q;
  assign cl_lap0 = cl_lap0_q;
  assign cl_vcount = cl_vcount_q;
  assign cl_slots = cl_slots_q;

endmodule
