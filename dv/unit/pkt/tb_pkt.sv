// Unit testbench of the RoE packetizer and its TX packet buffer

`timescale 1ns / 1ps

module tb_pkt;

  localparam int LINK = 2;
  localparam int SEED = 20261220;
  localparam int NFLOWS = 36;
  localparam logic [47:0] PMAC[2] = '{48'h02_11_22_33_44_55, 48'h06_01_02_03_04_05};
  localparam logic [47:0] LMAC[2] = '{48'h02_AA_BB_CC_DD_EE, 48'h06_A0_B0_C0_D0_E0};
  localparam logic [15:0] ETYPE[2] = '{16'hFC3D, 16'h88B5};
  localparam logic [5:0] AXC_PT[2] = '{6'h05, 6'h2C};
  localparam int NBF[2] = '{4, 9};
  localparam int VSD_V = 40;
  localparam int VSD_K = 2;
  localparam int CTL_V = 1600;
  localparam int CTL_SEG = 600;
  localparam logic [11:0] FLOW_WORD0 = 12'h400;

  // DUT PORTS
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [1023:0] lcfg;
  logic [1023:0] lcfg_b1;
  logic tbl_bank = 1'b0;
  logic axg_bank = 1'b0;
  logic tbl_we = 1'b0;
  logic tbl_re = 1'b0;
  logic [1:0] tbl_link = 2'd0;
  logic [11:0] tbl_addr = 12'd0;
  logic [31:0] tbl_wdata = 32'd0;
  logic [31:0] tbl_rdata;
  logic axg_valid = 1'b0;
  logic axg_ready;
  logic [4:0] axg_flow = 5'd0;
  logic [63:0] axg_data = 64'd0;
  logic [3:0] axg_count = 4'd0;
  logic axg_last = 1'b0;
  logic axg_drop = 1'b0;
  logic [27:0] axg_pos = 28'd0;
  logic cb_valid = 1'b0;
  logic cb_ready;
  logic cb_ctrl = 1'b0;
  logic [63:0] cb_data = 64'd0;
  logic [3:0] cb_count = 4'd0;
  logic cb_hfs = 1'b0;
  logic [19:0] cb_hf = 20'd0;
  logic hdi_valid = 1'b0;
  logic hdi_ready;
  logic [63:0] hdi_data = 64'd0;
  logic [3:0] hdi_count = 4'd0;
  logic hdi_last = 1'b0;
  logic hdi_drop = 1'b0;
  logic hdi_end = 1'b0;
  logic hdi_abort = 1'b0;
  logic [2:0] hdi_lbits = 3'd0;
  logic fci_valid = 1'b0;
  logic fci_ready;
  logic [63:0] fci_data = 64'd0;
  logic [3:0] fci_count = 4'd0;
  logic fci_last = 1'b0;
  logic fci_drop = 1'b0;
  logic shed = 1'b0;
  logic desc_valid;
  logic desc_ready = 1'b0;
  logic [5:0] desc_flow;
  logic [7:0] desc_page;
  logic [10:0] desc_len;
  logic desc_fcs;
  logic [1:0] rd_req = 2'd0;
  logic [23:0] rd_addr = 24'd0;
  logic [1:0] rd_gnt;
  logic [1:0] rd_valid;
  logic [127:0] rd_data;
  logic [7:0] rd_next;
  logic [1:0] free_valid = 2'd0;
  logic [15:0] free_page = 16'd0;
  logic [1:0] free_ready;
  logic fev_valid;
  logic [5:0] fev_flow;
  logic [3:0] fev_code;
  logic fev_ready = 1'b0;
  logic [2:0] pkt_ev;

  always #1 clk = !clk;

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  cj_pkt #(
      .LINK(LINK)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .reg_lcfg_b0      (lcfg),
      .reg_lcfg_b1      (lcfg_b1),
      .reg_tbl_we       (tbl_we),
      .reg_tbl_re       (tbl_re),
      .reg_tbl_link     (tbl_link),
      .reg_tbl_addr     (tbl_addr),
      .reg_tbl_wdata    (tbl_wdata),
      .reg_tbl_bank     (tbl_bank),
      .pkt_tbl_rdata    (tbl_rdata),
      .axg_valid        (axg_valid),
      .pkt_axg_ready    (axg_ready),
      .axg_flow         (axg_flow),
      .axg_data         (axg_data),
      .axg_count        (axg_count),
      .axg_last         (axg_last),
      .axg_drop         (axg_drop),
      .axg_pos          (axg_pos),
      .axg_bank         (axg_bank),
      .cwd_cb_valid     (cb_valid),
      .pkt_cb_ready     (cb_ready),
      .cwd_cb_ctrl      (cb_ctrl),
      .cwd_cb_data      (cb_data),
      .cwd_cb_count     (cb_count),
      .cwd_cb_hfs       (cb_hfs),
      .cwd_cb_hf        (cb_hf),
      .cwd_cb_bank      (1'b0),
      .hdi_valid        (hdi_valid),
      .pkt_hdi_ready    (hdi_ready),
      .hdi_data         (hdi_data),
      .hdi_count        (hdi_count),
      .hdi_last         (hdi_last),
      .hdi_drop         (hdi_drop),
      .hdi_end          (hdi_end),
      .hdi_abort        (hdi_abort),
      .hdi_last_bits    (hdi_lbits),
      .hdi_bank         (1'b0),
      .fci_pk_valid     (fci_valid),
      .pkt_fci_ready    (fci_ready),
      .fci_pk_data      (fci_data),
      .fci_pk_count     (fci_count),
      .fci_pk_last      (fci_last),
      .fci_pk_drop      (fci_drop),
      .trk_bank         (1'b0),
      .sch_shed         (shed),
      .pkt_desc_valid   (desc_valid),
      .sch_desc_ready   (desc_ready),
      .pkt_desc_flow    (desc_flow),
      .pkt_desc_page    (desc_page),
      .pkt_desc_len     (desc_len),
      .pkt_desc_fcs     (desc_fcs),
      .sch_rd_req       (rd_req),
      .sch_rd_addr      (rd_addr),
      .pkt_rd_gnt       (rd_gnt),
      .pkt_rd_valid     (rd_valid),
      .pkt_rd_data      (rd_data),
      .pkt_rd_next      (rd_next),
      .sch_free_valid   (free_valid),
      .sch_free_page    (free_page),
      .pkt_free_ready   (free_ready),
      .pkt_fev_valid    (fev_valid),
      .pkt_fev_flow     (fev_flow),
      .pkt_fev_code     (fev_code),
      .reg_pkt_fev_ready(fev_ready),
      .pkt_ev           (pkt_ev)
  );

  // REFERENCE MODEL STATE
  class Frame;
    byte unsigned b[$];
    bit fcs;
  endclass

  typedef byte unsigned bytes_t[$];

  Frame exp_q[NFLOWS][$];
  int errors = 0;
  int sent[NFLOWS];
  int rcvd[NFLOWS];
  int skipped[NFLOWS];
  int ev_pkts[NFLOWS];
  int ev_drop[NFLOWS];
  int ev_count[3];
  bit allow_drop = 1'b0;
  bit [30:0] m_seq[NFLOWS];
  bit m_en[NFLOWS];
  bit m_ts[2][NFLOWS];
  bit [5:0] m_id[2][NFLOWS];
  int m_bank = 0;  // bank of the AxC words being sent
  bit [8:0] m_cap[NFLOWS];
  int hf_vsd = 1000;
  int hf_ctl = 2000;

  function automatic void fail(input string msg);
    errors++;
    if (errors < 20) $display("ERROR %0t: %s", $time, msg);
  endfunction

  // FRAME MODEL
  function automatic void put_be(Frame fr, input logic [63:0] value, input int nbytes);
    for (int k = nbytes - 1; k >= 0; k--) fr.b.push_back(value[8*k+:8]);
  endfunction

  function automatic Frame roe_frame(input int flow, input bit s, input bit e, input bit t,
                                     input logic [30:0] seqts, input logic [7:0] ext_hfn,
                                     input logic [7:0] ext_x, input bit abort,
                                     input logic [2:0] lbits, input bytes_t payload);
    Frame fr = new;
    int   hdr;
    int   pad;
    bit   axc = flow < 32;
    hdr = axc ? 24 : 25;
    pad = (hdr + payload.size() < 60) ? 60 - hdr - payload.size() : 0;
    put_be(fr, {16'd0, PMAC[m_bank]}, 6);
    put_be(fr, {16'd0, LMAC[m_bank]}, 6);
    put_be(fr, {48'd0, ETYPE[m_bank]}, 2);
    fr.b.push_back(axc ? {2'b00, AXC_PT[m_bank]} : 8'h00);
    fr.b.push_back({s, e, m_id[m_bank][flow]});
    put_be(fr, {32'd0, t, seqts}, 4);
    put_be(fr, {32'd0, ext_hfn, ext_x, abort, lbits, 6'd0, 6'(pad)}, 4);
    if (!axc) fr.b.push_back(flow == 32 ? 8'h11 : (flow == 33 ? 8'h12 : 8'h10));
    foreach (payload[k]) fr.b.push_back(payload[k]);
    repeat (pad) fr.b.push_back(8'h00);
    fr.fcs = 1'b1;
    return fr;
  endfunction

  function automatic bytes_t rand_bytes(input int n);
    bytes_t q;
    repeat (n) q.push_back(8'($urandom));
    return q;
  endfunction

  // Model side of a packet close: the sequence advances even for drops.
  function automatic logic [30:0] take_seq(input int flow);
    logic [30:0] value = m_seq[flow];
    m_seq[flow] = m_seq[flow] + 31'd1;
    return value;
  endfunction

  // TABLE BUS
  task automatic tbl_write(input int flow, input int word, input logic [31:0] value);
    @(posedge clk);
    tbl_we <= 1'b1;
    tbl_link <= 2'(LINK);
    tbl_addr <= FLOW_WORD0 + 12'(8 * flow + word);
    tbl_wdata <= value;
    @(posedge clk);
    tbl_we <= 1'b0;
  endtask

  task automatic tbl_check(input int link, input logic [11:0] addr, input logic [31:0] expect_v);
    logic [31:0] seen[6];
    @(posedge clk);
    tbl_re   <= 1'b1;
    tbl_link <= 2'(link);
    tbl_addr <= addr;
    @(posedge clk);
    tbl_re <= 1'b0;
    for (int k = 1; k <= 5; k++) begin
      @(negedge clk);
      seen[k] = tbl_rdata;
      @(posedge clk);
    end
    for (int k = 1; k <= 5; k++) begin
      if (seen[k] !== ((k == 3) ? expect_v : 32'd0))
        fail($sformatf(
             "table read %h cycle %0d: %h, expected %h",
             addr,
             k,
             seen[k],
             (k == 3) ? expect_v : 32'd0
             ));
    end
  endtask

  task automatic flow_setup(input int flow, input bit en, input bit ts, input logic [8:0] cap,
                            input logic [30:0] seq0, input int bank = 0);
    m_ts[bank][flow] = ts;
    m_id[bank][flow] = 6'(flow) ^ ((bank != 0) ? 6'h15 : 6'h2A);
    m_cap[flow] = cap;
    tbl_bank = 1'(bank);
    tbl_write(flow, 1, {1'b0, seq0});
    tbl_write(flow, 0, {15'd0, cap, m_id[bank][flow], ts, en});
    tbl_bank = 1'b0;
    // Sequence numbers load from the bank in force, which is bank 0 here
    if (bank == 0) begin
      if (en && !m_en[flow]) m_seq[flow] = seq0;
      m_en[flow] = en;
    end
  endtask

  // AXC SOURCE
  class AxPkt;
    int flow;
    logic [27:0] pos;
    bytes_t pay;
  endclass

  // Sources drive at the falling edge and look at ready half a cycle later.
  task automatic axg_word(input int flow, input logic [63:0] data, input int cnt, input bit last,
                          input logic [27:0] pos);
    @(negedge clk);
    axg_valid = 1'b1;
    axg_flow  = 5'(flow);
    axg_data  = data;
    axg_count = 4'(cnt);
    axg_last  = last;
    axg_pos   = pos;
    axg_bank  = 1'(m_bank);
    #0.5;
    while (!axg_ready && !abort_tx) begin
      @(negedge clk);
      #0.5;
    end
    @(posedge clk);
  endtask

  task automatic axg_idle();
    @(negedge clk);
    axg_valid = 1'b0;
    @(posedge clk);
  endtask

  function automatic void expect_axc(AxPkt p);
    logic [7:0] x = p.pos[7:0];
    bit s = (x == 8'd0) || (int'(x) + NBF[m_bank] > 256);
    logic [30:0] seq = take_seq(p.flow);
    sent[p.flow]++;
    exp_q[p.flow].push_back(roe_frame(
                            p.flow,
                            s,
                            1'b0,
                            m_ts[m_bank][p.flow],
                            m_ts[m_bank][p.flow] ? {3'd0, p.pos} : seq,
                            8'((32'(p.pos) >> 8) % 150),
                            x,
                            1'b0,
                            3'd0,
                            p.pay
                            ));
  endfunction

  // Sends packets with the words of different flows interleaved.
  task automatic run_axc(input int npkts, input int minlen, input int maxlen, input int flow_lo,
                         input int flow_hi, input int idle_pct);
    AxPkt pend[NFLOWS][$];
    AxPkt act[NFLOWS];
    int off[NFLOWS];
    int left = npkts;
    for (int k = 0; k < npkts; k++) begin
      AxPkt p = new;
      p.flow = flow_lo + int'($urandom_range(flow_hi - flow_lo));
      p.pos  = 28'($urandom_range(157286399));
      if (k % 7 == 0) p.pos[7:0] = 8'd0;
      if (k % 11 == 0) p.pos[7:0] = 8'd254;
      p.pay = rand_bytes(int'($urandom_range(maxlen - minlen)) + minlen);
      pend[p.flow].push_back(p);
    end
    while (left > 0 && !abort_tx) begin
      int f;
      int n;
      do
      f = flow_lo + int'($urandom_range(flow_hi - flow_lo));
      while (act[f] == null && pend[f].size() == 0);
      if (act[f] == null) begin
        act[f] = pend[f].pop_front();
        off[f] = 0;
      end
      n = (act[f].pay.size() - off[f] > 8) ? 8 : act[f].pay.size() - off[f];
      begin
        logic [63:0] w = {$urandom, $urandom};
        for (int k = 0; k < n; k++) w[8*k+:8] = act[f].pay[off[f]+k];
        if (off[f] + n == act[f].pay.size()) expect_axc(act[f]);
        axg_word(f, w, n, off[f] + n == act[f].pay.size(), act[f].pos);
      end
      off[f] += n;
      if (off[f] == act[f].pay.size()) begin
        act[f] = null;
        left--;
      end
      if (int'($urandom_range(99)) < idle_pct) axg_idle();
    end
    @(negedge clk);
    axg_valid = 1'b0;
  endtask

  // VSD AND CTRL_AXC SOURCE
  typedef struct {
    bit ctrl;
    logic [63:0] data;
    int cnt;
    bit hfs;
    logic [19:0] hf;
  } cbw_t;

  function automatic void cb_hyperframes(ref cbw_t words[$], input bit ctrl, input int nhf,
                                         input int short_len);
    int v = ctrl ? CTL_V : VSD_V;
    int flow = ctrl ? 33 : 32;
    bytes_t acc;
    int first_hf = 0;
    for (int h = 0; h < nhf; h++) begin
      logic [19:0] hf = 20'(ctrl ? hf_ctl : hf_vsd);
      int nb = (ctrl && h == 0 && short_len > 0) ? short_len : v;
      bytes_t hb = rand_bytes(nb);
      int off = 0;
      while (off < nb) begin
        cbw_t w;
        int   n = int'($urandom_range(7)) + 1;
        if (n > nb - off) n = nb - off;
        w.ctrl = ctrl;
        w.data = {$urandom, $urandom};
        for (int k = 0; k < n; k++) w.data[8*k+:8] = hb[off+k];
        w.cnt = n;
        w.hfs = (off == 0);
        w.hf  = hf;
        words.push_back(w);
        off += n;
      end
      if (ctrl) begin
        for (int sg = 0; sg * CTL_SEG < nb; sg++) begin
          bytes_t seg;
          for (int k = sg * CTL_SEG; k < nb && k < (sg + 1) * CTL_SEG; k++) seg.push_back(hb[k]);
          sent[flow]++;
          exp_q[flow].push_back(roe_frame(
                                flow,
                                sg == 0,
                                1'b0,
                                m_ts[0][flow],
                                m_ts[0][flow] ? {3'd0, hf, 8'd0} : take_seq(
                                    flow
                                ),
                                8'(hf % 150),
                                8'(sg),
                                1'b0,
                                3'd0,
                                seg
                                ));
        end
        hf_ctl++;
      end else begin
        if (h % VSD_K == 0) first_hf = int'(hf);
        foreach (hb[k]) acc.push_back(hb[k]);
        if (h % VSD_K == VSD_K - 1) begin
          sent[flow]++;
          exp_q[flow].push_back(roe_frame(
                                flow,
                                1'b1,
                                1'b0,
                                m_ts[0][flow],
                                m_ts[0][flow] ? {3'd0, 20'(first_hf), 8'd0} : take_seq(
                                    flow
                                ),
                                8'(first_hf % 150),
                                8'd0,
                                1'b0,
                                3'd0,
                                acc
                                ));
          acc.delete();
        end
        hf_vsd++;
      end
    end
  endfunction

  task automatic run_cb(input int nhf_vsd, input int nhf_ctl, input int short_len = 0);
    cbw_t vq[$];
    cbw_t cq[$];
    cb_hyperframes(vq, 1'b0, nhf_vsd, 0);
    cb_hyperframes(cq, 1'b1, nhf_ctl, short_len);
    while (vq.size() + cq.size() > 0) begin
      cbw_t w;
      bit   ok;
      if (cq.size() == 0 || (vq.size() > 0 && $urandom_range(3) == 0)) w = vq.pop_front();
      else w = cq.pop_front();
      @(negedge clk);
      cb_valid = 1'b1;
      cb_ctrl = w.ctrl;
      cb_data = w.data;
      cb_count = 4'(w.cnt);
      cb_hfs = w.hfs;
      cb_hf = w.hf;
      #0.5;
      while (!cb_ready && !abort_tx) begin
        @(negedge clk);
        #0.5;
      end
      @(posedge clk);
      if ($urandom_range(3) == 0) begin
        @(negedge clk);
        cb_valid = 1'b0;
        @(posedge clk);
      end
    end
    @(negedge clk);
    cb_valid = 1'b0;
  endtask

  // SLOW C&M SOURCE
  task automatic run_hdi(input int nseg, input int maxlen);
    for (int i = 0; i < nseg && !abort_tx; i++) begin
      int n = int'($urandom_range(maxlen - 1)) + 1;
      bytes_t pay = rand_bytes(n);
      bit drop = ($urandom_range(9) == 0);
      bit e = 1'($urandom_range(1));
      bit ab = 1'($urandom_range(1));
      logic [2:0] lb = 3'($urandom);
      if (!drop) begin
        sent[34]++;
        exp_q[34].push_back(
            roe_frame(34, 1'b0, e, 1'b0, take_seq(34), 8'd0, 8'd0, e && ab, e ? lb : 3'd0, pay));
      end
      for (int off = 0; off < n && !abort_tx; off += 8) begin
        logic [63:0] w = {$urandom, $urandom};
        int c = (n - off > 8) ? 8 : n - off;
        bit last = (off + c == n);
        for (int k = 0; k < c; k++) w[8*k+:8] = pay[off+k];
        @(negedge clk);
        hdi_valid = 1'b1;
        hdi_data  = w;
        hdi_count = last ? 4'(c) : 4'd8;
        hdi_last  = last;
        hdi_drop  = last && drop;
        hdi_end   = last && e;
        hdi_abort = last && ab;
        hdi_lbits = last ? lb : 3'd0;
        #0.5;
        while (!hdi_ready && !abort_tx) begin
          @(negedge clk);
          #0.5;
        end
        @(posedge clk);
        if ($urandom_range(3) == 0) begin
          @(negedge clk);
          hdi_valid = 1'b0;
          @(posedge clk);
        end
      end
    end
    @(negedge clk);
    hdi_valid = 1'b0;
  endtask

  // FAST C&M SOURCE
  task automatic run_fci(input int nfr, input int maxlen);
    for (int i = 0; i < nfr && !abort_tx; i++) begin
      int n = int'($urandom_range(maxlen - 64)) + 64;
      bytes_t fb = rand_bytes(n);
      bit drop = ($urandom_range(9) == 0);
      if (!drop) begin
        Frame fr = new;
        fr.b   = fb;
        fr.fcs = 1'b0;
        sent[35]++;
        exp_q[35].push_back(fr);
      end
      for (int off = 0; off < n && !abort_tx; off += 8) begin
        logic [63:0] w = {$urandom, $urandom};
        int c = (n - off > 8) ? 8 : n - off;
        bit last = (off + c == n);
        for (int k = 0; k < c; k++) w[8*k+:8] = fb[off+k];
        @(negedge clk);
        fci_valid = 1'b1;
        fci_data  = w;
        fci_count = 4'(c);
        fci_last  = last;
        fci_drop  = last && drop;
        #0.5;
        while (!fci_ready && !abort_tx) begin
          @(negedge clk);
          #0.5;
        end
        @(posedge clk);
        if ($urandom_range(3) == 0) begin
          @(negedge clk);
          fci_valid = 1'b0;
          @(posedge clk);
        end
      end
    end
    @(negedge clk);
    fci_valid = 1'b0;
  endtask

  // ENGINE MODEL
  typedef struct {
    int idx;
    int flow;
    int page;
    int len;
    bit fcs;
  } desc_t;

  desc_t dq[$];
  int desc_seen = 0;
  int desc_checked = 0;
  Frame got[int];
  desc_t got_desc[int];
  bit eng_run = 1'b1;
  bit abort_tx = 1'b0;
  logic [7:0] rd_next_seen[2];
  int eng_busy[2];

  always @(posedge clk) begin
    if (desc_valid && desc_ready) begin
      desc_t d;
      d.idx  = desc_seen++;
      d.flow = int'(desc_flow);
      d.page = int'(desc_page);
      d.len  = int'(desc_len);
      d.fcs  = desc_fcs;
      dq.push_back(d);
    end
    desc_ready <= ($urandom_range(9) < 7);
  end

  task automatic engine(input int e);
    forever begin
      desc_t d;
      Frame fr;
      int page;
      int nwords;
      while (!(eng_run && dq.size() > 0)) @(posedge clk);
      d = dq.pop_front();
      eng_busy[e] = 1;
      fr = new;
      fr.fcs = d.fcs;
      page = d.page;
      nwords = (d.len + 15) / 16;
      for (int w = 0; w < nwords; w++) begin
        if (w > 0 && w % 16 == 0) page = int'(rd_next_seen[e]);
        @(negedge clk);
        rd_req[e] = 1'b1;
        rd_addr[12*e+:12] = {8'(page), 4'(w % 16)};
        #0.5;
        while (!rd_gnt[e] && !abort_tx) begin
          @(negedge clk);
          #0.5;
        end
        @(posedge clk);
        @(negedge clk);
        rd_req[e] = 1'b0;
        if (abort_tx) break;
        if (rd_valid[e]) fail("read data one cycle after the grant");
        @(posedge clk);
        @(negedge clk);
        if (!rd_valid[e] && !abort_tx) fail("no read data two cycles after the grant");
        for (int k = 0; k < 16; k++) if (16 * w + k < d.len) fr.b.push_back(rd_data[8*k+:8]);
        if (w % 16 == 15 || w == nwords - 1) rd_next_seen[e] = rd_next;
        @(posedge clk);
        if ($urandom_range(3) == 0) @(posedge clk);
      end
      if (abort_tx) begin
        eng_busy[e] = 0;
        continue;
      end
      begin
        @(negedge clk);
        free_valid[e] = 1'b1;
        free_page[8*e+:8] = 8'(d.page);
        #0.5;
        while (!free_ready[e] && !abort_tx) begin
          @(negedge clk);
          #0.5;
        end
        @(posedge clk);
        @(negedge clk);
        free_valid[e] = 1'b0;
      end
      got[d.idx] = fr;
      got_desc[d.idx] = d;
      eng_busy[e] = 0;
    end
  endtask

  // Frames are checked in descriptor order, whichever engine read them.
  always @(posedge clk) begin
    while (got.exists(
        desc_checked
    )) begin
      check_frame(got_desc[desc_checked], got[desc_checked]);
      got.delete(desc_checked);
      got_desc.delete(desc_checked);
      desc_checked++;
    end
  end

  function automatic bit same(Frame a, Frame b);
    if (a.b.size() != b.b.size() || a.fcs != b.fcs) return 1'b0;
    foreach (a.b[k]) if (a.b[k] != b.b[k]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic void check_frame(desc_t d, Frame fr);
    int f = d.flow;
    if (f >= NFLOWS) begin
      fail($sformatf("descriptor flow %0d", f));
      return;
    end
    rcvd[f]++;
    forever begin
      Frame x;
      if (exp_q[f].size() == 0) begin
        fail($sformatf("flow %0d: unexpected frame of %0d bytes", f, d.len));
        return;
      end
      x = exp_q[f].pop_front();
      if (same(x, fr)) return;
      if (!allow_drop) begin
        fail($sformatf("flow %0d: frame mismatch, len %0d expected %0d", f, d.len, x.b.size()));
        for (int k = 0; k < x.b.size() && k < fr.b.size(); k++)
        if (x.b[k] != fr.b[k]) begin
          $display("  first difference at byte %0d: got %02h expected %02h", k, fr.b[k], x.b[k]);
          break;
        end
        return;
      end
      skipped[f]++;
    end
  endfunction

  // EVENTS
  always @(posedge clk) begin
    if (fev_valid && fev_ready) begin
      if (fev_code == 4'd0) ev_pkts[fev_flow]++;
      else if (fev_code == 4'd1) ev_drop[fev_flow]++;
      else fail($sformatf("flow event code %0d", fev_code));
    end
    for (int k = 0; k < 3; k++) if (pkt_ev[k]) ev_count[k]++;
    fev_ready <= ($urandom_range(1) == 0);
  end

  // WRITER LOOKUP HAZARDS
  // Cycles in which the writer's flow lookup had to take in a change made in
  // the same cycle: a page taken by the word ahead of the same flow, a page of
  // the looked-up or waiting flow freed, a flow table write to that flow.
  int hz_same_alloc = 0;
  int hz_free = 0;
  int hz_table = 0;

  always @(posedge clk) begin
    if (dut.u_wr.op_next_load && dut.u_wr.look_same && dut.u_wr.wr_alloc) hz_same_alloc++;
    if (dut.u_page.pg_freed && ((dut.u_wr.op_next_load &&
        dut.u_page.pg_freed_flow == dut.u_wr.look_f) || (dut.u_wr.op_valid &&
        !dut.u_wr.op_next_load && dut.u_page.pg_freed_flow == dut.u_wr.op_flow)))
      hz_free++;
    if (dut.u_wr.look_word0_b0 || dut.u_wr.look_word0_b1 || (!dut.u_wr.op_next_load &&
        dut.u_wr.op_valid && (dut.u_wr.hold_word0_b0 || dut.u_wr.hold_word0_b1)))
      hz_table++;
  end

  // PHASE CONTROL
  task automatic drain(input string phase);
    int quiet = 0;
    while (quiet < 400) begin
      @(posedge clk);
      if (dq.size() > 0 || eng_busy[0] != 0 || eng_busy[1] != 0 || desc_valid || fev_valid ||
          got.size() > 0)
        quiet = 0;
      else quiet++;
    end
    if (dut.u_page.pg_free_cnt !== 9'd256)
      fail($sformatf("%s: %0d pages free after drain", phase, dut.u_page.pg_free_cnt));
    for (int f = 0; f < NFLOWS; f++) begin
      if (dut.u_page.pg_held_q[f] !== 9'd0)
        fail($sformatf("%s: flow %0d still holds %0d pages", phase, f, dut.u_page.pg_held_q[f]));
    end
    $display("%s: %0d descriptors, pkt_ev %0d %0d %0d", phase, desc_seen, ev_count[0], ev_count[1],
             ev_count[2]);
  endtask

  task automatic account(input string phase);
    for (int f = 0; f < NFLOWS; f++) begin
      int left = exp_q[f].size();
      if (ev_pkts[f] != rcvd[f])
        fail($sformatf("%s: flow %0d TX_PKTS %0d, frames %0d", phase, f, ev_pkts[f], rcvd[f]));
      if (ev_drop[f] != skipped[f] + left)
        fail($sformatf(
             "%s: flow %0d TX_DROP %0d, missing %0d", phase, f, ev_drop[f], skipped[f] + left));
      if (sent[f] != rcvd[f] + skipped[f] + left)
        fail($sformatf("%s: flow %0d sent %0d", phase, f, sent[f]));
    end
  endtask

  // Frames the model expects but the unit dropped are settled here.
  task automatic settle_drops();
    for (int f = 0; f < NFLOWS; f++) begin
      skipped[f] += exp_q[f].size();
      exp_q[f].delete();
    end
  endtask

  initial begin
    int ev_base[3];
    void'($urandom(SEED));
    lcfg = '0;
    lcfg[256+:48] = PMAC[0];
    lcfg[192+:48] = LMAC[0];
    lcfg[160+:16] = ETYPE[0];
    lcfg[176+:6] = AXC_PT[0];
    lcfg[64+:8] = 8'(NBF[0] - 1);
    lcfg_b1 = '0;
    lcfg_b1[256+:48] = PMAC[1];
    lcfg_b1[192+:48] = LMAC[1];
    lcfg_b1[160+:16] = ETYPE[1];
    lcfg_b1[176+:6] = AXC_PT[1];
    lcfg_b1[64+:8] = 8'(NBF[1] - 1);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    fork
      engine(0);
      engine(1);
    join_none

    // Flow table and readback
    for (int f = 0; f < 32; f++)
    flow_setup(f, 1'b1, (f % 4 == 3), 9'd0, (f == 30) ? 31'h7FFF_FFFE : 31'($urandom));
    flow_setup(31, 1'b0, 1'b0, 9'd0, 31'd0);
    tbl_write(32, 5, {5'd0, 11'd0, 8'd0, 8'(VSD_K)});
    tbl_write(32, 6, 32'(VSD_V));
    tbl_write(33, 5, {5'd0, 11'(CTL_SEG), 8'd0, 8'd1});
    tbl_write(33, 6, 32'(CTL_V));
    flow_setup(32, 1'b1, 1'b0, 9'd0, 31'd77);
    flow_setup(33, 1'b1, 1'b1, 9'd0, 31'd0);
    flow_setup(34, 1'b1, 1'b1, 9'd0, 31'h7FFF_FFF0);
    flow_setup(35, 1'b1, 1'b0, 9'd0, 31'd0);
    tbl_write(7, 3, 32'hDEAD_BEEF);
    // Word 3 holds only the maximum wait in [15:0], so [31:16] read as zero
    tbl_check(LINK, FLOW_WORD0 + 12'(8 * 7 + 3), 32'h0000_BEEF);
    tbl_check(LINK, FLOW_WORD0 + 12'(8 * 33 + 5), {5'd0, 11'(CTL_SEG), 8'd0, 8'd1});
    tbl_check(LINK, FLOW_WORD0 + 12'(8 * 9 + 4), 32'd0);
    tbl_check((LINK + 1) % 4, FLOW_WORD0 + 12'(8 * 7 + 3), 32'd0);
    tbl_check(LINK, 12'h3FF, 32'd0);

    // Mixed traffic on every stream
    fork
      run_axc(300, 1, 300, 0, 29, 20);
      run_cb(8, 3);
      run_hdi(30, 200);
      run_fci(20, 400);
    join
    run_axc(20, 1400, 1500, 0, 29, 0);
    drain("mixed");
    account("mixed");

    // Input rate with 64-byte payloads on 30 interleaved flows
    begin
      automatic longint t0 = cycle;
      run_axc(300, 64, 64, 0, 29, 0);
      $display("axc input: %0d words in %0d cycles", 300 * 8, cycle - t0);
      if (cycle - t0 > 300 * 8 * 2) fail("AxC input rate below one word in two cycles");
    end
    drain("rate");

    // Sequence wrap on flow 30 and the disabled flow
    run_axc(4, 60, 60, 30, 30, 0);
    for (int k = 0; k < 3; k++) begin
      automatic logic [63:0] w = {$urandom, $urandom};
      axg_word(31, w, 8, 1'b0, 28'd256);
      axg_word(31, w, 8, 1'b1, 28'd256);
    end
    @(negedge clk);
    axg_valid = 1'b0;
    drain("wrap");
    if (m_seq[30] != 31'd2) fail("flow 30 model did not wrap");

    // A packet discarded after a resynchronization frees its pages and uses its number
    begin
      automatic logic [63:0] w = {$urandom, $urandom};
      axg_word(30, w, 8, 1'b0, 28'd768);
      @(negedge clk);
      axg_valid = 1'b0;
      axg_drop  = 1'b1;
      axg_word(30, w, 3, 1'b1, 28'd768);
      @(negedge clk);
      axg_valid = 1'b0;
      axg_drop  = 1'b0;
      void'(take_seq(30));
    end
    run_axc(2, 60, 60, 30, 30, 0);
    drain("discard");
    account("discard");
    flow_setup(31, 1'b1, 1'b0, 9'd0, 31'd100);
    run_axc(2, 64, 64, 31, 31, 0);
    // A short Ctrl_AxC hyperframe closes its open segment at the next start
    run_cb(2, 2, 700);
    drain("enable");
    account("enable");

    // Words tagged with bank 1 take that bank's addresses, flow entries and N_bf
    for (int f = 0; f < 4; f++) flow_setup(f, 1'b1, (f % 2 == 0), 9'd0, 31'd0, 1);
    flow_setup(4, 1'b0, 1'b0, 9'd0, 31'd0, 1);
    tbl_bank = 1'b1;
    tbl_check(LINK, FLOW_WORD0 + 12'(8 * 2 + 0), {15'd0, 9'd0, m_id[1][2], 1'b1, 1'b1});
    tbl_bank = 1'b0;
    m_bank   = 1;
    run_axc(30, 1, 200, 0, 3, 10);
    for (int k = 0; k < 2; k++) begin
      automatic logic [63:0] w = {$urandom, $urandom};
      axg_word(4, w, 8, 1'b1, 28'd512);
    end
    @(negedge clk);
    axg_valid = 1'b0;
    m_bank = 0;
    drain("bank 1");
    account("bank 1");

    // Page cap: engines hold their frames, so pages stay taken
    allow_drop = 1'b1;
    flow_setup(9, 1'b1, 1'b0, 9'd3, m_seq[9]);
    flow_setup(10, 1'b1, 1'b0, 9'd2, m_seq[10]);
    eng_run = 1'b0;
    ev_base = ev_count;
    run_axc(5, 100, 100, 9, 9, 0);
    run_axc(2, 300, 300, 10, 10, 0);
    repeat (200) @(posedge clk);
    if (ev_count[1] - ev_base[1] != 3)
      fail($sformatf("cap drops %0d, expected 3", ev_count[1] - ev_base[1]));
    eng_run = 1'b1;
    drain("cap");
    account("cap");

    // Back-to-back words of two capped flows while their pages return, and
    // cap rewrites of one of them during the traffic
    begin
      automatic int base_alloc = hz_same_alloc;
      automatic int base_free = hz_free;
      automatic int base_table = hz_table;
      flow_setup(9, 1'b1, 1'b0, 9'd3, m_seq[9]);
      flow_setup(10, 1'b1, 1'b0, 9'd3, m_seq[10]);
      fork
        run_axc(60, 300, 460, 9, 10, 0);
        for (int k = 0; k < 40; k++) begin
          repeat (int'($urandom_range(40, 5))) @(posedge clk);
          tbl_write(10, 0, {15'd0, (k % 2 == 0) ? 9'd2 : 9'd3, m_id[0][10], 1'b0, 1'b1});
        end
      join
      m_cap[10] = 9'd3;
      drain("cap overlap");
      account("cap overlap");
      $display("cap overlap: lookups with a same-flow page %0d, a free %0d, a table write %0d",
               hz_same_alloc - base_alloc, hz_free - base_free, hz_table - base_table);
      if (hz_same_alloc == base_alloc) fail("no lookup behind a same-flow page allocation");
      if (hz_free == base_free) fail("no lookup while a page of its flow was freed");
    end

    // No free page: 64 frames of four pages fill the buffer
    flow_setup(9, 1'b1, 1'b0, 9'd0, m_seq[9]);
    flow_setup(10, 1'b1, 1'b0, 9'd0, m_seq[10]);
    eng_run = 1'b0;
    ev_base = ev_count;
    run_axc(70, 1000, 1000, 12, 12, 0);
    repeat (200) @(posedge clk);
    if (ev_count[0] - ev_base[0] != 6)
      fail($sformatf("no-page drops %0d, expected 6", ev_count[0] - ev_base[0]));
    if (dut.u_page.pg_free_cnt !== 9'd0) fail("buffer not full");
    eng_run = 1'b1;
    drain("nopage");
    account("nopage");

    // Shed link: every packet is dropped, sequence numbers go on
    settle_drops();
    ev_base = ev_count;
    shed = 1'b1;
    fork
      run_axc(20, 50, 200, 0, 8, 10);
      run_hdi(6, 100);
      run_fci(4, 200);
    join
    repeat (200) @(posedge clk);
    shed = 1'b0;
    drain("shed");
    if (desc_seen != desc_checked) fail("descriptors left unchecked");
    begin
      automatic int want = 0;
      foreach (exp_q[f]) want += exp_q[f].size();
      if (ev_count[2] - ev_base[2] != want)
        fail($sformatf("shed drops %0d, expected %0d", ev_count[2] - ev_base[2], want));
    end
    settle_drops();
    allow_drop = 1'b0;
    run_axc(40, 1, 200, 0, 8, 10);
    run_hdi(4, 100);
    drain("after shed");
    account("final");

    // Core reset in mid-traffic, then a table write in the first cycle after it
    fork
      run_axc(200, 1, 300, 0, 29, 10);
      run_hdi(20, 200);
      run_fci(10, 300);
    join_none
    repeat (500) @(posedge clk);
    abort_tx = 1'b1;
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    axg_valid = 1'b0;
    hdi_valid = 1'b0;
    fci_valid = 1'b0;
    cb_valid = 1'b0;
    rd_req = 2'd0;
    free_valid = 2'd0;
    repeat (4) @(posedge clk);
    if (pkt_ev != 3'd0 || desc_valid || fev_valid || rd_valid != 2'd0)
      fail("outputs active in reset");
    dq.delete();
    got.delete();
    got_desc.delete();
    desc_seen = 0;
    desc_checked = 0;
    for (int f = 0; f < NFLOWS; f++) begin
      exp_q[f].delete();
      sent[f] = 0;
      rcvd[f] = 0;
      skipped[f] = 0;
      ev_pkts[f] = 0;
      ev_drop[f] = 0;
      m_en[f] = 1'b0;
    end
    abort_tx = 1'b0;
    rst_n <= 1'b1;
    tbl_we <= 1'b1;
    tbl_link <= 2'(LINK);
    tbl_addr <= FLOW_WORD0 + 12'(8 * 20 + 2);
    tbl_wdata <= 32'h1234_5678;
    @(posedge clk);
    tbl_we <= 1'b0;
    tbl_check(LINK, FLOW_WORD0 + 12'(8 * 20 + 2), 32'h1234_5678);
    if (dut.u_page.pg_free_cnt !== 9'd256) fail("pages not free after reset");
    for (int f = 0; f < 30; f++) flow_setup(f, 1'b1, (f % 4 == 3), 9'd0, 31'($urandom));
    flow_setup(34, 1'b1, 1'b0, 9'd0, 31'd5);
    flow_setup(35, 1'b1, 1'b0, 9'd0, 31'd0);
    fork
      run_axc(60, 1, 300, 0, 29, 10);
      run_hdi(8, 200);
      run_fci(6, 300);
    join
    drain("reset");
    account("reset");

    if (errors == 0) $display("PASS");
    else $display("FAIL (%0d errors)", errors);
    $finish;
  end

  initial begin
    #4000000;
    $display("FAIL (timeout)");
    $finish;
  end

endmodule
