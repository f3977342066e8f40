// RoE packetizer of one link: packet framing, TX packet buffer and its pages

module cj_pkt #(
    parameter LINK  = 0,
    parameter PAGES = 256  // TX buffer pages, a power of two up to 256
) (
    input  wire          clk,
    input  wire          rst_n,
    input  wire [1023:0] reg_lcfg_b0,
    input  wire [1023:0] reg_lcfg_b1,
    input  wire          reg_tbl_we,
    input  wire          reg_tbl_re,
    input  wire [   1:0] reg_tbl_link,
    input  wire [  11:0] reg_tbl_addr,
    input  wire [  31:0] reg_tbl_wdata,
    input  wire          reg_tbl_bank,
    output wire [  31:0] pkt_tbl_rdata,
    input  wire          axg_valid,
    output wire          pkt_axg_ready,
    input  wire [   4:0] axg_flow,
    input  wire [  63:0] axg_data,
    input  wire [   3:0] axg_count,
    input  wire          axg_last,
    input  wire          axg_drop,
    input  wire [  27:0] axg_pos,
    input  wire          axg_bank,
    input  wire          cwd_cb_valid,
    output wire          pkt_cb_ready,
    input  wire          cwd_cb_ctrl,
    input  wire [  63:0] cwd_cb_data,
    input  wire [   3:0] cwd_cb_count,
    input  wire          cwd_cb_hfs,
    input  wire [  19:0] cwd_cb_hf,
    input  wire          cwd_cb_bank,
    input  wire          hdi_valid,
    output wire          pkt_hdi_ready,
    input  wire [  63:0] hdi_data,
    input  wire [   3:0] hdi_count,
    input  wire          hdi_last,
    input  wire          hdi_drop,
    input  wire          hdi_end,
    input  wire          hdi_abort,
    input  wire [   2:0] hdi_last_bits,
    input  wire          hdi_fseg,
    input  wire          hdi_bank,
    input  wire          fci_pk_valid,
    output wire          pkt_fci_ready,
    input  wire [  63:0] fci_pk_data,
    input  wire [   3:0] fci_pk_count,
    input  wire          fci_pk_last,
    input  wire          fci_pk_drop,
    input  wire          trk_bank,
    input  wire          sch_shed,
    output wire          pkt_desc_valid,
    input  wire          sch_desc_ready,
    output wire [   5:0] pkt_desc_flow,
    output wire [   7:0] pkt_desc_page,
    output wire [  10:0] pkt_desc_len,
    output wire          pkt_desc_fcs,
    input  wire [   1:0] sch_rd_req,
    input  wire [  23:0] sch_rd_addr,
    output wire [   1:0] pkt_rd_gnt,
    output wire [   1:0] pkt_rd_valid,
    output wire [ 127:0] pkt_rd_data,
    output wire [   7:0] pkt_rd_next,
    input  wire [   1:0] sch_free_valid,
    input  wire [  15:0] sch_free_page,
    output wire [   1:0] pkt_free_ready,
    output wire          pkt_fev_valid,
    output wire [   5:0] pkt_fev_flow,
    output wire [   3:0] pkt_fev_code,
    input  wire          reg_pkt_fev_ready,
    output wire [   2:0] pkt_ev
);

  // Shared constant files, most of their names serve other units
  /* verilator lint_off UNUSEDPARAM */
  `include "cj_defs.vh"
  `include "cj_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam FEV_D = 8;

  // FLOW TABLE
  wire [71:0] ft_en;
  wire [71:0] ft_ts;
  wire [431:0] ft_id;
  wire [647:0] ft_cap;
  wire [2231:0] ft_seq;
  wire [43:0] ft_lim;
  wire [3:0] ft_seg_mode;
  wire [43:0] ft_seg;
  wire [51:0] ft_vbytes;
  wire ft_word0_we;
  wire [6:0] ft_word0_slot;
  wire ft_word0_en;
  wire [8:0] ft_word0_cap;

  cj_pkt_ftab #(
      .LINK(LINK)
  ) u_ftab (
      .clk          (clk),
      .rst_n        (rst_n),
      .reg_tbl_we   (reg_tbl_we),
      .reg_tbl_re   (reg_tbl_re),
      .reg_tbl_link (reg_tbl_link),
      .reg_tbl_addr (reg_tbl_addr),
      .reg_tbl_wdata(reg_tbl_wdata),
      .reg_tbl_bank (reg_tbl_bank),
      .pkt_tbl_rdata(pkt_tbl_rdata),
      .ft_en        (ft_en),
      .ft_ts        (ft_ts),
      .ft_id        (ft_id),
      .ft_cap       (ft_cap),
      .ft_seq       (ft_seq),
      .ft_lim       (ft_lim),
      .ft_seg_mode  (ft_seg_mode),
      .ft_seg       (ft_seg),
      .ft_vbytes    (ft_vbytes),
      .ft_word0_we  (ft_word0_we),
      .ft_word0_slot(ft_word0_slot),
      .ft_word0_en  (ft_word0_en),
      .ft_word0_cap (ft_word0_cap)
  );

  // CONTROL BYTES
  wire cb_op_valid;
  wire cb_op_ready;
  wire cb_op_ctrl;
  wire [63:0] cb_op_data;
  wire [3:0] cb_op_count;
  wire cb_op_last;
  wire [19:0] cb_op_hf;
  wire [7:0] cb_op_seg;
  wire cb_op_s;
  wire cb_op_bank;

  cj_pkt_cb u_cb (
      .clk         (clk),
      .rst_n       (rst_n),
      .cwd_cb_valid(cwd_cb_valid),
      .pkt_cb_ready(pkt_cb_ready),
      .cwd_cb_ctrl (cwd_cb_ctrl),
      .cwd_cb_data (cwd_cb_data),
      .cwd_cb_count(cwd_cb_count),
      .cwd_cb_hfs  (cwd_cb_hfs),
      .cwd_cb_hf   (cwd_cb_hf),
      .cwd_cb_bank (cwd_cb_bank),
      .ft_lim      (ft_lim),
      .ft_seg_mode (ft_seg_mode),
      .ft_seg      (ft_seg),
      .ft_vbytes   (ft_vbytes),
      .cb_op_valid (cb_op_valid),
      .cb_op_ready (cb_op_ready),
      .cb_op_ctrl  (cb_op_ctrl),
      .cb_op_data  (cb_op_data),
      .cb_op_count (cb_op_count),
      .cb_op_last  (cb_op_last),
      .cb_op_hf    (cb_op_hf),
      .cb_op_seg   (cb_op_seg),
      .cb_op_s     (cb_op_s),
      .cb_op_bank  (cb_op_bank)
  );

  // INPUT MERGE
  wire op_next_load;
  wire [5:0] op_next_flow;
  wire op_valid;
  wire op_take;
  wire [5:0] op_flow;
  wire [63:0] op_data;
  wire [3:0] op_count;
  wire op_last;
  wire op_discard;
  wire op_bank;
  wire [27:0] op_pos;
  wire [7:0] op_hfn;
  wire [7:0] op_xs;
  wire op_s;
  wire op_e;
  wire op_abort;
  wire [2:0] op_lbits;

  cj_pkt_in u_in (
      .clk          (clk),
      .rst_n        (rst_n),
      .reg_lcfg_b0  (reg_lcfg_b0),
      .reg_lcfg_b1  (reg_lcfg_b1),
      .axg_valid    (axg_valid),
      .pkt_axg_ready(pkt_axg_ready),
      .axg_flow     (axg_flow),
      .axg_data     (axg_data),
      .axg_count    (axg_count),
      .axg_last     (axg_last),
      .axg_drop     (axg_drop),
      .axg_pos      (axg_pos),
      .axg_bank     (axg_bank),
      .cb_op_valid  (cb_op_valid),
      .cb_op_ready  (cb_op_ready),
      .cb_op_ctrl   (cb_op_ctrl),
      .cb_op_data   (cb_op_data),
      .cb_op_count  (cb_op_count),
      .cb_op_last   (cb_op_last),
      .cb_op_hf     (cb_op_hf),
      .cb_op_seg    (cb_op_seg),
      .cb_op_s      (cb_op_s),
      .cb_op_bank   (cb_op_bank),
      .hdi_valid    (hdi_valid),
      .pkt_hdi_ready(pkt_hdi_ready),
      .hdi_data     (hdi_data),
      .hdi_count    (hdi_count),
      .hdi_last     (hdi_last),
      .hdi_drop     (hdi_drop),
      .hdi_end      (hdi_end),
      .hdi_abort    (hdi_abort),
      .hdi_last_bits(hdi_last_bits),
      .hdi_fseg     (hdi_fseg),
      .hdi_bank     (hdi_bank),
      .fci_pk_valid (fci_pk_valid),
      .pkt_fci_ready(pkt_fci_ready),
      .fci_pk_data  (fci_pk_data),
      .fci_pk_count (fci_pk_count),
      .fci_pk_last  (fci_pk_last),
      .fci_pk_drop  (fci_pk_drop),
      .trk_bank     (trk_bank),
      .op_next_load (op_next_load),
      .op_next_flow (op_next_flow),
      .op_valid     (op_valid),
      .op_take      (op_take),
      .op_flow      (op_flow),
      .op_data      (op_data),
      .op_count     (op_count),
      .op_last      (op_last),
      .op_discard   (op_discard),
      .op_bank      (op_bank),
      .op_pos       (op_pos),
      .op_hfn       (op_hfn),
      .op_xs        (op_xs),
      .op_s         (op_s),
      .op_e         (op_e),
      .op_abort     (op_abort),
      .op_lbits     (op_lbits)
  );

  // WRITER
  wire pg_avail;
  wire [7:0] pg_page;
  wire pg_none;
  wire [323:0] pg_held;
  wire pg_freed;
  wire [5:0] pg_freed_flow;
  wire pg_alloc;
  wire [5:0] pg_alloc_flow;
  wire wr_lk_we;
  wire [7:0] wr_lk_page;
  wire [7:0] wr_lk_next;
  wire wf_push_w;
  wire [11:0] wf_addr_w;
  wire [127:0] wf_data_w;
  wire wf_full;
  wire cs_busy;
  wire cs_load;
  wire [5:0] cs_flow;
  wire [2:0] cs_status;
  wire cs_pages;
  wire [7:0] cs_first;
  wire [7:0] cs_cur;
  wire [10:0] cs_len;
  wire [127:0] cs_part;
  wire [63:0] cs_w1;
  wire cs_bank;
  wire [27:0] cs_pos;
  wire [7:0] cs_hfn;
  wire [7:0] cs_xs;
  wire cs_s;
  wire cs_e;
  wire cs_abort;
  wire [2:0] cs_lbits;
  wire [30:0] cs_seq;

  cj_pkt_wr u_wr (
      .clk          (clk),
      .rst_n        (rst_n),
      .ft_en        (ft_en),
      .ft_cap       (ft_cap),
      .ft_seq       (ft_seq),
      .ft_word0_we  (ft_word0_we),
      .ft_word0_slot(ft_word0_slot),
      .ft_word0_en  (ft_word0_en),
      .ft_word0_cap (ft_word0_cap),
      .trk_bank     (trk_bank),
      .sch_shed     (sch_shed),
      .op_next_load (op_next_load),
      .op_next_flow (op_next_flow),
      .op_valid     (op_valid),
      .op_take      (op_take),
      .op_flow      (op_flow),
      .op_data      (op_data),
      .op_count     (op_count),
      .op_last      (op_last),
      .op_discard   (op_discard),
      .op_bank      (op_bank),
      .op_pos       (op_pos),
      .op_hfn       (op_hfn),
      .op_xs        (op_xs),
      .op_s         (op_s),
      .op_e         (op_e),
      .op_abort     (op_abort),
      .op_lbits     (op_lbits),
      .pg_avail     (pg_avail),
      .pg_page      (pg_page),
      .pg_none      (pg_none),
      .pg_held      (pg_held),
      .pg_freed     (pg_freed),
      .pg_freed_flow(pg_freed_flow),
      .pg_alloc     (pg_alloc),
      .pg_alloc_flow(pg_alloc_flow),
      .wr_lk_we     (wr_lk_we),
      .wr_lk_page   (wr_lk_page),
      .wr_lk_next   (wr_lk_next),
      .wf_push_w    (wf_push_w),
      .wf_addr_w    (wf_addr_w),
      .wf_data_w    (wf_data_w),
      .wf_full      (wf_full),
      .cs_busy      (cs_busy),
      .cs_load      (cs_load),
      .cs_flow      (cs_flow),
      .cs_status    (cs_status),
      .cs_pages     (cs_pages),
      .cs_first     (cs_first),
      .cs_cur       (cs_cur),
      .cs_len       (cs_len),
      .cs_part      (cs_part),
      .cs_w1        (cs_w1),
      .cs_bank      (cs_bank),
      .cs_pos       (cs_pos),
      .cs_hfn       (cs_hfn),
      .cs_xs        (cs_xs),
      .cs_s         (cs_s),
      .cs_e         (cs_e),
      .cs_abort     (cs_abort),
      .cs_lbits     (cs_lbits),
      .cs_seq       (cs_seq)
  );

  // CLOSE
  wire cl_lk_we;
  wire [7:0] cl_lk_page;
  wire wf_push_c;
  wire wf_mark_c;
  wire [11:0] wf_addr_c;
  wire [127:0] wf_data_c;
  wire dr_valid;
  wire [7:0] dr_page;
  wire dr_ready;
  wire ev_room;
  wire cl_fev_valid;
  wire [5:0] cl_fev_flow;
  wire [2:0] cl_ev;

  cj_pkt_cls u_cls (
      .clk         (clk),
      .rst_n       (rst_n),
      .reg_lcfg_b0 (reg_lcfg_b0),
      .reg_lcfg_b1 (reg_lcfg_b1),
      .ft_ts       (ft_ts),
      .ft_id       (ft_id),
      .cs_load     (cs_load),
      .cs_flow     (cs_flow),
      .cs_status   (cs_status),
      .cs_pages    (cs_pages),
      .cs_first    (cs_first),
      .cs_cur      (cs_cur),
      .cs_len      (cs_len),
      .cs_part     (cs_part),
      .cs_w1       (cs_w1),
      .cs_bank     (cs_bank),
      .cs_pos      (cs_pos),
      .cs_hfn      (cs_hfn),
      .cs_xs       (cs_xs),
      .cs_s        (cs_s),
      .cs_e        (cs_e),
      .cs_abort    (cs_abort),
      .cs_lbits    (cs_lbits),
      .cs_seq      (cs_seq),
      .cs_busy     (cs_busy),
      .cl_lk_we    (cl_lk_we),
      .cl_lk_page  (cl_lk_page),
      .wf_push_c   (wf_push_c),
      .wf_mark_c   (wf_mark_c),
      .wf_addr_c   (wf_addr_c),
      .wf_data_c   (wf_data_c),
      .wf_full     (wf_full),
      .dr_valid    (dr_valid),
      .dr_page     (dr_page),
      .dr_ready    (dr_ready),
      .ev_room     (ev_room),
      .cl_fev_valid(cl_fev_valid),
      .cl_fev_flow (cl_fev_flow),
      .cl_ev       (cl_ev)
  );

  assign pkt_ev = cl_ev;

  // PAGES
  // The writer links a page when it takes the next one and the close writes the
  // chain end, never both in one cycle because the writer waits for the close.
  wire lk_we = wr_lk_we || cl_lk_we;
  wire [7:0] lk_page = wr_lk_we ? wr_lk_page : cl_lk_page;
  wire [7:0] lk_next = wr_lk_we ? wr_lk_next : 8'd0;
  wire lk_end = !wr_lk_we;
  wire [5:0] lk_owner = wr_lk_we ? pg_alloc_flow : cs_flow;
  wire nx_ren;
  wire [7:0] nx_raddr;
  wire [7:0] nx_rdata;

  cj_pkt_page #(
      .PAGES(PAGES)
  ) u_page (
      .clk           (clk),
      .rst_n         (rst_n),
      .pg_alloc      (pg_alloc),
      .pg_alloc_flow (pg_alloc_flow),
      .pg_avail      (pg_avail),
      .pg_page       (pg_page),
      .pg_none       (pg_none),
      .pg_held       (pg_held),
      .pg_freed      (pg_freed),
      .pg_freed_flow (pg_freed_flow),
      .lk_we         (lk_we),
      .lk_page       (lk_page),
      .lk_next       (lk_next),
      .lk_end        (lk_end),
      .lk_owner      (lk_owner),
      .nx_ren        (nx_ren),
      .nx_raddr      (nx_raddr),
      .nx_rdata      (nx_rdata),
      .sch_free_valid(sch_free_valid),
      .sch_free_page (sch_free_page),
      .pkt_free_ready(pkt_free_ready),
      .dr_valid      (dr_valid),
      .dr_page       (dr_page),
      .dr_ready      (dr_ready)
  );

  // BUFFER
  wire wf_push = wf_push_w || wf_push_c;
  wire wf_mark = wf_push_c && wf_mark_c;
  wire [11:0] wf_addr = wf_push_c ? wf_addr_c : wf_addr_w;
  wire [127:0] wf_data = wf_push_c ? wf_data_c : wf_data_w;
  wire mk_allow;
  wire [2:0] dq_level;
  wire dq_sent;

  cj_pkt_buf #(
      .PAGES(PAGES)
  ) u_buf (
      .clk           (clk),
      .rst_n         (rst_n),
      .wf_push       (wf_push),
      .wf_mark       (wf_mark),
      .wf_addr       (wf_addr),
      .wf_data       (wf_data),
      .wf_full       (wf_full),
      .sch_rd_req    (sch_rd_req),
      .sch_rd_addr   (sch_rd_addr),
      .pkt_rd_gnt    (pkt_rd_gnt),
      .pkt_rd_valid  (pkt_rd_valid),
      .pkt_rd_data   (pkt_rd_data),
      .pkt_rd_next   (pkt_rd_next),
      .nx_ren        (nx_ren),
      .nx_raddr      (nx_raddr),
      .nx_rdata      (nx_rdata),
      .mk_allow      (mk_allow),
      .dq_level      (dq_level),
      .pkt_desc_valid(pkt_desc_valid),
      .sch_desc_ready(sch_desc_ready),
      .pkt_desc_flow (pkt_desc_flow),
      .pkt_desc_page (pkt_desc_page),
      .pkt_desc_len  (pkt_desc_len),
      .pkt_desc_fcs  (pkt_desc_fcs),
      .dq_sent       (dq_sent)
  );

  // FLOW EVENTS
  // Every queued descriptor and every drop in flight keeps a slot reserved,
  // so the event queue never overflows while the register unit is slow.
  reg [9:0] fq_mem[0:FEV_D-1];
  reg [2:0] fq_wp;
  reg [2:0] fq_rp;
  reg [3:0] fq_cnt;
  wire [4:0] fq_resv = {1'b0, fq_cnt} + {2'd0, dq_level} + {4'd0, cl_fev_valid};
  wire fq_pop = pkt_fev_valid && reg_pkt_fev_ready;
  wire [2:0] fq_wp_b = fq_wp + {2'd0, dq_sent};

  assign mk_allow = (fq_resv <= FEV_D - 2);
  assign ev_room  = (fq_resv <= FEV_D - 2);

  always @(posedge clk) begin
    if (dq_sent) begin
      fq_mem[fq_wp] <= {CJ_FEV_TX_PKTS, pkt_desc_flow};
    end
    if (cl_fev_valid) begin
      fq_mem[fq_wp_b] <= {CJ_FEV_TX_DROP, cl_fev_flow};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fq_wp  <= 3'd0;
      fq_rp  <= 3'd0;
      fq_cnt <= 4'd0;
    end else begin
      fq_wp  <= fq_wp_b + {2'd0, cl_fev_valid};
      fq_rp  <= fq_rp + {2'd0, fq_pop};
      fq_cnt <= fq_cnt + {3'd0, dq_sent} + {3'd0, cl_fev_valid} - {3'd0, fq_pop};
    end
  end

  assign pkt_fev_valid = (fq_cnt != 4'd0);
  assign pkt_fev_flow  = fq_mem[fq_rp][5:0];
  assign pkt_fev_code  = fq_mem[fq_rp][9:6];

endmodule
