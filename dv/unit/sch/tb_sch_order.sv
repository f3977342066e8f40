// Unit testbench of the scheduler's close-order service, failover, shed drain and reset.

module tb_sch_order;

  localparam int LINKS = 4;
  localparam int PORTS = 2;
  localparam int PAGES = 256;
  localparam int RATE_25G = 377;
  localparam int BF_CYCLES = 38333;
  localparam int GUARD = 200;
  localparam int CTL_FIRST = 32;
  localparam int TBL_FLOW_BASE = 'h1000 / 4;
  localparam int WATCHDOG = 400000;
  localparam int REG_CLEAR = 4096;

  // REGISTER MAP OFFSETS, from cj_regmap.vh
  localparam int LCFG_W = 1024;
  localparam int LC_PORT_PRI = 4;
  localparam int LC_PORT_BAK = 5;
  localparam int G_PORT_EN = 0;
  localparam int G_PORT_RESTORE = 2;
  localparam int G_STALL = 32;
  localparam int G_PORT0_RATE = 64;
  localparam int G_PORT1_RATE = 96;
  localparam int G_SHED0 = 128;
  localparam int G_SHED1 = 132;
  localparam int G_BF_CYCLES = 160;
  localparam int G_GUARD = 224;

  logic          clk = 0;
  logic          rst_n = 0;
  logic [4095:0] lcfg_b0 = '0;
  logic [ 255:0] gcfg = '0;
  logic          tbl_we = 0;
  logic [   1:0] tbl_link = 0;
  logic [  11:0] tbl_addr = 0;
  logic [  31:0] tbl_wdata = 0;

  logic [   3:0] desc_valid = '0;
  wire  [   3:0] desc_ready;
  logic [  23:0] desc_flow = '0;
  logic [  31:0] desc_page = '0;
  logic [  43:0] desc_len = '0;
  logic [   3:0] desc_fcs = '0;

  wire  [   7:0] rd_req;
  wire  [  95:0] rd_addr;
  logic [   7:0] rd_gnt = '0;
  logic [   7:0] rd_valid = '0;
  logic [ 511:0] rd_data = '0;
  logic [  31:0] rd_next = '0;
  wire  [   7:0] free_valid;
  wire  [  63:0] free_page;

  wire  [ 127:0] tx_tdata;
  wire  [  15:0] tx_tkeep;
  wire  [   1:0] tx_tlast;
  wire  [   1:0] tx_tuser;
  wire  [   1:0] tx_tvalid;
  logic [   1:0] tx_tready = 2'b11;
  logic [   1:0] link_up = 2'b11;
  wire  [   1:0] port_failed;
  wire  [   3:0] link_port;
  wire  [   3:0] shed;
  wire  [   3:0] shed_drop;
  wire  [  23:0] pev;
  wire  [  21:0] pev_len;
  wire  [   3:0] gap_bad;

  always #1 clk = !clk;

  cj_sch u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .reg_lcfg_b0   (lcfg_b0),
      .reg_lcfg_b1   (lcfg_b0),
      .reg_gcfg      (gcfg),
      .reg_tbl_we    (tbl_we),
      .reg_tbl_link  (tbl_link),
      .reg_tbl_addr  (tbl_addr),
      .reg_tbl_wdata (tbl_wdata),
      .reg_tbl_bank  (1'b0),
      .trk_bank      (4'b0000),
      .pkt_desc_valid(desc_valid),
      .sch_desc_ready(desc_ready),
      .pkt_desc_flow (desc_flow),
      .pkt_desc_page (desc_page),
      .pkt_desc_len  (desc_len),
      .pkt_desc_fcs  (desc_fcs),
      .axg_next_close({4{9'd256}}),
      .sch_shed      (shed),
      .sch_shed_drop (shed_drop),
      .sch_rd_req    (rd_req),
      .sch_rd_addr   (rd_addr),
      .pkt_rd_gnt    (rd_gnt),
      .pkt_rd_valid  (rd_valid),
      .pkt_rd_data   (rd_data),
      .pkt_rd_next   (rd_next),
      .sch_free_valid(free_valid),
      .sch_free_page (free_page),
      .pkt_free_ready(8'hFF),
      .tx_tdata      (tx_tdata),
      .tx_tkeep      (tx_tkeep),
      .tx_tlast      (tx_tlast),
      .tx_tuser      (tx_tuser),
      .tx_tvalid     (tx_tvalid),
      .tx_tready     (tx_tready),
      .eth_link_up   (link_up),
      .sch_port_failed(port_failed),
      .sch_link_port (link_port),
      .sch_pev       (pev),
      .sch_pev_len   (pev_len),
      .sch_gap_bad   (gap_bad)
  );

  // MODEL STATE
  typedef struct {
    int link;
    int flow;
    int page;
    int serial;
    longint stamp;
  } desc_t;

  longint cycle = 0;
  int     errors = 0;
  int     checked = 0;
  int     serial_next = 1;

  desc_t  pending [LINKS][$];  // waiting for the handshake
  desc_t  sent    [$];  // handed to the scheduler
  desc_t  page_desc [LINKS][PAGES];
  bit     page_busy [LINKS][PAGES];
  desc_t  port_out [PORTS][$];  // frames sent whole, in wire order
  int     aborts [PORTS];
  int     shed_drops [LINKS];
  int     frees [LINKS];
  bit     in_reset = 1'b1;

  always @(posedge clk) cycle <= cycle + 1;

  // CONFIGURATION
  task automatic set_ports(input int link, input int primary, input int backup);
    lcfg_b0[LCFG_W*link+LC_PORT_PRI] = primary[0];
    lcfg_b0[LCFG_W*link+LC_PORT_BAK] = backup[0];
  endtask

  task automatic set_global(input logic [1:0] port_en, input logic [3:0] shed0,
                            input logic [3:0] shed1);
    gcfg[G_PORT_EN+:2] = port_en;
    gcfg[G_STALL+:24] = 24'd0;
    gcfg[G_PORT0_RATE+:16] = 16'(RATE_25G);
    gcfg[G_PORT1_RATE+:16] = 16'(RATE_25G);
    gcfg[G_SHED0+:4] = shed0;
    gcfg[G_SHED1+:4] = shed1;
    gcfg[G_BF_CYCLES+:16] = 16'(BF_CYCLES);
    gcfg[G_GUARD+:8] = 8'(GUARD);
  endtask

  task automatic tbl_write(input int link, input int addr, input logic [31:0] data);
    @(negedge clk);
    tbl_we    = 1'b1;
    tbl_link  = 2'(link);
    tbl_addr  = 12'(addr);
    tbl_wdata = data;
    @(negedge clk);
    tbl_we = 1'b0;
  endtask

  // Control flows get no tokens and a short maximum wait, so a control frame
  // never sits behind the guard for long.
  task automatic write_flow_tables();
    for (int l = 0; l < LINKS; l++) begin
      for (int f = 0; f < 36; f++) begin
        tbl_write(l, TBL_FLOW_BASE + 8 * f + 2, 32'd0);
        tbl_write(l, TBL_FLOW_BASE + 8 * f + 3, 32'd64);
      end
    end
  endtask

  // DESCRIPTORS
  function automatic int alloc_page(input int link);
    for (int p = 0; p < PAGES; p++) begin
      if (!page_busy[link][p]) begin
        page_busy[link][p] = 1'b1;
        return p;
      end
    end
    return -1;
  endfunction

  task automatic queue_desc(input int link, input int flow);
    desc_t d;
    d.link   = link;
    d.flow   = flow;
    d.page   = alloc_page(link);
    d.serial = serial_next++;
    d.stamp  = 0;
    if (d.page < 0) begin
      $display("ERROR: bench ran out of pages on link %0d", link);
      errors++;
      return;
    end
    page_desc[link][d.page] = d;
    pending[link].push_back(d);
  endtask

  // The handshake cycle is the close stamp of the model.
  always @(posedge clk) begin
    if (!in_reset) begin
      for (int l = 0; l < LINKS; l++) begin
        if (desc_valid[l] && desc_ready[l]) begin
          desc_t d;
          d = pending[l].pop_front();
          d.stamp = cycle;
          page_desc[l][d.page] = d;
          sent.push_back(d);
        end
      end
    end
  end

  always @(negedge clk) begin
    for (int l = 0; l < LINKS; l++) begin
      if (!in_reset && pending[l].size() > 0) begin
        desc_valid[l]        <= 1'b1;
        desc_flow[6*l+:6]    <= 6'(pending[l][0].flow);
        desc_page[8*l+:8]    <= 8'(pending[l][0].page);
        desc_len[11*l+:11]   <= 11'(64 + 8 * (pending[l][0].serial % 12));
        desc_fcs[l]          <= 1'b1;
      end else begin
        desc_valid[l] <= 1'b0;
      end
    end
  end

  // TX BUFFER MODEL
  // Grants follow the requests of the cycle before, engine 0 first, and data
  // returns two cycles after the read is taken. Word 0 of a page carries the
  // tag that the port monitor reads back.
  logic [7:0] take_d1;
  logic [7:0] take_d2;
  logic [11:0] addr_d1[8];
  logic [11:0] addr_d2[8];

  function automatic logic [127:0] page_word(input int link, input int page, input int word);
    desc_t d;
    d = page_desc[link][page];
    if (word == 0) begin
      return {64'hFEED_FACE_0000_0000 | 64'(word), 8'(d.serial >> 24), 8'(d.serial >> 16),
              8'(d.serial >> 8), 8'(d.serial), 8'(d.flow), 8'(page), 8'(link), 8'hA5};
    end
    return {32'(link), 32'(page), 32'(word), 32'hDA7A_0000};
  endfunction

  always @(posedge clk) begin
    logic [7:0] take_now;
    take_now = rd_req & rd_gnt;
    for (int l = 0; l < LINKS; l++) begin
      rd_gnt[2*l]   <= rd_req[2*l];
      rd_gnt[2*l+1] <= rd_req[2*l+1] && !rd_req[2*l];
    end
    take_d1 <= take_now;
    take_d2 <= take_d1;
    for (int i = 0; i < 8; i++) begin
      addr_d1[i] <= rd_addr[12*i+:12];
      addr_d2[i] <= addr_d1[i];
    end
    rd_valid <= take_d2;
    for (int l = 0; l < LINKS; l++) begin
      for (int e = 0; e < 2; e++) begin
        if (take_d2[2*l+e]) begin
          rd_data[128*l+:128] <= page_word(l, int'(addr_d2[2*l+e][11:4]), int'(addr_d2[2*l+e][3:0]));
          rd_next[8*l+:8]     <= 8'd0;
        end
      end
    end
  end

  // PAGE FREE AND SHED DROPS
  always @(posedge clk) begin
    if (!in_reset) begin
      for (int l = 0; l < LINKS; l++) begin
        for (int e = 0; e < 2; e++) begin
          if (free_valid[2*l+e]) begin
            int p;
            p = int'(free_page[16*l+8*e+:8]);
            if (!page_busy[l][p]) begin
              $display("ERROR: link %0d page %0d freed twice", l, p);
              errors++;
            end
            page_busy[l][p] = 1'b0;
            frees[l]++;
          end
        end
        if (shed_drop[l]) shed_drops[l]++;
      end
    end
  end

  // PORT MONITORS
  bit     mon_in_frame[PORTS];
  desc_t  mon_frame[PORTS];

  always @(posedge clk) begin
    if (!in_reset) begin
      for (int p = 0; p < PORTS; p++) begin
        if (tx_tvalid[p] && tx_tready[p]) begin
          if (!mon_in_frame[p]) begin
            logic [63:0] beat;
            beat = tx_tdata[64*p+:64];
            mon_in_frame[p] = 1'b1;
            mon_frame[p].link = int'(beat[15:8]);
            mon_frame[p].page = int'(beat[23:16]);
            mon_frame[p].flow = int'(beat[31:24]);
            mon_frame[p].serial = int'(beat[63:32]);
            if (beat[7:0] != 8'hA5) begin
              $display("ERROR: port %0d frame without a tag: %h", p, beat);
              errors++;
            end
          end
          if (tx_tlast[p]) begin
            mon_in_frame[p] = 1'b0;
            if (tx_tuser[p]) aborts[p]++;
            else port_out[p].push_back(mon_frame[p]);
          end
        end
      end
    end
  end

  // EXPECTED ORDER
  // Close order by stamp, then link, computed from the handshakes the bench
  // saw; the scheduler's own stamps are never read.
  function automatic bit goes_first(input desc_t a, input desc_t b);
    if (a.stamp != b.stamp) return a.stamp < b.stamp;
    if (a.link != b.link) return a.link < b.link;
    return a.serial < b.serial;
  endfunction

  function automatic void sort_close(ref desc_t list[$]);
    for (int i = 1; i < list.size(); i++) begin
      desc_t key;
      int j;
      key = list[i];
      j = i - 1;
      while (j >= 0 && goes_first(key, list[j])) begin
        list[j+1] = list[j];
        j--;
      end
      list[j+1] = key;
    end
  endfunction

  function automatic desc_t find_sent(input int serial);
    foreach (sent[i]) if (sent[i].serial == serial) return sent[i];
    $display("ERROR: frame with serial %0d was never handed over", serial);
    errors++;
    return sent[0];
  endfunction

  // Compares a port's AxC frames with the expected list from index first on.
  task automatic check_port(input int port, input int first, ref desc_t expect_list[$],
                            input string what);
    desc_t got[$];
    foreach (port_out[port][i]) if (i >= first && port_out[port][i].flow < CTL_FIRST)
      got.push_back(port_out[port][i]);
    if (got.size() != expect_list.size()) begin
      $display("ERROR: %s: port %0d sent %0d AxC frames, expected %0d", what, port, got.size(),
               expect_list.size());
      errors++;
    end
    for (int i = 0; i < got.size() && i < expect_list.size(); i++) begin
      checked++;
      if (got[i].serial != expect_list[i].serial) begin
        $display("ERROR: %s: port %0d AxC frame %0d is link %0d serial %0d, expected link %0d serial %0d (stamp %0d)",
                 what, port, i, got[i].link, got[i].serial, expect_list[i].link,
                 expect_list[i].serial, expect_list[i].stamp);
        errors++;
      end
    end
  endtask

  task automatic wait_sent();
    int guard_cycles;
    int left;
    guard_cycles = 0;
    do begin
      @(posedge clk);
      guard_cycles++;
      left = 0;
      for (int l = 0; l < LINKS; l++) left += pending[l].size();
    end while (left > 0 && guard_cycles < WATCHDOG);
    idle(2);
  endtask

  task automatic wait_out(input int port, input int count);
    int guard_cycles;
    guard_cycles = 0;
    while (port_out[port].size() < count && guard_cycles < WATCHDOG) begin
      @(posedge clk);
      guard_cycles++;
    end
    if (guard_cycles >= WATCHDOG) begin
      $display("ERROR: port %0d sent %0d frames, waited for %0d", port, port_out[port].size(),
               count);
      errors++;
    end
    @(negedge clk);
  endtask

  // Every bench input changes at the falling edge, so the checkers and the
  // design sample the same value.
  task automatic idle(input int count);
    repeat (count) @(posedge clk);
    @(negedge clk);
  endtask

  task automatic reset_dut();
    in_reset = 1'b1;
    rst_n = 1'b0;
    idle(4);
    for (int l = 0; l < LINKS; l++) begin
      pending[l].delete();
      for (int p = 0; p < PAGES; p++) page_busy[l][p] = 1'b0;
    end
    for (int p = 0; p < PORTS; p++) begin
      port_out[p].delete();
      mon_in_frame[p] = 1'b0;
      aborts[p] = 0;
    end
    sent.delete();
    @(negedge clk);
    rst_n = 1'b1;
    in_reset = 1'b0;
    // The register unit takes no table write during its clear after reset
    idle(REG_CLEAR);
  endtask

  // Rounds of descriptors: all links in one cycle, then staggered in reverse
  // link order, then a burst on one link.
  task automatic load_rounds(input int rounds, input int links_used);
    for (int r = 0; r < rounds; r++) begin
      case (r % 3)
        0: begin
          for (int l = 0; l < links_used; l++) queue_desc(l, $urandom_range(0, 31));
          idle(8);
        end
        1: begin
          for (int l = links_used - 1; l >= 0; l--) begin
            queue_desc(l, $urandom_range(0, 31));
            idle(1 + l);
          end
          idle(8);
        end
        default: begin
          int l;
          l = r % links_used;
          repeat (3) queue_desc(l, $urandom_range(0, 31));
          idle(12);
        end
      endcase
    end
  endtask

  // SCENARIOS
  task automatic run_order();
    desc_t expect_list[$];
    for (int l = 0; l < LINKS; l++) set_ports(l, 0, 1);
    set_global(2'b00, 4'd0, 4'd0);
    reset_dut();
    write_flow_tables();
    load_rounds(30, LINKS);
    wait_sent();
    idle(16);
    set_global(2'b01, 4'd0, 4'd0);
    expect_list = sent;
    sort_close(expect_list);
    wait_out(0, expect_list.size());
    check_port(0, 0, expect_list, "four links with ties");

    // live traffic with backpressure: per-link FIFO order and no loss
    begin
      int base;
      int next_serial[LINKS];
      base = port_out[0].size();
      fork
        begin
          repeat (4000) begin
            @(negedge clk);
            tx_tready[0] = ($urandom_range(0, 3) != 0);
          end
          tx_tready[0] = 1'b1;
        end
        load_rounds(24, LINKS);
      join
      wait_sent();
      wait_out(0, sent.size());
      for (int l = 0; l < LINKS; l++) next_serial[l] = 0;
      for (int i = base; i < port_out[0].size(); i++) begin
        desc_t d;
        d = port_out[0][i];
        checked++;
        if (d.serial <= next_serial[d.link]) begin
          $display("ERROR: live traffic: link %0d serial %0d after %0d", d.link, d.serial,
                   next_serial[d.link]);
          errors++;
        end
        next_serial[d.link] = d.serial;
      end
    end
    idle(200);
    run_full(2);
  endtask

  // One link queues a descriptor for every page with the port down, which
  // fills its order queue to 256 entries.
  task automatic run_full(input int link);
    desc_t expect_list[$];
    int base;
    set_global(2'b00, 4'd0, 4'd0);
    idle(16);
    base = port_out[0].size();
    sent.delete();
    repeat (PAGES) queue_desc(link, $urandom_range(0, 31));
    wait_sent();
    checked++;
    if (u_dut.ord_count[9*link+:9] != 9'(PAGES)) begin
      $display("ERROR: order queue of link %0d holds %0d entries, expected %0d", link,
               u_dut.ord_count[9*link+:9], PAGES);
      errors++;
    end
    set_global(2'b01, 4'd0, 4'd0);
    expect_list = sent;
    wait_out(0, base + expect_list.size());
    check_port(0, base, expect_list, "full order queue");
  endtask

  // A lone packet on an idle port, from the handover to the first beat at
  // tx_tvalid. The limit is the figure of the scheduler before close order.
  task automatic run_lone();
    int limit;
    int worst;
    if (!$value$plusargs("LIMIT=%d", limit)) limit = 0;
    for (int l = 0; l < LINKS; l++) set_ports(l, 0, 1);
    set_global(2'b00, 4'd0, 4'd0);
    reset_dut();
    set_global(2'b01, 4'd0, 4'd0);
    write_flow_tables();
    worst = 0;
    for (int i = 0; i < 16; i++) begin
      longint start;
      queue_desc(i % LINKS, (7 * i) % 32);
      while (pending[i%LINKS].size() > 0) @(posedge clk);
      start = sent[sent.size()-1].stamp;
      while (!tx_tvalid[0]) @(posedge clk);
      if (int'(cycle - start) > worst) worst = int'(cycle - start);
      wait_out(0, i + 1);
      idle(200);
    end
    $display("lone packet, handover to tx_tvalid: %0d cycles at most", worst);
    checked++;
    if (limit == 0 || worst > limit) begin
      $display("ERROR: lone packet took %0d cycles, limit %0d", worst, limit);
      errors++;
    end
  endtask

  // Links 0 to 2 run on port 0 under backpressure, and port 0 loses its link
  // in the middle of a frame. shed_link below 0 means no link is shed.
  task automatic run_failover(input int shed_link);
    desc_t expect_list[$];
    desc_t rest[$];
    int done0;
    int drop_expect;
    for (int l = 0; l < 3; l++) set_ports(l, 0, 1);
    set_ports(3, 1, 0);
    set_global(2'b00, 4'd0, 4'd0);
    reset_dut();
    write_flow_tables();
    load_rounds(27, 3);
    if (shed_link >= 0) begin
      queue_desc(shed_link, CTL_FIRST);
      queue_desc(shed_link, CTL_FIRST + 3);
    end
    wait_sent();
    idle(16);
    tx_tready[0] = 1'b0;
    set_global(2'b11, 4'd0, 4'd0);
    while (port_out[0].size() < 12) begin
      @(negedge clk);
      tx_tready[0] = ($urandom_range(0, 2) == 0);
    end
    // drop the link in the middle of a frame
    set_global(2'b11, (shed_link >= 0) ? 4'(1 << shed_link) : 4'd0, 4'd0);
    while (!(tx_tvalid[0] && mon_in_frame[0])) begin
      @(negedge clk);
      tx_tready[0] = ($urandom_range(0, 2) == 0);
    end
    tx_tready[0] = 1'b0;
    link_up[0] = 1'b0;
    idle(8);
    tx_tready[0] = 1'b1;
    idle(8);
    done0 = port_out[0].size();
    foreach (sent[i]) if (sent[i].flow < CTL_FIRST) expect_list.push_back(sent[i]);
    sort_close(expect_list);
    begin
      int k;
      k = 0;
      for (int i = 0; i < done0; i++) begin
        if (port_out[0][i].flow < CTL_FIRST) begin
          checked++;
          if (port_out[0][i].serial != expect_list[k].serial) begin
            $display("ERROR: port 0 AxC frame %0d before the failure is serial %0d, expected %0d",
                     k, port_out[0][i].serial, expect_list[k].serial);
            errors++;
          end
          k++;
        end
      end
    end
    drop_expect = 0;
    foreach (sent[i]) begin
      bit done;
      done = 1'b0;
      for (int j = 0; j < done0; j++) if (port_out[0][j].serial == sent[i].serial) done = 1'b1;
      if (!done && sent[i].link == shed_link) drop_expect++;
    end
    foreach (expect_list[i]) begin
      bit done;
      done = 1'b0;
      for (int j = 0; j < done0; j++) if (port_out[0][j].serial == expect_list[i].serial) done = 1'b1;
      if (!done && expect_list[i].link != shed_link) rest.push_back(expect_list[i]);
    end
    wait_out(1, rest.size());
    idle(2000);
    check_port(1, 0, rest, "after the failover");
    if (aborts[0] != 1) begin
      $display("ERROR: port 0 closed %0d frames with tuser, expected 1", aborts[0]);
      errors++;
    end
    if (shed_link >= 0) begin
      checked++;
      if (shed_drops[shed_link] != drop_expect) begin
        $display("ERROR: link %0d dropped %0d frames at the shed, expected %0d", shed_link,
                 shed_drops[shed_link], drop_expect);
        errors++;
      end
      // restore port 0 and run the shed link again
      link_up[0] = 1'b1;
      idle(4);
      gcfg[G_PORT_RESTORE+:2] = 2'b01;
      idle(1);
      gcfg[G_PORT_RESTORE+:2] = 2'b00;
      idle(64);
      begin
        int start_count;
        desc_t again[$];
        start_count = sent.size();
        repeat (12) begin
          queue_desc(shed_link, $urandom_range(0, 31));
          idle(3);
        end
        wait_sent();
        for (int i = start_count; i < sent.size(); i++) again.push_back(sent[i]);
        wait_out(0, done0 + again.size());
        check_port(0, done0, again, "shed link after the restore");
      end
    end
    for (int l = 0; l < LINKS; l++) begin
      for (int p = 0; p < PAGES; p++) begin
        if (page_busy[l][p]) begin
          $display("ERROR: link %0d page %0d never freed", l, p);
          errors++;
        end
      end
    end
  endtask

  // A core reset with frames queued on every link and one on the wire, then
  // a fresh load that must leave in close order.
  task automatic run_reset();
    desc_t expect_list[$];
    for (int l = 0; l < LINKS; l++) set_ports(l, l % 2, 1 - l % 2);
    // Ports enabled through a reset would see their link down in the first
    // cycle and fail, as the register unit never lets them do.
    set_global(2'b00, 4'd0, 4'd0);
    reset_dut();
    set_global(2'b11, 4'd0, 4'd0);
    write_flow_tables();
    tx_tready = 2'b00;
    load_rounds(12, LINKS);
    wait_sent();
    tx_tready = 2'b01;
    while (!(tx_tvalid[0] && mon_in_frame[0])) @(negedge clk);
    tx_tready = 2'b00;
    idle(3);
    set_global(2'b00, 4'd0, 4'd0);
    reset_dut();
    write_flow_tables();
    tx_tready = 2'b11;
    for (int l = 0; l < LINKS; l++) set_ports(l, 1, 0);
    idle(4);
    load_rounds(15, LINKS);
    wait_sent();
    idle(16);
    set_global(2'b10, 4'd0, 4'd0);
    expect_list = sent;
    sort_close(expect_list);
    wait_out(1, expect_list.size());
    check_port(1, 0, expect_list, "after a core reset");
    checked++;
    if (port_out[0].size() != 0) begin
      $display("ERROR: port 0 sent %0d frames after the reset", port_out[0].size());
      errors++;
    end
  endtask

  initial begin
    string mode;
    if (!$value$plusargs("MODE=%s", mode)) mode = "order";
    for (int l = 0; l < LINKS; l++) begin
      shed_drops[l] = 0;
      frees[l] = 0;
    end
    case (mode)
      "order": run_order();
      "failover": run_failover(-1);
      "shed": run_failover(1);
      "reset": run_reset();
      "lone": run_lone();
      default: begin
        $display("ERROR: unknown mode %s", mode);
        errors++;
      end
    endcase
    $display("%0d checks, %0d errors", checked, errors);
    if (errors == 0 && checked > 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

  initial begin
    #(2 * 4 * WATCHDOG);
    $display("ERROR: watchdog");
    $display("FAIL");
    $finish;
  end

endmodule
