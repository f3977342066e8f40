// Formal wrapper of the playout writer and AxC reader: window, one play per set, no stale play.

module cj_pob_window_fv #(
    parameter int FLOWS = 2,  // AxC flows in use
    parameter int D_MIN = 3,  // window in slots
    parameter int D_MAX = 4,
    parameter int NC    = 16  // slot width in bits
) (
    input logic        clk,
    // staging buffers
    input logic        stg_valid,
    input logic [ 5:0] stg_flow,
    input logic [27:0] stg_pos,
    input logic [63:0] stg_rdata,
    // scatter requests and builder origin
    input logic        axs_rd_valid,
    input logic [ 4:0] axs_rd_flow,
    input logic [27:0] axs_rd_pos,
    input logic        axs_rd_bank,
    input logic        bld_org_valid,
    input logic [27:0] bld_org_pos,
    // read engine
    input logic        rd_job_pop,
    input logic        rd_job_done,
    // ring banks and event queue
    input logic [ 1:0] wr_bank_gnt,
    input logic [63:0] ram_rdata0,
    input logic [63:0] ram_rdata1,
    input logic        wr_ev_ready,
    // validity read data of entries other than the tracked one
    input logic [ 2:0] rd_other_data,
    input logic [ 2:0] wr_other_data,
    // constants of the run, taken in the reset cycle
    input logic [ 4:0] pick_flow,
    input logic [ 9:0] pick_slot,
    input logic [10:0] pick_d,
    input logic [ 8:0] pick_nbf,
    input logic        pick_en,
    input logic [19:0] pick_hf
);

  `include "cj_defs.vh"

  localparam logic [3:0] WR_S_IDLE = 4'd0;  // state encoding of cj_pob_wr

  // RESET
  logic rst_n = 1'b0;

  always @(posedge clk) rst_n <= 1'b1;

  // CONSTANTS
  logic [ 4:0] track_flow;  // tracked validity entry
  logic [ 9:0] track_slot;
  logic [10:0] cfg_d;
  logic [ 8:0] cfg_nbf;
  logic        cfg_en;
  logic [19:0] cmt_hf;

  always @(posedge clk) begin
    if (!rst_n) begin
      track_flow <= pick_flow;
      track_slot <= pick_slot;
      cfg_d      <= pick_d;
      cfg_nbf    <= pick_nbf;
      cfg_en     <= pick_en;
      cmt_hf     <= pick_hf;
    end
  end

  // DUT
  logic         wr_stg_take;
  logic         wr_stg_ren;
  logic [  7:0] wr_stg_raddr;
  logic         wr_stg_release;
  logic         wr_cfg_bank;
  logic [  4:0] wr_cfg_flow;
  logic         cw_snap;
  logic         wr_vrd_ctl;
  logic         wr_vrd_req;
  logic [ 14:0] wr_vrd_addr;
  logic         wr_vrd_gnt;
  logic [  2:0] wr_vrd_data;
  logic         wr_vwr_ctl;
  logic         wr_vwr_req;
  logic [ 11:0] wr_vwr_addr;
  logic [  2:0] wr_vwr_data;
  logic [  3:0] wr_avw_req;
  logic [ 51:0] wr_avw_addr;
  logic [  3:0] wr_avw_free;
  logic [  1:0] wr_bank_req;
  logic [  1:0] wr_bank_we;
  logic [ 23:0] wr_bank_addr;
  logic [127:0] wr_bank_wdata;
  logic         wr_ev_valid;
  logic [  5:0] wr_ev_flow;
  logic [  3:0] wr_ev_code;

  logic         pob_ax_ready;
  logic         rd_cfg_bank;
  logic [  4:0] rd_cfg_flow;
  logic         rd_vrd_en;
  logic [ 14:0] rd_vrd_addr;
  logic [  2:0] ax_vrd_data;
  logic         rd_vwr_en;
  logic [ 14:0] rd_vwr_addr;
  logic [ 27:0] rd_f;
  logic [  9:0] rd_sf;
  logic [  1:0] rd_lf;
  logic         rd_run;
  logic         rd_job_valid;
  logic [ 18:0] rd_job_bit;
  logic [ 11:0] rd_job_nbits;
  logic         rd_job_hit;
  logic         rd_ev_valid;
  logic [  5:0] rd_ev_flow;

  cj_pob_wr u_wr (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_d         (cfg_d),
      .cfg_nbf_b0    (cfg_nbf),
      .cfg_nbf_b1    (cfg_nbf),
      .reg_act_bank  (1'b0),
      .reg_cmt_busy  (1'b0),
      .reg_cmt_hf    (cmt_hf),
      .stg_valid     (stg_valid),
      .stg_flow      (stg_flow),
      .stg_pos       (stg_pos),
      .wr_stg_take   (wr_stg_take),
      .wr_stg_ren    (wr_stg_ren),
      .wr_stg_raddr  (wr_stg_raddr),
      .stg_rdata     (stg_rdata),
      .wr_stg_release(wr_stg_release),
      .wr_cfg_bank   (wr_cfg_bank),
      .wr_cfg_flow   (wr_cfg_flow),
      .cfg_ring      (16'd0),
      .cfg_nc        (12'(NC)),
      .cfg_en        (cfg_en),
      .cfg_same      (1'b1),
      .cw_snap       (cw_snap),
      .cw_drop       (1'b1),
      .cw_code       (CJ_FEV_EARLY),
      .cw_slot0      (8'd0),
      .cw_lap0       (2'd0),
      .cw_nbf        (8'd1),
      .cw_vcount     (8'd0),
      .cw_slots      (8'd1),
      .cw_ring       (16'd0),
      .cw_ring0      (16'd0),
      .cw_pitch      (16'd8),
      .cw_seg        (3'd0),
      .cw_vlen       (16'd8),
      .rd_f          (rd_f),
      .rd_sf         (rd_sf),
      .rd_lf         (rd_lf),
      .rd_run        (rd_run),
      .wr_vrd_ctl    (wr_vrd_ctl),
      .wr_vrd_req    (wr_vrd_req),
      .wr_vrd_addr   (wr_vrd_addr),
      .wr_vrd_gnt    (wr_vrd_gnt),
      .vrd_data      (wr_vrd_data),
      .wr_vwr_ctl    (wr_vwr_ctl),
      .wr_vwr_req    (wr_vwr_req),
      .wr_vwr_addr   (wr_vwr_addr),
      .wr_vwr_data   (wr_vwr_data),
      .wr_vwr_gnt    (1'b0),
      .wr_avw_req    (wr_avw_req),
      .wr_avw_addr   (wr_avw_addr),
      .wr_avw_free   (wr_avw_free),
      .wr_bank_req   (wr_bank_req),
      .wr_bank_we    (wr_bank_we),
      .wr_bank_addr  (wr_bank_addr),
      .wr_bank_wdata (wr_bank_wdata),
      .wr_bank_gnt   (wr_bank_gnt),
      .ram_rdata0    (ram_rdata0),
      .ram_rdata1    (ram_rdata1),
      .wr_ev_valid   (wr_ev_valid),
      .wr_ev_flow    (wr_ev_flow),
      .wr_ev_code    (wr_ev_code),
      .wr_ev_ready   (wr_ev_ready)
  );

  cj_pob_rd u_rd (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_d        (cfg_d),
      .rd_hold      (1'b0),
      .bld_org_valid(bld_org_valid),
      .bld_org_pos  (bld_org_pos),
      .axs_rd_valid (axs_rd_valid),
      .pob_ax_ready (pob_ax_ready),
      .axs_rd_flow  (axs_rd_flow),
      .axs_rd_pos   (axs_rd_pos),
      .axs_rd_bank  (axs_rd_bank),
      .rd_cfg_bank  (rd_cfg_bank),
      .rd_cfg_flow  (rd_cfg_flow),
      .cfg_ring     (16'd0),
      .cfg_nc       (12'(NC)),
      .rd_vrd_en    (rd_vrd_en),
      .rd_vrd_addr  (rd_vrd_addr),
      .vrd_data     (ax_vrd_data),
      .rd_vwr_en    (rd_vwr_en),
      .rd_vwr_addr  (rd_vwr_addr),
      .rd_f         (rd_f),
      .rd_sf        (rd_sf),
      .rd_lf        (rd_lf),
      .rd_run       (rd_run),
      .rd_job_valid (rd_job_valid),
      .rd_job_pop   (rd_job_pop),
      .rd_job_bit   (rd_job_bit),
      .rd_job_nbits (rd_job_nbits),
      .rd_job_hit   (rd_job_hit),
      .rd_job_done  (rd_job_done),
      .rd_ev_valid  (rd_ev_valid),
      .rd_ev_flow   (rd_ev_flow)
  );

  // VALIDITY PORTS
  // The port rules of the validity banks in cj_pob: the reader reads and invalidates first, the
  // writer's read waits on the bank the reader reads, and its set on the bank the reader clears.
  // Only the tracked entry is stored, every other entry reads as a free value.
  wire [14:0] track_addr = {track_flow, track_slot};

  assign wr_vrd_gnt = !(rd_vrd_en && rd_vrd_addr[1:0] == wr_vrd_addr[1:0]);

  genvar b;
  generate
    for (b = 0; b < 4; b++) begin : g_free
      assign wr_avw_free[b] = !(rd_vwr_en && rd_vwr_addr[1:0] == b);
    end
  endgenerate

  wire inv_track = rd_vwr_en && rd_vwr_addr == track_addr;
  wire [1:0] track_bank = track_slot[1:0];
  wire        set_track = wr_avw_req[track_bank] && wr_avw_free[track_bank] &&
                          wr_avw_addr[13*track_bank+:13] == {track_flow, track_slot[9:2]};
  wire rd_read_track = rd_vrd_en && rd_vrd_addr == track_addr;
  wire wr_read_track = wr_vrd_req && wr_vrd_gnt && wr_vrd_addr == track_addr;

  // TRACKED ENTRY AND ITS SHADOW
  logic entry_valid;
  logic [1:0] entry_lap;
  logic [27:0] entry_pos;  // position the set was made for
  logic entry_played;  // hit since the set

  logic rd_copy_track;
  logic [2:0] rd_copy;
  logic [27:0] rd_copy_pos;
  logic rd_copy_played;
  logic wr_copy_track;
  logic [2:0] wr_copy;

  assign ax_vrd_data = rd_copy_track ? rd_copy : rd_other_data;
  assign wr_vrd_data = wr_copy_track ? wr_copy : wr_other_data;

  // A play is a job pushed with its hit bit, one stage after the validity read returns
  logic        ra3_track;
  logic [ 2:0] ra3_copy;
  logic [27:0] ra3_copy_pos;
  logic        ra3_copy_played;

  wire         rd_hit_track = u_rd.ra3_v && u_rd.ra3_hit && ra3_track;

  // PACKET POSITIONS THROUGH THE WRITER
  logic [27:0] snap_f;
  logic [ 7:0] snap_laps;
  logic [27:0] st_pos;
  logic [27:0] st_f;
  logic [ 7:0] st_laps;
  logic [ 8:0] st_nbf;
  logic [ 8:0] cl_nbf;
  logic [27:0] cl_pos;
  logic [27:0] cl_f;
  logic [ 7:0] cl_laps;

  // Unwrapped reader lap count
  logic [ 1:0] lf_prev;
  logic [ 7:0] laps;

  always @(posedge clk) begin
    if (!rst_n) begin
      lf_prev <= 2'd0;
      laps    <= 8'd0;
    end else begin
      lf_prev <= rd_lf;
      laps    <= laps + {6'd0, rd_lf - lf_prev};
    end
  end
  wire [7:0] laps_now = laps + {6'd0, rd_lf - lf_prev};

  always @(posedge clk) begin
    if (cw_snap) begin
      snap_f    <= rd_f;
      snap_laps <= laps_now;
    end
    if (u_wr.pk_take) begin
      st_pos  <= u_wr.wr_pos;
      st_f    <= snap_f;
      st_laps <= snap_laps;
      st_nbf  <= u_wr.wr_nbf;
    end
    if (u_wr.u_run.cl_take) begin
      cl_pos  <= st_pos;
      cl_f    <= st_f;
      cl_laps <= st_laps;
      cl_nbf  <= st_nbf;
    end
  end

  // Position of the tracked slot in the run being closed
  wire [ 9:0] set_k = (wr_vwr_data[1:0] == u_wr.cl_lap0) ? track_slot - u_wr.cl_slot0 :
      track_slot + cfg_d[9:0] - u_wr.cl_slot0;
  wire [28:0] set_sum = {1'b0, cl_pos} + {19'd0, set_k};
  wire [27:0] set_pos = set_sum >= {1'b0, CJ_POS_MOD} ? 28'(set_sum - {1'b0, CJ_POS_MOD}) :
      set_sum[27:0];
  wire [28:0] set_ahead_raw = {1'b0, set_pos} - {1'b0, cl_f};
  wire [27:0] set_ahead = set_ahead_raw[28] ? 28'(set_ahead_raw + {1'b0, CJ_POS_MOD}) :
      set_ahead_raw[27:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      entry_valid  <= 1'b0;
      entry_lap    <= 2'd0;
      entry_pos    <= 28'hFFFFFFF;  // no position, never set
      entry_played <= 1'b0;
    end else begin
      if (rd_hit_track) entry_played <= 1'b1;
      if (inv_track) begin
        entry_valid <= 1'b0;
        entry_lap   <= 2'd0;
      end else if (set_track) begin
        entry_valid  <= wr_vwr_data[2];
        entry_lap    <= wr_vwr_data[1:0];
        entry_pos    <= set_pos;
        entry_played <= 1'b0;
      end
    end

    if (rd_vrd_en) begin
      rd_copy_track  <= rd_read_track;
      rd_copy        <= {entry_valid, entry_lap};
      rd_copy_pos    <= entry_pos;
      rd_copy_played <= entry_played;
    end
    if (wr_vrd_req && wr_vrd_gnt) begin
      wr_copy_track <= wr_read_track;
      wr_copy       <= {entry_valid, entry_lap};
    end

    ra3_track       <= u_rd.ra2_v && rd_copy_track;
    ra3_copy        <= rd_copy;
    ra3_copy_pos    <= rd_copy_pos;
    ra3_copy_played <= rd_copy_played;
  end

  // READER POSITIONS
  logic [27:0] ra1_pos;
  logic [27:0] ra2_pos;
  logic [27:0] ra3_pos;

  always @(posedge clk) begin
    if (u_rd.ra0_fire) ra1_pos <= u_rd.ra0_pos;
    ra2_pos <= ra1_pos;
    ra3_pos <= ra2_pos;
  end


  // ENVIRONMENT
  logic [1:0] stg_out;  // staging buffers taken and not released
  logic [2:0] jobs_out;  // jobs popped and not done
  logic       org_seen;

  always @(posedge clk) begin
    if (!rst_n) begin
      stg_out  <= 2'd0;
      jobs_out <= 3'd0;
      org_seen <= 1'b0;
    end else begin
      stg_out  <= stg_out + {1'b0, wr_stg_take} - {1'b0, wr_stg_release};
      jobs_out <= jobs_out + {2'd0, rd_job_pop && rd_job_valid} - {2'd0, rd_job_done};
      if (bld_org_valid) org_seen <= 1'b1;
    end
  end

  wire wr_busy = u_wr.wr_state != WR_S_IDLE;

  always @(*) begin
    if (rst_n) begin
      assume (cfg_d >= 11'(D_MIN) && cfg_d <= 11'(D_MAX));
      assume (cfg_nbf >= 9'd1 && {2'd0, cfg_nbf} + 11'd2 <= cfg_d);
      assume (track_flow < 5'(FLOWS) && {1'b0, track_slot} < cfg_d);
      // staging: AxC packets only, at most both buffers out
      assume (!stg_valid || (stg_flow < 6'(FLOWS) && stg_out < 2'd2));
`ifdef POB_FREE_READER
      // the script cuts the reader's published position, which may then be anything in range
      assume ({1'b0, rd_sf} < cfg_d && rd_f < CJ_POS_MOD);
`endif
      assume (stg_pos < CJ_POS_MOD);
      // scatter: one origin, then requests at f or f + 1 only
      assume (!bld_org_valid || (!org_seen && !u_rd.ra0_v && bld_org_pos < CJ_POS_MOD));
      assume (axs_rd_flow < 5'(FLOWS) && axs_rd_pos < CJ_POS_MOD);
      assume (!u_rd.ra0_v || u_rd.ra0_same || u_rd.ra0_next);
      // read engine: pops a waiting job, reports each popped job done once
      assume (!rd_job_pop || rd_job_valid);
      assume (!rd_job_done || jobs_out != 3'd0);
      assume ((wr_bank_gnt & ~wr_bank_req) == 2'b00);
      // A packet finishes within two reader laps of its snapshot, the writer rule of
      // the playout chapter. Without it a late set could alias the 2-bit lap.
      assume (!wr_busy || laps_now - snap_laps <= 8'd2);
      assume (!u_wr.u_run.st_acc || laps_now - st_laps <= 8'd2);
      assume (!u_wr.cl_busy || laps_now - cl_laps <= 8'd2);
    end
  end

  // PROPERTIES
  // Each task of the script checks one of them, or all three when none is named
`ifndef POB_ONE
  `define POB_SET
  `define POB_ONCE
  `define POB_FRESH
`endif
  always @(posedge clk) begin
    if (rst_n) begin
`ifdef POB_SET
      // a slot is set only for a position inside the window of the packet's snapshot
      a_set_window :
      assert (!set_track || (set_ahead != 28'd0 && {17'd0, set_ahead} < {28'd0, cfg_d} &&
                                            set_k < {1'b0, cl_nbf} && {1'b0, set_k} < {1'b0, u_wr.cl_vcount}));
`endif
`ifdef POB_ONCE
      // a set is played at most once
      a_play_once : assert (!rd_hit_track || !ra3_copy_played);
`endif
`ifdef POB_FRESH
      // a hit plays a valid entry written for the position requested
      a_play_fresh : assert (!rd_hit_track || (ra3_copy[2] && ra3_copy_pos == ra3_pos));
`endif
`ifdef POB_REACH
      // expected to fail, the failing cycle shows how far the bound reaches
      a_reach_set : assert (!set_track);
      a_reach_play : assert (!rd_hit_track);
`endif
    end
  end

endmodule
