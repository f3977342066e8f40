  // STATISTICS, INTERRUPTS, COMMIT AND APB TESTS

  // The clock phases repeat every 87 pclk periods (500 core cycles)
  localparam longint PHASE_PS     = 870000;
  localparam int     PHASE_CYCLES = 500;

  // APB ACCESS WITH ITS WAIT STATES
  // Starts at the current pclk edge and returns at the completing edge, so
  // calls in a row give back-to-back transfers with psel held high
  task automatic apb_xfer(bit write, int addr, bit [31:0] wdata, bit [3:0] strb, output bit [31:0] rdata,
                          output bit err, output int waits, input bit hold = 1'b0);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= 18'(addr);
    pwdata <= write ? wdata : 32'h0;
    pstrb <= write ? strb : 4'h0;
    @(posedge pclk);
    penable <= 1'b1;
    waits = 0;
    @(posedge pclk);
    while (!pready && waits < 1000) begin
      waits++;
      @(posedge pclk);
    end
    if (!pready) fail($sformatf("APB access 0x%05x never completed", addr));
    rdata = prdata;
    err = pslverr;

    // A caller that starts another transfer at once sets hold. Dropping psel
    // here and raising it in the next call at the same edge left psel low
    // under the 5.052 simulator, so that transfer had penable without psel.
    if (!hold) begin
      psel <= 1'b0;
      penable <= 1'b0;
    end
  endtask

  // Next pclk edge with the reference clock phase
  task automatic pclk_align();
    do @(posedge pclk); while ($time % PHASE_PS != 5000);
  endtask

  task automatic expect_reg(int addr, bit [31:0] expected, string name);
    bit [31:0] value;
    rd(addr, value);
    if (value != expected) fail($sformatf("%s reads 0x%08x, expected 0x%08x", name, value, expected));
  endtask

  // Write ones and read back; words that keep bits outside their fields are listed together
  task automatic check_width(int addr, bit [31:0] mask, string name, ref string wide, ref string narrow);
    bit [31:0] value;
    wr(addr, 32'hFFFF_FFFF);
    rd(addr, value);
    if (value & ~mask) wide = {wide, $sformatf(" %s=0x%08x", name, value)};
    if ((value & mask) != mask) narrow = {narrow, $sformatf(" %s=0x%08x", name, value)};
  endtask

  task automatic expect_slverr(bit write, int addr, bit [31:0] data, bit [3:0] strb, string name);
    bit [31:0] value;
    bit err;
    int waits;
    @(posedge pclk);
    apb_xfer(write, addr, data, strb, value, err, waits);
    if (!err) fail($sformatf("%s %s 0x%05x completed without PSLVERR", name, write ? "write" : "read", addr));
    if (value != 0) fail($sformatf("%s %s 0x%05x returned 0x%08x with PSLVERR", name, write ? "write" : "read", addr,
                                   value));
  endtask

  // CRAFTED FRAMES ON THE RX PORTS
  localparam int RX_GOOD = 0;
  localparam int RX_BAD_FCS = 1;
  localparam int RX_TUSER = 2;

  function automatic void push_mac(ref byte unsigned d[$], input bit [47:0] mac);
    for (int i = 0; i < 6; i++) d.push_back(mac[47-8*i-:8]);
  endfunction

  function automatic void rx_inject(int p, byte unsigned body[$], int kind, longint due);
    eth_frame_t f;
    bit [31:0] fcs = crc32(body);
    if (kind == RX_BAD_FCS) fcs ^= 32'h0000_0100;
    f.data = body;
    for (int i = 0; i < 4; i++) f.data.push_back(fcs[8*i+:8]);
    f.due = due;
    f.tuser = kind == RX_TUSER;
    loop_insert(p, f);
  endfunction

  // RoE AxC packet of link l flow f at label HFN, X, addressed as the loop-back sends it
  function automatic void craft_axc(int l, int f, longint seq, int hfn, int x, bit s_bit, output byte unsigned d[$]);
    int nbytes = (cfg[l].nbf * cfg[l].axc_nc[f] + 7) / 8;
    int pad = (24 + nbytes < 60) ? 60 - 24 - nbytes : 0;
    d.delete();
    push_mac(d, cfg[l].lmac);
    push_mac(d, cfg[l].lmac);
    d.push_back(8'(cfg[l].etype >> 8));
    d.push_back(8'(cfg[l].etype));
    d.push_back(8'(cfg[l].axc_pt));
    d.push_back({s_bit, 1'b0, 6'(cfg[l].flow_id[f])});
    d.push_back({cfg[l].flow_ts[f], 7'(seq >> 24)});
    d.push_back(8'(seq >> 16));
    d.push_back(8'(seq >> 8));
    d.push_back(8'(seq));
    d.push_back(8'(hfn));
    d.push_back(8'(x));
    d.push_back(8'h00);
    d.push_back(8'(pad));
    for (int i = 0; i < nbytes; i++) d.push_back(8'($urandom));
    for (int i = 0; i < pad; i++) d.push_back(8'h00);
  endfunction

  // Plain frame of a given length without FCS
  function automatic void craft_plain(bit [47:0] da, bit [47:0] sa, int etype, int nbytes, output byte unsigned d[$]);
    d.delete();
    push_mac(d, da);
    push_mac(d, sa);
    d.push_back(8'(etype >> 8));
    d.push_back(8'(etype));
    while (d.size() < nbytes - 4) d.push_back(8'($urandom));
  endfunction

  // An AxC packet two hyperframes ahead of the reader, so it is dropped as early
  task automatic early_frame(int l, int f, longint seq, output byte unsigned d[$]);
    bit [31:0] egr_hf;
    rd(lbase(l) + L_EGR_HF, egr_hf);
    craft_axc(l, f, seq, (egr_hf % 150 + 2) % 150, 0, 1'b1, d);
  endtask

  // Sequence number that the far end counts as out of order, in any arrival order
  function automatic longint stale_seq(int l, int f);
    return (rx_high[l][f] >= 8) ? rx_high[l][f] - 4 : 0;
  endfunction

  // COMMON CHECKS
  task automatic expect_irq_status(bit [31:0] expected, string when);
    bit [31:0] value;
    rd(R_IRQ_STATUS, value);
    if (value != expected) fail($sformatf("IRQ_STATUS 0x%05x %s, expected 0x%05x", value, when, expected));
  endtask

  // irq follows IRQ_STATUS and IRQ_ENABLE a few core cycles after the access
  task automatic expect_irq(bit level, string when);
    repeat (8) @(posedge clk);
    if (irq !== level) fail($sformatf("irq %b %s, expected %b", irq, when, level));
  endtask

  task automatic expect_status(int l, bit busy, bit refused, int reason, string when);
    bit [31:0] status;
    rd(lbase(l) + L_STATUS, status);
    if (status[0] != busy || status[2] != refused || (refused && status[7:4] != reason)) begin
      fail($sformatf("link %0d STATUS 0x%03x %s, expected BUSY %0d REFUSED %0d REASON %0d", l, status, when, busy, refused,
                     reason));
    end
  endtask

  // APB PROTOCOL, RESET VALUES, ACCESS RULES AND RESETS
  task automatic test_regs_apb();
    /*verilator no_inline_task*/
    bit [31:0] value;
    bit err;
    int waits;
    int min_waits = 1000;
    int max_waits = 0;
    int bad_addr[] = '{'h00018, 'h0003C, 'h00064, 'h000FC, 'h00130, 'h00180, 'h08000, 'h0FFFC,
                       'h1009C, 'h10100, 'h103FC, 'h10A00, 'h11480, 'h11900, 'h12900, 'h13060, 'h13FFC};
    int ro_addr[] = '{'h00000, 'h00004, 'h0000C, 'h00060, 'h00100, 'h0016C, 'h10084, 'h10088, 'h10094, 'h10098,
                      'h12000, 'h12008, 'h13000, 'h1305C};

    // Reset values of the global window
    expect_reg(R_ID, ID_VALUE, "ID");
    expect_reg(R_VERSION, VERSION_VALUE, "VERSION");
    for (int a = 'h008; a <= 'h060; a += 4) begin
      if (a > 'h014 && a < 'h040) continue;
      expect_reg(a, 0, $sformatf("global 0x%03x after reset", a));
    end
    for (int l = 0; l < 4; l++) begin
      expect_reg(lbase(l) + L_STATUS, 0, $sformatf("link %0d STATUS after reset", l));
      expect_reg(lbase(l), 0, $sformatf("link %0d CTRL after reset", l));
      expect_reg(lbase(l) + L_LINK_CNT + 4 * LEV_CMT_REFUSED, 0, $sformatf("link %0d CMT_REFUSED after reset", l));
    end

    // Field widths of the writable global registers
    begin
      int addr[] = '{R_SCRATCH, R_IRQ_ENABLE, R_PORT_CTRL, R_PORT_STALL, R_PORT0_RATE, R_PORT1_RATE, R_SHED,
                     R_BF_CYCLES, R_REORDER};
      bit [31:0] mask[] = '{32'hFFFF_FFFF, 32'h000F_FFFF, 32'h0000_0003, 32'h00FF_FFFF, 32'h0000_FFFF, 32'h0000_FFFF,
                            32'h0000_00FF, 32'h0000_FFFF, 32'h00FF_FFFF};
      string wide = "";
      string narrow = "";
      foreach (addr[i]) begin
        check_width(addr[i], mask[i], $sformatf("0x%03x", addr[i]), wide, narrow);
        if (addr[i] != R_PORT_CTRL) wr(addr[i], 32'h0);
      end
      wr(R_GUARD, 32'hA5A5_0F0F);
      if (wide != "") fail($sformatf("global reserved bits do not read as zero:%s", wide));
      if (narrow != "") fail($sformatf("global fields do not hold ones:%s", narrow));
    end
    expect_reg(R_PORT_STATUS, 0, "PORT_STATUS with both ports enabled");

    // Field widths of the scalar words, pending bank of link 1
    begin
      bit [31:0] mask[32] = '{32'h0000_003F, 32'h0000_1F07, 32'h03FF_00FF, 32'h0000_00FF, 32'hFFFF_07FF, 32'h003F_FFFF,
                              32'hFFFF_FFFF, 32'h0000_FFFF, 32'hFFFF_FFFF, 32'h0000_FFFF, 32'hFFFF_FFFF, 32'h0000_FFFF,
                              32'hFFFF_FFFF, 32'h0000_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'h00FF_0FFF,
                              32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF,
                              32'hFFFF_FFFF, 32'h0000_0FFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF,
                              32'hFFFF_FFFF, 32'hFFFF_FFFF};
      string wide = "";
      string narrow = "";
      for (int w = 0; w < 32; w++) check_width(lbase(1) + 4 * w, mask[w], $sformatf("%0d", w), wide, narrow);
      for (int w = 0; w < 32; w++) wr(lbase(1) + 4 * w, 32'h0);
      if (wide != "") fail($sformatf("scalar word reserved bits do not read as zero:%s", wide));
      if (narrow != "") fail($sformatf("scalar word fields do not hold ones:%s", narrow));
    end

    // Field widths of the table words
    begin
      int addr[] = '{L_MAP + 4 * 255, L_AXC + 16 * 31, L_AXC + 16 * 31 + 4, L_AXC + 16 * 31 + 8, L_AXC + 16 * 31 + 12,
                     L_MASK + 32 * 31 + 28, L_FLOW + 32 * 35, L_FLOW + 32 * 35 + 4, L_FLOW + 32 * 35 + 8,
                     L_FLOW + 32 * 35 + 12, L_FLOW + 32 * 35 + 16, L_FLOW + 32 * 35 + 20, L_FLOW + 32 * 35 + 24,
                     L_RXMAP + 4 * 63};
      bit [31:0] mask[] = '{32'h0000_3FFF, 32'h0FFF_0003, 32'h00FF_0FFF, 32'h0FFF_000F, 32'h0000_003F, 32'hFFFF_FFFF,
                            32'h0001_FFFF, 32'h7FFF_FFFF, 32'hFFFF_FFFF, 32'h0000_FFFF, 32'h0000_FFFF, 32'h07FF_00FF,
                            32'h00FF_1FFF, 32'h0000_013F};
      string wide = "";
      string narrow = "";
      foreach (addr[i]) begin
        check_width(lbase(2) + addr[i], mask[i], $sformatf("0x%04x", addr[i]), wide, narrow);
        wr(lbase(2) + addr[i], 32'h0);
      end
      if (wide != "") fail($sformatf("table word reserved bits do not read as zero:%s", wide));
      if (narrow != "") fail($sformatf("table word fields do not hold ones:%s", narrow));
    end

    // Unlisted addresses, read-only registers, byte writes
    $display("APB: access rules");
    begin
      string missed = "";
      foreach (bad_addr[i]) begin
        for (int write = 0; write < 2; write++) begin
          @(posedge pclk);
          apb_xfer(write, bad_addr[i], 32'h1234_5678, 4'hF, value, err, waits);
          if (!err || value != 0) missed = {missed, $sformatf(" %s 0x%05x", write ? "write" : "read", bad_addr[i])};
        end
      end
      foreach (ro_addr[i]) begin
        @(posedge pclk);
        apb_xfer(1, ro_addr[i], 32'hFFFF_FFFF, 4'hF, value, err, waits);
        if (!err) missed = {missed, $sformatf(" write 0x%05x", ro_addr[i])};
      end
      psel <= 1'b0;
      penable <= 1'b0;
      if (missed != "") fail($sformatf("completed without PSLVERR:%s", missed));
    end
    expect_reg(R_ID, ID_VALUE, "ID after a refused write");
    wr(R_SCRATCH, 32'h1357_9BDF);
    expect_slverr(1, R_SCRATCH, 32'hFFFF_FFFF, 4'h1, "byte");
    expect_slverr(1, R_SCRATCH, 32'hFFFF_FFFF, 4'h7, "byte");
    expect_slverr(1, lbase(0) + L_MAP, 32'hFFFF_FFFF, 4'hC, "byte");
    expect_reg(R_SCRATCH, 32'h1357_9BDF, "SCRATCH after byte writes");
    expect_reg(lbase(0) + L_MAP, 0, "MAP entry after a byte write");
    @(posedge pclk);
    apb_xfer(0, lbase(3) + L_COMMIT, 0, 4'h0, value, err, waits);
    if (err || value != 0) fail($sformatf("COMMIT read 0x%08x, PSLVERR %0d", value, err));
    for (int f = 0; f < 36; f += 7) begin
      for (int c = 10; c < 16; c++) expect_reg(lbase(0) + L_FLOW_CNT + 64 * f + 4 * c, 0, "unused flow counter code");
    end

    // pprot is not checked
    pprot = 3'b111;
    wr(R_SCRATCH, 32'h0BAD_F00D);
    expect_reg(R_SCRATCH, 32'h0BAD_F00D, "SCRATCH written with pprot 7");
    pprot = 3'b000;

    // Wait states and back-to-back transfers
    $display("APB: back-to-back transfers");
    @(posedge pclk);
    begin
      string wrong = "";
      for (int i = 0; i < 6; i++) begin
        bit [31:0] data = 32'h5A00_0000 | i;
        apb_xfer(1, (i % 2) ? R_SCRATCH : R_IRQ_ENABLE, data, 4'hF, value, err, waits, 1'b1);
        if (err || waits >= 1000) wrong = {wrong, $sformatf(" write%0d", i)};
        min_waits = (waits < min_waits) ? waits : min_waits;
        max_waits = (waits > max_waits) ? waits : max_waits;
        apb_xfer(0, (i % 2) ? R_SCRATCH : R_IRQ_ENABLE, 0, 4'h0, value, err, waits, 1'b1);
        if (err || value != ((i % 2) ? data : (data & 32'h000F_FFFF))) wrong = {wrong, $sformatf(" read%0d=0x%08x", i, value)};
        min_waits = (waits < min_waits) ? waits : min_waits;
        max_waits = (waits > max_waits) ? waits : max_waits;
        apb_xfer(0, 'h00018, 0, 4'h0, value, err, waits, 1'b1);
        if (!err || value != 0) wrong = {wrong, $sformatf(" unlisted%0d", i)};
        apb_xfer(0, R_ID, 0, 4'h0, value, err, waits, 1'b1);
        if (err || value != ID_VALUE) wrong = {wrong, $sformatf(" id%0d=0x%08x", i, value)};
      end
      if (wrong != "") fail($sformatf("back-to-back transfers wrong or hung:%s", wrong));
    end
    psel <= 1'b0;
    penable <= 1'b0;
    $display("APB wait states per access: %0d to %0d", min_waits, max_waits);

    // Longer runs: plain reads, and transfers after a refused one
    begin
      int run_addr[] = '{R_SCRATCH, R_SCRATCH, R_SCRATCH, R_SCRATCH, R_SCRATCH, R_SCRATCH, 'h00018, R_ID, R_SCRATCH, R_ID,
                         R_SCRATCH};
      bit run_write[] = '{0, 0, 0, 0, 0, 0, 0, 0, 1, 0, 0};
      string hung = "";
      repeat (2) @(posedge pclk);
      foreach (run_addr[i]) begin
        apb_xfer(run_write[i], run_addr[i], 32'h0800_0000 | i, 4'hF, value, err, waits, 1'b1);
        if (waits >= 1000) hung = {hung, $sformatf(" %0d", i)};
      end
      psel <= 1'b0;
      penable <= 1'b0;
      $display("APB run of %0d transfers (six reads, refused read, read, write, read, read): hung at%s", run_addr.size(),
               (hung == "") ? " none" : hung);
      if (hung != "") fail($sformatf("back-to-back run hung at transfers%s", hung));
    end

    // Each pair of directions once, back to back after an idle cycle
    for (int pair = 0; pair < 4; pair++) begin
      bit first_write = pair[1];
      bit second_write = pair[0];
      int first_waits;
      repeat (2) @(posedge pclk);
      apb_xfer(first_write, R_SCRATCH, 32'h0600_0000 | pair, 4'hF, value, err, first_waits, 1'b1);
      apb_xfer(second_write, R_SCRATCH, 32'h0700_0000 | pair, 4'hF, value, err, waits);
      psel <= 1'b0;
      penable <= 1'b0;
      $display("APB pair %s then %s: %0d and %0d wait states", first_write ? "write" : "read", second_write ? "write" : "read",
               first_waits, waits);
      if (first_waits >= 1000 || waits >= 1000) fail($sformatf("APB %s after %s back to back did not complete",
                                                               second_write ? "write" : "read", first_write ? "write" : "read"));
    end
    wr(R_IRQ_ENABLE, 32'h0);

    regs_core_reset_steps();
    regs_apb_reset_steps();
  endtask

  task automatic regs_core_reset_steps();
    bit [31:0] value;
    bit err;
    int waits;
    longint release_cycle;
    longint first_ok = -1;
    longint last_refused = -1;

    // Accesses while the core is in reset complete in their first access cycle
    $display("APB: core reset");
    wr(R_SCRATCH, 32'h1234_0001);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (10) @(posedge clk);
    @(posedge pclk);
    apb_xfer(0, R_ID, 0, 4'h0, value, err, waits);
    if (!err || value != 0 || waits != 0) fail($sformatf("read in core reset: data 0x%08x PSLVERR %0d waits %0d", value, err, waits));
    apb_xfer(1, R_SCRATCH, 32'hFFFF_FFFF, 4'hF, value, err, waits);
    if (!err || waits != 0) fail($sformatf("write in core reset: PSLVERR %0d waits %0d", err, waits));

    // First access in the first cycle after the core reset ends, then the counter clear
    @(posedge clk);
    rst_n <= 1'b1;
    release_cycle = longint'(cycle) + 1;
    repeat (2) @(posedge clk);
    @(posedge pclk);
    apb_xfer(0, R_ID, 0, 4'h0, value, err, waits);
    if (!err || value != 0) fail($sformatf("first access after core reset: data 0x%08x PSLVERR %0d", value, err));
    while (longint'(cycle) < release_cycle + 6000 && first_ok < 0) begin
      psel <= 1'b0;
      penable <= 1'b0;
      @(posedge pclk);
      apb_xfer(0, R_ID, 0, 4'h0, value, err, waits);
      if (err) begin
        if (value != 0) fail("refused access during the counter clear returned data");
        last_refused = longint'(cycle) - release_cycle;
      end else begin
        first_ok = longint'(cycle) - release_cycle;
        if (value != ID_VALUE) fail($sformatf("first accepted ID read 0x%08x", value));
      end
    end
    psel <= 1'b0;
    penable <= 1'b0;
    $display("core reset: last refused access completed %0d cycles after release, first accepted at %0d", last_refused,
             first_ok);
    if (first_ok < 0) fail("the core refused accesses for 6000 cycles after reset");
    else if (first_ok < 4096 || first_ok > 4096 + 200) fail($sformatf("counter clear took %0d cycles, expected 4096", first_ok));
    expect_reg(R_SCRATCH, 0, "SCRATCH after core reset");

    // An access waiting for the core when the core reset asserts
    wr(R_SCRATCH, 32'h1234_0002);
    @(posedge pclk);
    fork
      apb_xfer(0, R_SCRATCH, 0, 4'h0, value, err, waits);
      begin
        @(posedge pclk);
        @(posedge clk);
        @(posedge clk);
        rst_n <= 1'b0;
      end
    join
    psel <= 1'b0;
    penable <= 1'b0;
    $display("access cut by core reset: %0d wait states, PSLVERR %0d, data 0x%08x", waits, err, value);
    if (!err || value != 0) fail($sformatf("access cut by core reset: data 0x%08x PSLVERR %0d", value, err));
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
    wait_core_ready();
    expect_reg(R_SCRATCH, 0, "SCRATCH after the second core reset");
  endtask

  task automatic regs_apb_reset_steps();
    bit [31:0] value;
    bit err;
    int waits;
    bit cut = 0;

    // APB reset alone keeps the core registers; first access right after it
    $display("APB: APB reset");
    wr(R_SCRATCH, 32'hC0DE_0001);
    wr(R_IRQ_ENABLE, 32'h0000_0F00);
    @(posedge pclk);
    presetn <= 1'b0;
    repeat (3) @(posedge pclk);
    presetn <= 1'b1;
    @(posedge pclk);
    apb_xfer(0, R_SCRATCH, 0, 4'h0, value, err, waits);
    psel <= 1'b0;
    penable <= 1'b0;
    if (err || value != 32'hC0DE_0001) fail($sformatf("first read after APB reset: 0x%08x PSLVERR %0d", value, err));
    expect_reg(R_IRQ_ENABLE, 32'h0000_0F00, "IRQ_ENABLE after APB reset");

    // A write in the first cycle after the APB reset ends
    @(posedge pclk);
    presetn <= 1'b0;
    repeat (3) @(posedge pclk);
    presetn <= 1'b1;
    @(posedge pclk);
    apb_xfer(1, R_SCRATCH, 32'hC0DE_0002, 4'hF, value, err, waits);
    psel <= 1'b0;
    penable <= 1'b0;
    if (err) fail("first write after APB reset refused");
    expect_reg(R_SCRATCH, 32'hC0DE_0002, "SCRATCH written right after APB reset");

    // A read cut by the APB reset must not answer the next access
    @(posedge pclk);
    fork
      apb_xfer(0, R_ID, 0, 4'h0, value, err, waits);
      begin
        @(posedge pclk);
        @(posedge pclk);
        presetn <= 1'b0;
        psel <= 1'b0;
        penable <= 1'b0;
        cut = 1;
      end
    join_any
    disable fork;

    // With this task out of line, Verilator 5.052 did not apply the reset
    // from the branch, which ends before disable fork, so it is asserted again
    // here in the same time step.
    if (cut) presetn <= 1'b0;
    psel <= 1'b0;
    penable <= 1'b0;
    repeat (3) @(posedge pclk);
    presetn <= 1'b1;
    @(posedge pclk);
    apb_xfer(0, R_SCRATCH, 0, 4'h0, value, err, waits);
    psel <= 1'b0;
    penable <= 1'b0;
    if (err || value != 32'hC0DE_0002) fail($sformatf("read after a cut read returned 0x%08x PSLVERR %0d", value, err));
    wr(R_IRQ_ENABLE, 32'h0);
  endtask

  // INTERRUPTS
  function automatic void fast_link(int l);
    cfg[l].default_map();
    cfg[l].delay = delay_cycles(32);
    axc_flow(l, 0, 32, 0, 0, 0, 1);
  endfunction

  // Bad-FCS frame on a port, counted as RX_CRC
  function automatic void crc_error_frame(int p, longint due);
    byte unsigned d[$];
    craft_plain(48'h02_EE_00_00_00_01, 48'h02_EE_00_00_00_02, 'h0800, 64, d);
    rx_inject(p, d, RX_BAD_FCS, due);
  endfunction

  task automatic wait_irq(bit level, int limit, output longint at);
    at = -1;
    for (int i = 0; i < limit; i++) begin
      @(posedge clk);
      if (irq === level) begin
        at = longint'(cycle);
        return;
      end
    end
  endtask

  task automatic test_regs_irq();
    /*verilator no_inline_task*/
    bit [31:0] value;
    bit [31:0] expected;
    byte unsigned d[$];
    longint at;
    int early_sent = 0;
    bf_period_milli = 40000;
    fast_link(0);
    cfg[0].flow_en[35] = 1;
    cfg[0].flow_id[35] = 35;
    global_setup();
    start_link(0, 0, 0);
    run_hyperframes(0, 2);

    // Commit done, masked and then enabled
    expect_irq_status(32'h100, "after the first commit");
    expect_irq(0, "with every cause masked");
    wr(R_IRQ_ENABLE, 32'h100);
    expect_irq(1, "with COMMIT_DONE enabled");
    wr(R_IRQ_ENABLE, 32'h000);
    expect_irq(0, "with COMMIT_DONE masked again");
    wr(R_IRQ_STATUS, 32'hFFFF_FEFF);
    expect_irq_status(32'h100, "after clearing the other bits");
    wr(R_IRQ_STATUS, 32'h100);
    expect_irq_status(0, "after clearing COMMIT_DONE");

    // Refused commit, which sets no LINK_ERR
    wr(lbase(0) + 4, 32'h0000_0007);
    wr(lbase(0) + L_COMMIT, 32'h8000_0000);
    expect_status(0, 0, 1, REF_FORMAT, "after a commit with T/8 = 0");
    expect_link_counter(0, LEV_CMT_REFUSED, 1, "CMT_REFUSED");
    expect_irq_status(32'h10, "after a refused commit");
    wr(lbase(0) + 4, 32'(cfg[0].beat_bytes - 1) | (cfg[0].cwb << 8));
    wr(R_IRQ_ENABLE, 32'h10);
    expect_irq(1, "with COMMIT_REF pending and enabled");
    wr(R_IRQ_STATUS, 32'h10);
    expect_irq(0, "after clearing COMMIT_REF");
    wr(R_IRQ_ENABLE, 32'h0);

    // Link error from a fast C&M frame marked with fci_error
    fcm_send_bad(0, 48'h02_BB_00_00_00_01, cfg[0].fsa, 80);
    repeat (1000) @(posedge clk);
    expect_link_counter(0, LEV_FCI_ERROR, 1, "FCI_ERROR");
    expect_irq_status(32'h1, "after a fast C&M error");
    wr(R_IRQ_STATUS, 32'h1);

    // Port error and failover on port 1, enabled before the event
    wr(R_IRQ_ENABLE, 32'h2000);
    crc_error_frame(1, longint'(cycle));
    wait_irq(1, 2000, at);
    if (at < 0) fail("irq did not rise for RX_CRC on port 1");
    expect_irq_status(32'h2000, "after a CRC error on port 1");
    expect_port_counter(1, PEV_RX_CRC, 1, "RX_CRC");
    wr(R_IRQ_STATUS, 32'h2000);
    expect_irq(0, "after clearing PORT_ERR");
    wr(R_IRQ_ENABLE, 32'h0);
    eth_link_up[1] <= 1'b0;
    repeat (200) @(posedge clk);
    expect_irq_status(32'h8000, "after port 1 lost its link");
    expect_port_counter(1, PEV_FAILOVER, 1, "FAILOVER");
    rd(R_PORT_STATUS, value);
    if (value[1:0] != 2'b10) fail($sformatf("PORT_STATUS 0x%02x with port 1 down", value));
    eth_link_up[1] <= 1'b1;
    repeat (20) @(posedge clk);
    wr(R_PORT_CTRL, 32'h3 | (1 << 3));
    rd(R_PORT_STATUS, value);
    if (value[1:0] != 2'b00) fail($sformatf("PORT_STATUS 0x%02x after restoring port 1", value));
    rd(R_PORT_CTRL, value);
    if (value != 32'h3) fail($sformatf("PORT_CTRL 0x%08x after a restore", value));
    wr(R_IRQ_STATUS, 32'h8000);

    // Flow error from an early packet
    early_frame(0, 0, stale_seq(0, 0), d);
    rx_inject(1, d, RX_GOOD, longint'(cycle));
    early_sent++;
    repeat (1000) @(posedge clk);
    expect_irq_status(32'h10000, "after an early packet");
    wr(R_IRQ_ENABLE, 32'h10000);
    expect_irq(1, "with FLOW_ERR enabled");
    wr(R_IRQ_STATUS, 32'h10000);
    expect_irq(0, "after clearing FLOW_ERR");
    wr(R_IRQ_ENABLE, 32'h0);

    regs_irq_latency(early_sent);
    regs_clear_meets_event();
    regs_read_meets_count(early_sent);

    freeze_far_end();
    check_link(0, 256);
    expect_flow_counter(0, 0, FEV_EARLY, early_sent, "EARLY");
    expect_flow_counter(0, 0, FEV_LATE, 0, "LATE");
    expect_flow_counter(0, 0, FEV_DUP, 0, "DUP");
    expect_flow_counter(0, 0, FEV_ALIGN, 0, "ALIGN");
    expect_flow_counter(0, 0, FEV_LOST, 0, "LOST");
    expect_flow_counter(0, 0, FEV_SEQ_GAP, exp_gap[0][0], "SEQ_GAP");
    expect_flow_counter(0, 0, FEV_OOO, exp_ooo[0][0], "OOO");
    expect_flow_counter(0, 0, FEV_RX_PKTS, rx_all_pkts[0][0], "RX_PKTS");
    expect_flow_counter(0, 0, FEV_TX_PKTS, mdl_pkts[0][0], "TX_PKTS");
  endtask

  // EVENT TO IRQ PER CAUSE
  localparam int IRQ_FRAME_BOUND  = 64;    // after the last beat or byte of the frame
  localparam int IRQ_PORT_BOUND   = 64;    // after eth_link_up falls
  localparam int IRQ_PACKET_BOUND = 200;   // after the last beat of a packet up to 256 bytes
  localparam int IRQ_COMMIT_BOUND = 16;    // after the COMMIT write of an idle link completes

  task automatic wait_rx_last(int p, int limit, output longint at);
    at = -1;
    for (int i = 0; i < limit && at < 0; i++) begin
      @(posedge clk);
      if (rx_tvalid[p] && rx_tready[p] && rx_tlast[p]) at = longint'(cycle);
    end
  endtask

  task automatic wait_fci_last(int l, int limit, output longint at);
    at = -1;
    for (int i = 0; i < limit && at < 0; i++) begin
      @(posedge clk);
      if (fci_valid[l] && fci_last[l]) at = longint'(cycle);
    end
  endtask

  // Checks one measured latency, the status bit behind it and the W1C clear
  task automatic irq_latency_check(string name, int index, longint from, longint rise, int bound);
    if (from < 0 || rise < 0) begin
      fail($sformatf("irq latency of %s not measured (event at %0d, irq at %0d)", name, from, rise));
      return;
    end
    $display("irq: %s, %0d cycles to irq, IRQ_STATUS[%0d] %0d cycles", name, rise - from, index, rise - from - 1);
    if (rise <= from || rise - from > bound) fail($sformatf("irq %0d cycles after %s, bound %0d", rise - from, name, bound));
    irq_clear_check(name, index);
  endtask

  task automatic irq_clear_check(string name, int index);
    bit [31:0] value;
    rd(R_IRQ_STATUS, value);
    if (value != (32'h1 << index)) fail($sformatf("IRQ_STATUS 0x%05x after %s", value, name));
    wr(R_IRQ_STATUS, 32'h1 << index);
    if (irq !== 1'b0) fail($sformatf("irq still high when the W1C write of %s completed", name));
  endtask

  task automatic regs_irq_latency(ref int early_sent);
    longint from;
    longint rise;
    bit [31:0] value;
    byte unsigned d[$];
    wr(R_IRQ_STATUS, 32'h000F_FFFF);
    wr(R_IRQ_ENABLE, 32'h000F_FFFF);
    if (irq !== 1'b0) fail("irq high with nothing pending");

    // PORT_ERR
    crc_error_frame(1, longint'(cycle) + 10);
    fork
      wait_rx_last(1, 3000, from);
      wait_irq(1, 3000, rise);
    join
    irq_latency_check("RX_CRC on port 1", IRQ_PORT_ERR + 1, from, rise, IRQ_FRAME_BOUND);

    // LINK_ERR
    fcm_send_bad(0, 48'h02_BB_00_00_00_01, cfg[0].fsa, 80);
    fork
      wait_fci_last(0, 5000, from);
      wait_irq(1, 5000, rise);
    join
    irq_latency_check("fci_error on link 0", IRQ_LINK_ERR, from, rise, IRQ_FRAME_BOUND);

    // FLOW_ERR
    early_frame(0, 0, stale_seq(0, 0), d);
    rx_inject(1, d, RX_GOOD, longint'(cycle) + 10);
    early_sent++;
    fork
      wait_rx_last(1, 3000, from);
      wait_irq(1, 3000, rise);
    join
    irq_latency_check("EARLY packet of link 0", IRQ_FLOW_ERR, from, rise, IRQ_PACKET_BOUND);

    // FAILOVER
    @(posedge clk);
    eth_link_up[1] <= 1'b0;
    from = longint'(cycle) + 1;
    wait_irq(1, 3000, rise);
    irq_latency_check("eth_link_up low on port 1", IRQ_FAILOVER + 1, from, rise, IRQ_PORT_BOUND);
    eth_link_up[1] <= 1'b1;
    repeat (20) @(posedge clk);
    wr(R_PORT_CTRL, 32'h3 | (1 << 3));
    rd(R_PORT_STATUS, value);
    if (value[1:0] != 2'b00) fail($sformatf("PORT_STATUS 0x%02x after restoring port 1 again", value));

    // COMMIT_REF is set before the refused write completes
    wr(lbase(0) + 4, 32'h0000_0007);
    wr(lbase(0) + L_COMMIT, 32'h8000_0000);
    if (irq !== 1'b1) fail("irq low when the refused COMMIT write completed");
    wr(lbase(0) + 4, 32'(cfg[0].beat_bytes - 1) | (cfg[0].cwb << 8));
    irq_clear_check("a refused commit of link 0", IRQ_COMMIT_REF);

    // COMMIT_DONE of an idle link
    wr(lbase(2) + L_COMMIT, 32'h8000_0000);
    from = longint'(cycle);
    if (irq === 1'b1) rise = from + 1;
    else wait_irq(1, 200, rise);
    irq_latency_check("commit of idle link 2", IRQ_COMMIT_DONE + 2, from, rise, IRQ_COMMIT_BOUND);

    wr(R_IRQ_ENABLE, 32'h0);
  endtask

  // Core cycles from an aligned pclk edge or a frame's first beat to the irq output
  int irq_event_latency;
  int irq_clear_latency;

  // An event in the cycle of its W1C clear must win: sweep the event around the clear
  task automatic regs_clear_meets_event();
    longint start;
    longint rise;
    longint fall;
    int event_latency;
    int clear_latency;
    bit [31:0] value;
    bit err;
    int waits;
    int same_cycle = 0;

    // Event latency to irq, and W1C latency to irq, both from an aligned pclk edge
    wr(R_IRQ_ENABLE, 32'h2000);
    pclk_align();
    start = longint'(cycle);
    crc_error_frame(1, start + 40);
    wait_irq(1, 2000, rise);
    event_latency = int'(rise - start - 40);
    pclk_align();
    start = longint'(cycle);
    fork
      apb_xfer(1, R_IRQ_STATUS, 32'h2000, 4'hF, value, err, waits);
      wait_irq(0, 2000, fall);
    join
    psel <= 1'b0;
    penable <= 1'b0;
    clear_latency = int'(fall - start);
    $display("irq: RX_CRC to irq %0d cycles, W1C to irq %0d cycles", event_latency, clear_latency);
    if (rise < 0 || fall < 0) begin
      fail("irq latencies could not be measured");
      return;
    end
    irq_event_latency = event_latency;
    irq_clear_latency = clear_latency;

    for (int k = -3; k <= 3; k++) begin
      bit went_low = 0;
      bit final_level;
      crc_error_frame(1, longint'(cycle));
      wait_irq(1, 2000, rise);
      pclk_align();
      start = longint'(cycle) + PHASE_CYCLES;
      crc_error_frame(1, start + clear_latency - event_latency + k);
      pclk_align();
      if (longint'(cycle) != start) fail($sformatf("pclk phase drifted: %0d against %0d", cycle, start));
      fork
        apb_xfer(1, R_IRQ_STATUS, 32'h2000, 4'hF, value, err, waits);
        for (int i = 0; i < clear_latency + event_latency + 20; i++) begin
          @(posedge clk);
          if (irq !== 1'b1) went_low = 1;
        end
      join
      psel <= 1'b0;
      penable <= 1'b0;
      final_level = irq;
      $display("irq: event %0d cycles from the clear, irq %s, ends %b", k, went_low ? "fell" : "stayed high", final_level);
      if (k < 0 && (final_level || !went_low)) fail($sformatf("event %0d cycles before its clear survived it", -k));
      if (k == 0 && (!final_level || went_low)) fail("an event in the cycle of its W1C clear was lost");
      if (k > 0 && (!final_level || !went_low)) fail($sformatf("event %0d cycles after its clear not seen alone", k));
      if (k == 0 && final_level && !went_low) same_cycle = 1;
      wr(R_IRQ_STATUS, 32'h2000);
    end
    wr(R_IRQ_ENABLE, 32'h0);
    $display("irq: event in the clear cycle %s", same_cycle ? "kept" : "lost");
  endtask

  // A counter read meeting an increment returns the old or the new value, and keeps the increment
  task automatic regs_read_meets_count(ref int early_sent);
    bit [31:0] value;
    bit err;
    int waits;
    longint start;
    int crc_total;
    int seen_old = 0;
    int seen_new = 0;
    int flow_old = 0;
    int flow_new = 0;
    byte unsigned d[$];
    int flow_addr = lbase(0) + L_FLOW_CNT + 64 * 0 + 4 * FEV_EARLY;
    int crc_addr = A_PORT_CNT + 'h40 + 4 * PEV_RX_CRC;
    longint rise;
    int flow_latency;

    // Port counter in registers, events centred on the cycle a W1C write takes effect
    port_counter(1, PEV_RX_CRC, value);
    crc_total = value;
    for (int k = -12; k <= 12; k++) begin
      pclk_align();
      start = longint'(cycle) + PHASE_CYCLES;
      crc_error_frame(1, start + irq_clear_latency - irq_event_latency + k);
      pclk_align();
      apb_xfer(0, crc_addr, 0, 4'h0, value, err, waits);
      psel <= 1'b0;
      penable <= 1'b0;
      if (value == crc_total) seen_old++;
      else if (value == crc_total + 1) seen_new++;
      else fail($sformatf("RX_CRC read %0d meeting event %0d of %0d", value, k, crc_total + 1));
      crc_total++;
      repeat (300) @(posedge clk);
    end
    expect_port_counter(1, PEV_RX_CRC, crc_total, "RX_CRC after the sweep");
    $display("RX_CRC reads around the increment: %0d old, %0d new", seen_old, seen_new);
    if (seen_old == 0 || seen_new == 0) fail("the read sweep did not cross the RX_CRC increment");

    // Flow counter in the RAM pipeline, latency taken from the FLOW_ERR interrupt
    wr(R_IRQ_STATUS, 32'h10000);
    wr(R_IRQ_ENABLE, 32'h10000);
    early_frame(0, 0, stale_seq(0, 0), d);
    start = longint'(cycle) + 20;
    rx_inject(1, d, RX_GOOD, start);
    early_sent++;
    wait_irq(1, 3000, rise);
    flow_latency = int'(rise - start);
    $display("EARLY to irq %0d cycles", flow_latency);
    wr(R_IRQ_ENABLE, 32'h0);
    for (int k = -16; k <= 16; k += 2) begin
      early_frame(0, 0, stale_seq(0, 0), d);
      pclk_align();
      start = longint'(cycle) + PHASE_CYCLES;
      rx_inject(1, d, RX_GOOD, start + irq_clear_latency - flow_latency + k);
      pclk_align();
      apb_xfer(0, flow_addr, 0, 4'h0, value, err, waits);
      psel <= 1'b0;
      penable <= 1'b0;
      if (value == early_sent) flow_old++;
      else if (value == early_sent + 1) flow_new++;
      else fail($sformatf("EARLY read %0d meeting event %0d of %0d", value, k, early_sent + 1));
      early_sent++;
      repeat (300) @(posedge clk);
    end
    $display("EARLY reads around the increment: %0d old, %0d new", flow_old, flow_new);
    if (flow_old == 0 || flow_new == 0) fail("the read sweep did not cross the EARLY increment");

    start = longint'(cycle) + 20;
    for (int i = 0; i < 8; i++) begin
      for (int p = 0; p < 2; p++) begin
        early_frame(0, 0, stale_seq(0, 0), d);
        rx_inject(p, d, RX_GOOD, start);
        early_sent++;
      end
    end
    for (int i = 0; i < 40; i++) begin
      rd(flow_addr, value);
      rd(lbase(0) + L_FLOW_CNT + 4 * FEV_RX_PKTS, value);
    end
    repeat (500) @(posedge clk);
    expect_flow_counter(0, 0, FEV_EARLY, early_sent, "EARLY after the burst");
  endtask

  // FLOW COUNTERS UNDER LOSS, REPEATS, REORDERING AND FORGED HEADERS
  task automatic test_regs_cnt_flow();
    /*verilator no_inline_task*/
    bit [31:0] value;
    bit [31:0] again;
    bf_period_milli = 40000;
    fast_link(0);
    axc_flow(0, 1, 24, 32, 0, 1, 2);
    mark_gone_on_drop = 1;
    rules.push_back('{1, 20, IMP_DROP, 0});
    rules.push_back('{1, 30, IMP_DUP, 0});
    rules.push_back('{1, 40, IMP_LOSE_LATE, 4000});
    rules.push_back('{1, 50, IMP_EARLY_COPY, 0});
    rules.push_back('{1, 60, IMP_LATE_COPY, 0});
    rules.push_back('{1, 70, IMP_FLIP_S, 0});
    rules.push_back('{2, 256 + 8 * 75, IMP_FLIP_S, 0});
    rules.push_back('{2, 256 + 8 * 85, IMP_DUP, 0});
    global_setup();
    start_link(0, 0, 0);
    run_hyperframes(0, 5);
    freeze_far_end();
    check_link(0, 768);

    // Flow 0, T=0
    expect_flow_counter(0, 0, FEV_TX_PKTS, mdl_pkts[0][0], "TX_PKTS");
    expect_flow_counter(0, 0, FEV_TX_DROP, 0, "TX_DROP");
    expect_flow_counter(0, 0, FEV_RX_PKTS, rx_all_pkts[0][0], "RX_PKTS");
    expect_flow_counter(0, 0, FEV_SEQ_GAP, exp_gap[0][0], "SEQ_GAP");
    expect_flow_counter(0, 0, FEV_OOO, exp_ooo[0][0], "OOO");
    expect_flow_counter(0, 0, FEV_DUP, 1, "DUP");
    expect_flow_counter(0, 0, FEV_LATE, 2, "LATE");
    expect_flow_counter(0, 0, FEV_EARLY, 1, "EARLY");
    expect_flow_counter(0, 0, FEV_LOST, 2 * cfg[0].nbf, "LOST");
    expect_flow_counter(0, 0, FEV_ALIGN, 1, "ALIGN");
    $display("flow 0: %0d sent, %0d arrivals, %0d gaps and %0d out of order expected", mdl_pkts[0][0], rx_all_pkts[0][0],
             exp_gap[0][0], exp_ooo[0][0]);

    // Flow 1, T=1
    expect_flow_counter(0, 1, FEV_TX_PKTS, mdl_pkts[0][1], "TX_PKTS");
    expect_flow_counter(0, 1, FEV_RX_PKTS, rx_all_pkts[0][1], "RX_PKTS");
    expect_flow_counter(0, 1, FEV_SEQ_GAP, 0, "SEQ_GAP");
    expect_flow_counter(0, 1, FEV_OOO, 0, "OOO");
    expect_flow_counter(0, 1, FEV_DUP, 1, "DUP");
    expect_flow_counter(0, 1, FEV_LATE, 0, "LATE");
    expect_flow_counter(0, 1, FEV_EARLY, 0, "EARLY");
    expect_flow_counter(0, 1, FEV_LOST, 0, "LOST");
    expect_flow_counter(0, 1, FEV_ALIGN, 1, "ALIGN");
    for (int c = 10; c < 16; c++) expect_flow_counter(0, 0, c, 0, "unused code");

    // Port counters of the loop-back traffic
    expect_port_counter(0, PEV_TX_FRAMES, tx_frames[0], "TX_FRAMES");
    expect_port_counter(0, PEV_TX_BYTES, tx_bytes[0], "TX_BYTES");
    expect_port_counter(0, PEV_RX_FRAMES, rx_frames_in[0], "RX_FRAMES");
    expect_port_counter(0, PEV_RX_BYTES, rx_bytes_in[0], "RX_BYTES");
    for (int i = 0; i < 12; i++) expect_port_counter(1, i, 0, "idle port");
    for (int i = 2; i < 7; i++) expect_port_counter(0, i, 0, "receive error");
    expect_irq_status(32'h10100, "after the impaired run");

    // Counters are not cleared by reads or writes
    flow_counter(0, 0, FEV_TX_PKTS, value);
    expect_slverr(1, lbase(0) + L_FLOW_CNT, 0, 4'hF, "flow counter");
    expect_slverr(1, A_PORT_CNT, 0, 4'hF, "port counter");
    flow_counter(0, 0, FEV_TX_PKTS, again);
    if (again != value) fail($sformatf("TX_PKTS %0d after a read and a write, first read %0d", again, value));
  endtask

  // LINK AND PORT EVENT COUNTERS
  task automatic test_regs_cnt_link();
    /*verilator no_inline_task*/
    byte unsigned d[$];
    bit [31:0] value;
    int drops;
    bf_period_milli = 40000;

    // Link 0: slow C&M faults, fast C&M policed toward Ethernet
    fast_link(0);
    wide_scm_map(0);
    scm_flow(0, 0);
    scm_random[0] = 0;
    cfg[0].scm_max = 128;
    cfg[0].flow_en[35] = 1;
    cfg[0].flow_id[35] = 35;
    cfg[0].fcm_rate = 0;
    cfg[0].fcm_burst = 0;
    cfg[0].fcm_rate_egr = 'hFFFF;
    cfg[0].fcm_burst_egr = 'hFFFF;

    // Link 1: fast C&M policed toward the framer, one frame with fci_error
    fast_link(1);
    cfg[1].port_pri = 1;
    cfg[1].port_bak = 0;
    cfg[1].flow_en[35] = 1;
    cfg[1].flow_id[35] = 35;
    cfg[1].fcm_rate_egr = 0;
    cfg[1].fcm_burst_egr = 0;

    // Link 2: ingress only, for a framer sideband fault
    cfg[2].default_map();
    cfg[2].egr_en = 0;
    cfg[2].port_pri = 1;
    cfg[2].port_bak = 0;

    global_setup();
    for (int l = 0; l < 3; l++) configure_link(l, 0, 0);
    for (int l = 0; l < 3; l++) start_framer(l, 0, 0);
    eg_run[2] = 0;
    run_hyperframes(0, 1);

    scm_enable[0] = 1;
    scm_send(0, 30 * 8);
    scm_send_faulty(0, 20 * 8, SCM_BAD_FCS);
    scm_send(0, 35 * 8 + 5);
    scm_send_faulty(0, 30 * 8, SCM_ABORT);

    // These two fail after their first segment was sent, so each ends with E
    // and abort, and the far end drops both as complete aborted frames.
    scm_send_faulty(0, 200 * 8, SCM_ABORT);
    scm_send_faulty(0, 0, SCM_LONG);
    scm_send_faulty(0, 150 * 8, SCM_LONG);
    scm_send(0, 25 * 8);
    for (int i = 0; i < 3; i++) begin
      fcm_send(0, 48'h02_BB_00_00_00_01, cfg[0].fsa, 100);
      void'(fcm_expect[0].pop_back());
      fcm_send(1, 48'h02_BB_00_00_00_01, cfg[1].fsa, 100);
    end
    fcm_send_bad(1, 48'h02_BB_00_00_00_01, cfg[1].fsa, 70);
    fr_glitch[2] = 1;

    // Receive faults on port 1
    craft_plain(48'h02_EE_00_00_00_01, 48'h02_EE_00_00_00_02, 'h0800, 100, d);
    rx_inject(1, d, RX_BAD_FCS, longint'(cycle));
    rx_inject(1, d, RX_TUSER, longint'(cycle) + 1);
    rx_inject(1, d, RX_GOOD, longint'(cycle) + 2);
    craft_axc(0, 0, 0, 0, 0, 1, d);
    d[14] = 8'h40 | 8'(cfg[0].axc_pt);
    rx_inject(1, d, RX_GOOD, longint'(cycle) + 3);
    craft_axc(0, 0, 0, 0, 0, 1, d);
    d[15] = 8'h80 | 8'd40;
    rx_inject(1, d, RX_GOOD, longint'(cycle) + 4);
    craft_axc(0, 0, 0, 0, 0, 1, d);
    d[14] = 8'h05;
    rx_inject(1, d, RX_GOOD, longint'(cycle) + 5);
    run_hyperframes(0, 3);
    craft_plain(48'h02_EE_00_00_00_01, 48'h02_EE_00_00_00_02, 'h0800, 1600, d);
    rx_inject(1, d, RX_GOOD, longint'(cycle));
    run_hyperframes(0, 1);
    begin
      int matched = check_scm(0);
      $display("link 0: %0d HDLC frames matched of %0d sent", matched, scm_sent[0].size());
      if (matched != scm_sent[0].size()) fail("well-formed HDLC frames lost");
    end
    freeze_far_end();
    check_link(0, 512);
    check_link(1, 512);

    // Slow C&M
    expect_link_counter(0, LEV_HDI_FRAMES, 3, "HDI_FRAMES");
    expect_link_counter(0, LEV_HDI_CRC, 2, "HDI_CRC");
    expect_link_counter(0, LEV_HDI_ABORT, 2, "HDI_ABORT");
    expect_link_counter(0, LEV_HDI_LONG, 1, "HDI_LONG");
    expect_link_counter(0, LEV_HDO_FRAMES, 3, "HDO_FRAMES");
    expect_link_counter(0, LEV_HDO_REASM, 2, "HDO_REASM");
    expect_flow_counter(0, 34, FEV_TX_PKTS, mdl_pkts[0][34], "slow C&M TX_PKTS");

    // Fast C&M
    expect_link_counter(0, LEV_FCI_POLICE, 3, "FCI_POLICE");
    expect_link_counter(0, LEV_FCO_POLICE, 0, "FCO_POLICE");
    expect_link_counter(1, LEV_FCI_ERROR, 1, "FCI_ERROR");
    expect_link_counter(1, LEV_FCI_FRAMES, 3, "FCI_FRAMES");
    expect_link_counter(1, LEV_FCI_POLICE, 0, "FCI_POLICE");
    expect_link_counter(1, LEV_FCO_POLICE, 3, "FCO_POLICE");
    expect_link_counter(1, LEV_FCO_FRAMES, 0, "FCO_FRAMES");
    if (fcm_tx_idx[1] != 3) fail($sformatf("%0d fast C&M frames of link 1 on the wire, expected 3", fcm_tx_idx[1]));
    if (fco_frames[1] != 0) fail($sformatf("%0d fast C&M frames reached framer 1 past its policer", fco_frames[1]));

    // Tracker
    expect_link_counter(2, LEV_TRK_RESYNC, 1, "TRK_RESYNC");
    expect_link_counter(2, LEV_TRK_HFN_ERR, 0, "TRK_HFN_ERR");
    expect_link_counter(2, LEV_TRK_BFN_ERR, 0, "TRK_BFN_ERR");
    for (int l = 0; l < 2; l++) begin
      expect_link_counter(l, LEV_TRK_RESYNC, 0, "TRK_RESYNC");
      expect_link_counter(l, LEV_BLD_UNDERRUN, 0, "BLD_UNDERRUN");
    end

    // Receive faults; the doc does not say which counter takes each kind of bad header
    expect_port_counter(1, PEV_RX_CRC, 1, "RX_CRC");
    expect_port_counter(1, PEV_RX_MAC_ERR, 1, "RX_MAC_ERR");
    drops = 0;
    for (int i = PEV_RX_UNKNOWN; i <= PEV_RX_BAD_HDR; i++) begin
      port_counter(1, i, value);
      $display("port 1 counter %0d: %0d", i, value);
      drops += value;
    end
    if (drops != 5) fail($sformatf("port 1 dropped %0d frames as unknown, bad header or overflow, expected 5", drops));
    expect_port_counter(0, PEV_RX_CRC, 0, "RX_CRC");
    expect_irq_status(32'h0000_2707, "after the faults");
  endtask

  // TRACKER BYTE ERRORS AND RECEIVED HEADER CLASSES
  // A flipped BFN byte counts once, and since its value is taken, the correct byte of the next hyperframe
  // counts again. A flipped HFN byte is compared with the sideband label and counts once.
  localparam int TRK_BFN_ERRORS_PER_FLIP = 2;
  localparam int TRK_HFN_ERRORS_PER_FLIP = 1;

  task automatic test_regs_cnt_events();
    /*verilator no_inline_task*/
    byte unsigned d[$];
    longint hf;
    bf_period_milli = 40000;
    fast_link(0);
    cfg[3].default_map();
    cfg[3].egr_en = 0;
    cfg[3].port_pri = 1;
    cfg[3].port_bak = 0;
    global_setup();
    configure_link(0, 0, 0);
    configure_link(3, 0, 0);
    start_framer(0, 0, 0);
    start_framer(3, 0, 0);
    eg_run[3] = 0;
    run_hyperframes(0, 2);

    // One HFN byte and one BFN low byte of link 3, away from the BFN step
    hf = fr_pos[3] / 256;
    fr_bad_hfn_hf[3] = hf + 2;
    fr_bad_bfn_hf[3] = hf + 5;
    $display("link 3: HFN byte flipped in hyperframe %0d, BFN low byte in %0d", (hf + 2) % 150, (hf + 5) % 150);
    if ((hf + 5) % 150 >= 148) fail("BFN flip too close to the BFN step");

    // Frames for link 0 on port 1: two unknown, five bad headers
    craft_plain(48'h02_EE_00_00_00_01, 48'h02_EE_00_00_00_02, 'h0800, 100, d);
    rx_inject(1, d, RX_GOOD, longint'(cycle));
    craft_axc(0, 0, 0, 0, 0, 1, d);
    d[13] ^= 8'h01;
    rx_inject(1, d, RX_GOOD, longint'(cycle) + 1);
    craft_axc(0, 0, 0, 0, 0, 1, d);
    d[14] = 8'h40 | 8'(cfg[0].axc_pt);
    rx_inject(1, d, RX_GOOD, longint'(cycle) + 2);
    craft_axc(0, 0, 0, 0, 0, 1, d);
    d[14] = 8'h05;
    rx_inject(1, d, RX_GOOD, longint'(cycle) + 3);
    craft_axc(0, 0, 0, 0, 0, 1, d);
    d[15] = 8'h80 | 8'd40;
    rx_inject(1, d, RX_GOOD, longint'(cycle) + 4);
    craft_axc(0, 0, 0, 0, 0, 1, d);
    d[14] = 8'h00;
    rx_inject(1, d, RX_GOOD, longint'(cycle) + 5);
    craft_axc(0, 0, 0, 0, 0, 1, d);
    repeat (8) d.push_back(8'h00);
    rx_inject(1, d, RX_GOOD, longint'(cycle) + 6);

    run_hyperframes(0, 7);
    freeze_far_end();
    check_link(0, 256);
    check_flow_counters(0, 0, 0);
    expect_flow_counter(0, 0, FEV_RX_PKTS, rx_all_pkts[0][0], "RX_PKTS");

    expect_link_counter(3, LEV_TRK_HFN_ERR, TRK_HFN_ERRORS_PER_FLIP, "TRK_HFN_ERR");
    expect_link_counter(3, LEV_TRK_BFN_ERR, TRK_BFN_ERRORS_PER_FLIP, "TRK_BFN_ERR");
    expect_link_counter(3, LEV_TRK_RESYNC, 0, "TRK_RESYNC");
    for (int i = LEV_TRK_RESYNC; i <= LEV_TRK_BFN_ERR; i++) expect_link_counter(0, i, 0, "tracker error");
    expect_link_counter(0, LEV_BLD_UNDERRUN, 0, "BLD_UNDERRUN");

    expect_port_counter(1, PEV_RX_UNKNOWN, 2, "RX_UNKNOWN");
    expect_port_counter(1, PEV_RX_BAD_HDR, 5, "RX_BAD_HDR");
    expect_port_counter(1, PEV_RX_CRC, 0, "RX_CRC");
    expect_port_counter(1, PEV_RX_MAC_ERR, 0, "RX_MAC_ERR");
    expect_port_counter(1, PEV_RX_OVERFLOW, 0, "RX_OVERFLOW");
    expect_irq_status(32'h0000_2908, "after the tracker and header faults");
  endtask

  // SHEDDING ON A PORT FAILURE
  task automatic test_regs_shed();
    /*verilator no_inline_task*/
    bit [31:0] value;
    longint closed[2];
    bf_period_milli = 40000;
    for (int l = 0; l < 2; l++) begin
      fast_link(l);
      cfg[l].port_pri = 0;
      cfg[l].port_bak = 1;
      cfg[l].flow_id[0] = 1 + l;
    end
    global_setup();
    wr(R_SHED, 32'h1);
    for (int l = 0; l < 2; l++) configure_link(l, 0, 0);
    for (int l = 0; l < 2; l++) start_framer(l, 0, 0);
    run_hyperframes(0, 2);

    // Fail port 0 between frames; the far end of link 0 gets nothing from here on
    for (int quiet = 0; quiet < 20; quiet++) begin
      @(posedge clk);
      if (tx_tvalid[0]) quiet = 0;
    end
    eth_link_up[0] <= 1'b0;
    eg_run[0] = 0;
    run_hyperframes(0, 2);
    freeze_far_end();

    for (int l = 0; l < 2; l++) begin
      closed[l] = (fr_pos[l] - grid_origin[l] + POS_MOD) % POS_MOD / cfg[l].nbf;
      $display("link %0d: %0d packets closed, %0d on the wire", l, closed[l], mdl_pkts[l][0]);
    end
    expect_link_counter(0, LEV_PKT_SHED, closed[0] - mdl_pkts[0][0], "PKT_SHED");
    expect_link_counter(1, LEV_PKT_SHED, 0, "PKT_SHED");
    if (closed[1] != mdl_pkts[1][0]) fail($sformatf("link 1 sent %0d packets of %0d", mdl_pkts[1][0], closed[1]));
    for (int l = 0; l < 2; l++) begin
      bit [31:0] sent;
      bit [31:0] dropped;
      flow_counter(l, 0, FEV_TX_PKTS, sent);
      flow_counter(l, 0, FEV_TX_DROP, dropped);
      $display("link %0d flow 0: TX_PKTS %0d, TX_DROP %0d", l, sent, dropped);
      if (sent + dropped != closed[l]) fail($sformatf("link %0d flow 0 counts %0d sent and %0d dropped of %0d", l, sent,
                                                      dropped, closed[l]));
    end
    expect_port_counter(0, PEV_FAILOVER, 1, "FAILOVER");
    expect_port_counter(0, PEV_TX_ABORT, tx_aborts[0], "TX_ABORT");
    expect_port_counter(0, PEV_TX_FRAMES, tx_frames[0], "TX_FRAMES");
    expect_port_counter(1, PEV_TX_FRAMES, tx_frames[1], "TX_FRAMES");
    expect_port_counter(1, PEV_FAILOVER, 0, "FAILOVER");
    rd(R_PORT_STATUS, value);
    if (value[1:0] != 2'b01 || value[5] != 1'b1) fail($sformatf("PORT_STATUS 0x%02x", value));
    rd(R_GSTATUS, value);
    if (value[5:4] != 2'b01) fail($sformatf("GSTATUS 0x%02x", value));
    rd(R_IRQ_STATUS, value);
    if (value[15:14] != 2'b01) fail($sformatf("IRQ_STATUS 0x%05x without FAILOVER of port 0", value));
  endtask

  // GUARD BAND HOLDS AFTER A FAILOVER
  localparam int HELD_FRAME_BYTES  = 1200;
  localparam int SHORT_FRAME_BYTES = 64;

  task automatic wait_fcm_wire(int l, int count, int limit, string name);
    longint from = longint'(cycle);
    int seen = fcm_tx_idx[l];
    for (int i = 0; i < limit && fcm_tx_idx[l] < count; i++) begin
      @(posedge clk);
      if (fcm_tx_idx[l] != seen) begin
        seen = fcm_tx_idx[l];
        $display("%s: fast C&M frame %0d of link %0d on the wire %0d cycles after the hand-over", name, seen, l,
                 longint'(cycle) - from);
      end
    end
    if (fcm_tx_idx[l] < count) fail($sformatf("%s: %0d of %0d fast C&M frames on the wire", name, fcm_tx_idx[l], count));
  endtask

  task automatic test_regs_tx_held();
    /*verilator no_inline_task*/
    bit [31:0] value;
    bit [47:0] da = 48'h02_BB_00_00_00_01;
    bf_period_milli = 40000;
    mdl_guard = MDL_PIPE_DEPTH;

    // Link 0: one AxC flow, a packet every four basic frames on port 0
    fast_link(0);
    cfg[0].nbf = 4;

    // Link 1: fast C&M only, port 1 with port 0 as backup
    cfg[1].default_map();
    cfg[1].egr_en = 0;
    cfg[1].port_pri = 1;
    cfg[1].port_bak = 0;
    cfg[1].flow_en[35] = 1;
    cfg[1].flow_id[35] = 35;

    global_setup();
    for (int l = 0; l < 2; l++) configure_link(l, 0, 0);
    for (int l = 0; l < 2; l++) start_framer(l, 0, 0);
    eg_run[1] = 0;
    run_hyperframes(0, 1);
    $display("guard slack %0.1f cycles, AxC period %0.1f cycles, port time %0.1f and %0.1f cycles", gap_slack(),
             cfg[0].nbf * gap_bf_cycles(), gap_port_time(HELD_FRAME_BYTES + 4, 0),
             gap_port_time(SHORT_FRAME_BYTES + 4, 0));

    // Port 1 carries no AxC link
    fcm_send(1, da, cfg[1].fsa, HELD_FRAME_BYTES);
    fcm_send(1, da, cfg[1].fsa, SHORT_FRAME_BYTES);
    wait_fcm_wire(1, 2, 20000, "port 1");

    // Fail port 1 while it is idle, so link 1 moves onto port 0
    eth_link_up[1] <= 1'b0;
    mdl_port_down[1] = 1;
    repeat (200) @(posedge clk);
    rd(R_PORT_STATUS, value);
    if (value[1:0] != 2'b10 || value[5] != 1'b0) fail($sformatf("PORT_STATUS 0x%02x after port 1 failed", value));

    // A long frame waits out its maximum wait, the short one behind it finds a gap
    fcm_send(1, da, cfg[1].fsa, HELD_FRAME_BYTES);
    fcm_send(1, da, cfg[1].fsa, SHORT_FRAME_BYTES);
    wait_fcm_wire(1, 4, 2 * MDL_CTRL_WAIT, "port 0");
    fcm_send(1, da, cfg[1].fsa, HELD_FRAME_BYTES);
    wait_fcm_wire(1, 5, 2 * MDL_CTRL_WAIT, "port 0");

    run_hyperframes(0, 1);
    freeze_far_end();
    check_link(0, 256);
    check_flow_counters(0, 0, 0);
    for (int p = 0; p < 2; p++) begin
      $display("port %0d: model expects TX_HELD %0d, %0d frames it cannot place", p, mdl_tx_held[p],
               mdl_held_unknown[p]);
      if (mdl_held_unknown[p] != 0) fail($sformatf("port %0d: the model cannot tell %0d holds", p, mdl_held_unknown[p]));
      expect_port_counter(p, PEV_TX_HELD, mdl_tx_held[p], "TX_HELD");
    end
    expect_port_counter(0, PEV_TX_FRAMES, tx_frames[0], "TX_FRAMES");
    expect_port_counter(1, PEV_TX_FRAMES, tx_frames[1], "TX_FRAMES");
    expect_port_counter(1, PEV_FAILOVER, 1, "FAILOVER");
    expect_link_counter(1, LEV_FCI_FRAMES, 5, "FCI_FRAMES");
    expect_link_counter(1, LEV_FCI_POLICE, 0, "FCI_POLICE");
    rd(R_IRQ_STATUS, value);
    if (value[15:14] != 2'b10) fail($sformatf("IRQ_STATUS 0x%05x without FAILOVER of port 1 alone", value));
  endtask

  // TX PACKET BUFFER DROPS
  localparam int TX_PAGES         = 256;
  localparam int NOPAGE_EXTRA     = 16;     // packets past the full pool

  function automatic longint live_frames(int l);
    return (fr_pos[l] - grid_origin[l] + POS_MOD) % POS_MOD;
  endfunction

  task automatic wait_mid_packet(int l);
    while (live_frames(l) >= POS_MOD / 2 || live_frames(l) % cfg[l].nbf != cfg[l].nbf / 2) @(posedge clk);
  endtask

  task automatic test_regs_pkt_cap();
    /*verilator no_inline_task*/
    longint closed;
    bit [31:0] value;
    bf_period_milli = 40000;

    // Flow 0 needs two pages a packet against a cap of one, flow 1 one page and no cap
    cfg[0].default_map();
    cfg[0].delay = delay_cycles(32);
    axc_flow(0, 0, 240, 0, 0, 0, 1);
    axc_flow(0, 1, 32, 240, 0, 0, 2);
    cfg[0].page_cap[0] = 1;
    eg_skip[0] = 1;
    global_setup();
    start_link(0, 0, 0);
    run_hyperframes(0, 2);
    freeze_far_end();

    closed = live_frames(0) / cfg[0].nbf;
    $display("link 0: %0d packets closed per flow, flow 0 payload %0d bytes, flow 1 sent %0d", closed,
             cfg[0].nbf * cfg[0].axc_nc[0] / 8, mdl_pkts[0][1]);
    if (mdl_pkts[0][0] != 0) fail($sformatf("%0d packets of the capped flow on the wire", mdl_pkts[0][0]));
    if (mdl_pkts[0][1] != closed) fail($sformatf("flow 1 sent %0d packets of %0d", mdl_pkts[0][1], closed));
    expect_link_counter(0, LEV_PKT_CAP, closed, "PKT_CAP");
    expect_link_counter(0, LEV_PKT_NOPAGE, 0, "PKT_NOPAGE");
    expect_link_counter(0, LEV_PKT_SHED, 0, "PKT_SHED");
    expect_flow_counter(0, 0, FEV_TX_DROP, closed, "flow 0 TX_DROP");
    expect_flow_counter(0, 0, FEV_TX_PKTS, 0, "flow 0 TX_PKTS");
    expect_flow_counter(0, 1, FEV_TX_DROP, 0, "flow 1 TX_DROP");
    expect_flow_counter(0, 1, FEV_TX_PKTS, mdl_pkts[0][1], "flow 1 TX_PKTS");
    rd(R_IRQ_STATUS, value);
    if (value[3:0] != 4'b0001 || value[16] != 1'b1) fail($sformatf("IRQ_STATUS 0x%05x without LINK_ERR and FLOW_ERR of link 0", value));
  endtask

  task automatic test_regs_pkt_nopage();
    /*verilator no_inline_task*/
    longint first;
    longint last;
    longint asked;
    int expected;
    bit [31:0] value;
    bf_period_milli = 40000;

    // One-page packets, one per eight basic frames
    fast_link(0);
    eg_skip[0] = 1;
    allow_seq_gaps = 1;
    global_setup();
    wr(R_PORT_STALL, 32'd0);
    start_link(0, 0, 0);
    run_hyperframes(0, 1);
    expect_link_counter(0, LEV_PKT_NOPAGE, 0, "PKT_NOPAGE before the hold");

    // Hold tready low from the middle of one packet to the middle of a later one, so the
    // open packet and every packet opened meanwhile ask for a page while nothing returns
    wait_mid_packet(0);
    ready_pct[0] = 0;
    first = live_frames(0) / cfg[0].nbf;
    while (live_frames(0) / cfg[0].nbf < first + TX_PAGES + NOPAGE_EXTRA) @(posedge clk);
    wait_mid_packet(0);
    ready_pct[0] = 100;
    last = live_frames(0) / cfg[0].nbf;
    asked = last - first + 1;
    expected = (asked > TX_PAGES) ? int'(asked - TX_PAGES) : 0;
    $display("link 0: tready low from packet %0d to packet %0d, %0d packets asked for a page, %0d expected drops",
             first, last, asked, expected);

    run_hyperframes(0, 1);
    freeze_far_end();
    $display("link 0: %0d packets on the wire, %0d sequence numbers skipped", mdl_pkts[0][0], mdl_seq_skipped[0][0]);
    if (mdl_seq_skipped[0][0] != expected) fail($sformatf("%0d sequence numbers missing on the wire, expected %0d",
                                                          mdl_seq_skipped[0][0], expected));
    expect_link_counter(0, LEV_PKT_NOPAGE, expected, "PKT_NOPAGE");
    expect_link_counter(0, LEV_PKT_CAP, 0, "PKT_CAP");
    expect_flow_counter(0, 0, FEV_TX_DROP, expected, "TX_DROP");
    expect_flow_counter(0, 0, FEV_TX_PKTS, mdl_pkts[0][0], "TX_PKTS");
    rd(R_IRQ_STATUS, value);
    if (value[3:0] != 4'b0001 || value[16] != 1'b1) fail($sformatf("IRQ_STATUS 0x%05x without LINK_ERR and FLOW_ERR of link 0", value));
  endtask

  // FAST C&M FIFO OVERFLOW TOWARD THE FRAMER
  task automatic fco_burst(int nbytes, int count, ref int kept_total, ref int dropped_total);
    int on_wire[$];
    int kept;
    int dropped;
    int sent = fcm_tx_idx[0];
    int delivered = fco_frames[0];
    fco_ready_pct = 0;
    repeat (20) @(posedge clk);
    for (int i = 0; i < count; i++) begin
      fcm_send(0, 48'h02_BB_00_00_00_01, cfg[0].fsa, nbytes);
      on_wire.push_back(((nbytes < 60) ? 60 : nbytes) + 4);
    end
    for (int i = 0; i < 200000 && fcm_tx_idx[0] < sent + count; i++) @(posedge clk);
    repeat (2000) @(posedge clk);
    model_fco_fill(on_wire, kept, dropped);
    kept_total += kept;
    dropped_total += dropped;
    $display("%0d frames of %0d bytes with fco_ready low: model keeps %0d and drops %0d", count, on_wire[0], kept, dropped);
    if (fcm_tx_idx[0] != sent + count) fail($sformatf("%0d of %0d fast C&M frames on the wire", fcm_tx_idx[0] - sent, count));
    if (fco_frames[0] != delivered) fail("a frame reached the framer with fco_ready low");
    expect_link_counter(0, LEV_FCO_OVERFLOW, dropped_total, "FCO_OVERFLOW while fco_ready is low");
    fco_ready_pct = 100;
    for (int i = 0; i < 20000 && fco_frames[0] < delivered + kept; i++) @(posedge clk);
    repeat (200) @(posedge clk);
    if (fco_frames[0] != delivered + kept) fail($sformatf("%0d frames reached the framer, expected %0d",
                                                           fco_frames[0] - delivered, kept));
  endtask

  task automatic test_regs_fco_overflow();
    /*verilator no_inline_task*/
    int kept = 0;
    int dropped = 0;
    bit [31:0] value;
    bf_period_milli = 40000;
    fast_link(0);
    cfg[0].flow_en[35] = 1;
    cfg[0].flow_id[35] = 35;
    fcm_far_gaps[0] = 1;
    global_setup();
    start_link(0, 0, 0);
    run_hyperframes(0, 1);
    rd(R_IRQ_STATUS, value);
    if (value[3:0] != 4'b0000) fail($sformatf("IRQ_STATUS 0x%05x with LINK_ERR before the bursts", value));

    fco_burst(60, 7, kept, dropped);
    fco_burst(596, 4, kept, dropped);
    fco_burst(1514, 2, kept, dropped);

    freeze_far_end();
    check_link(0, 256);
    check_flow_counters(0, 0, 0);
    expect_link_counter(0, LEV_FCO_OVERFLOW, dropped, "FCO_OVERFLOW");
    expect_link_counter(0, LEV_FCO_FRAMES, kept, "FCO_FRAMES");
    expect_link_counter(0, LEV_FCO_POLICE, 0, "FCO_POLICE");
    expect_link_counter(0, LEV_FCO_CRC, 0, "FCO_CRC");
    expect_link_counter(0, LEV_FCI_FRAMES, 13, "FCI_FRAMES");
    rd(R_IRQ_STATUS, value);
    if (value[3:0] != 4'b0001) fail($sformatf("IRQ_STATUS 0x%05x without LINK_ERR of link 0 alone", value));
  endtask

  // BUILDER UNDERRUN WHILE THE PLAYOUT BUFFER CLEARS
  localparam int POB_CLEAR_CYCLES = 32768;
  localparam int UNDERRUN_WINDOW  = 2000;   // planned egress cycles before the clearing ends

  longint core_reset_cycle;
  bit     underrun_watch;
  int     zero_beats;
  int     zero_beats_after;   // taken after the clearing ended
  int     live_beats;
  longint last_zero_cycle;

  always @(posedge rst_n) core_reset_cycle = longint'(cycle);

  // Every live beat holds at least seven random IQ bytes, so an all-zero one is starved
  always @(posedge clk) begin
    if (underrun_watch && fo_valid[0] && fo_ready[0] && longint'(fo_hfn[7:0]) >= grid_origin[0] / 256) begin
      live_beats++;
      if (fo_data[63:0] == 64'd0) begin
        zero_beats++;
        if (longint'(cycle) >= core_reset_cycle + 2 + POB_CLEAR_CYCLES) zero_beats_after++;
        last_zero_cycle = longint'(cycle);
      end
    end
  end

  // A pause stops the pulls for that many cycles from shortly before the clearing ends
  task automatic test_regs_bld_underrun(int pause = 0);
    /*verilator no_inline_task*/
    longint clear_end;
    longint start_at;
    longint pause_at;
    bit [31:0] lost;
    bit [31:0] underruns;
    bf_period_milli = 40000;
    cfg[0].cwb = 1;
    cfg[0].default_map();
    cfg[0].delay = delay_cycles(32);
    axc_flow(0, 0, 120, 0, 0, 0, 1);
    eg_skip[0] = 1;

    // The test dispatch waits out the clearing after the first reset, so a second core reset starts another one
    rst_n <= 1'b0;
    repeat (20) @(posedge clk);
    rst_n <= 1'b1;
    repeat (10) @(posedge clk);
    wait_core_ready();
    global_setup();
    fast_program = 1;
    cfg[0].alloc_rings();
    program_link(0);
    fast_program = 0;
    commit_link(0, 0, 0);
    $display("link 0 configured at cycle %0d", cycle);

    // The link goes live one hyperframe after the framer starts, and egress follows after the delay
    clear_end = core_reset_cycle + 2 + POB_CLEAR_CYCLES;
    start_at = clear_end - UNDERRUN_WINDOW - cfg[0].delay - 256 * bf_period_milli / 1000;
    $display("core reset ended at cycle %0d, clearing ends at %0d, framer planned at %0d", core_reset_cycle, clear_end,
             start_at);
    if (longint'(cycle) > start_at) fail("configuration ends too late for an egress start inside the clearing");
    while (longint'(cycle) < start_at) @(posedge clk);
    underrun_watch = 1;
    start_framer(0, 0, 0);
    if (pause > 0) begin
      // Switch the pulls at a falling edge with fo_ready low, so that no taken beat escapes the deframer
      while (longint'(cycle) < clear_end - 40) @(posedge clk);
      do @(negedge clk); while (fo_ready[0]);
      pause_at = longint'(cycle);
      eg_run[0] = 0;
      repeat (pause) @(posedge clk);
      @(negedge clk);
      eg_run[0] = 1;
      $display("pulls paused from cycle %0d for %0d cycles", pause_at, pause);
    end
    run_hyperframes(0, 2);
    underrun_watch = 0;
    freeze_far_end();

    // Beats taken during the clearing are all starved. After it an all-zero beat is
    // starved or belongs to a lost basic frame, which plays at most two zero beats.
    flow_counter(0, 0, FEV_LOST, lost);
    link_counter(0, LEV_BLD_UNDERRUN, underruns);
    $display("link 0: egress started at cycle %0d, %0d live beats taken, %0d all zero, %0d after the clearing, the last at cycle %0d",
             eg_start_cycle[0], live_beats, zero_beats, zero_beats_after, last_zero_cycle);
    $display("link 0: BLD_UNDERRUN %0d, LOST %0d", underruns, lost);
    if (eg_start_cycle[0] >= clear_end) fail("egress started after the clearing");
    if (zero_beats == 0) fail("no starved beat, the timeline did not start inside the clearing");
    if (underruns < zero_beats - zero_beats_after || underruns > zero_beats) begin
      fail($sformatf("BLD_UNDERRUN %0d outside %0d all-zero beats taken during the clearing and %0d in all", underruns,
                     zero_beats - zero_beats_after, zero_beats));
    end
    if (zero_beats - underruns > 2 * lost) fail($sformatf("%0d all-zero beats are not underruns, more than two for each of %0d lost basic frames",
                                                          zero_beats - underruns, lost));
    if (pause > 0 && zero_beats_after == 0) fail("no starved beat was taken after the clearing");
    expect_link_counter(0, LEV_TRK_RESYNC, 0, "TRK_RESYNC");
    expect_flow_counter(0, 0, FEV_EARLY, 0, "EARLY");
    begin
      bit [31:0] value;
      rd(R_IRQ_STATUS, value);
      if (value[3:0] != 4'b0001) fail($sformatf("IRQ_STATUS 0x%05x without LINK_ERR of link 0 alone", value));
    end
  endtask

  // RECEIVE BUFFER OVERFLOW FROM BOTH PORTS INTO ONE LINK
  localparam int RX_BUFFER_BYTES = 4096;

  // A link takes one payload word per cycle, so with both ports sending its frames back to back
  // at least half of them must be dropped, less what the two receive buffers and that drain absorb
  function automatic void rx_overflow_bounds(int per_port, int frame_bytes, int payload_bytes, output int low,
                                             output int high);
    int beats = (frame_bytes + 7) / 8;
    int words = (payload_bytes + 7) / 8;
    int burst = per_port * beats;
    int accepted_max = burst / words + 1 + 2 * (RX_BUFFER_BYTES / frame_bytes);
    low = 2 * per_port - accepted_max;
    high = per_port;
  endfunction

  task automatic test_regs_rx_overflow();
    /*verilator no_inline_task*/
    byte unsigned d[$];
    int per_port = 20;
    int payload;
    int low;
    int high;
    int overflow = 0;
    bit [31:0] value;
    bit [31:0] received;
    longint base;
    longint start;
    bf_period_milli = 60000;
    cfg[0].cwb = 10;
    cfg[0].default_map();
    cfg[0].nbf = 8;
    cfg[0].win = 400;
    cfg[0].delay = delay_cycles(32);
    axc_flow(0, 0, 1200, 0, 0, 0, 1);
    payload = cfg[0].nbf * cfg[0].axc_nc[0] / 8;

    // The link's own packets are dropped in the loop, so only the crafted burst reaches its playout buffer
    loss_permille = 1000;
    eg_skip[0] = 1;
    global_setup();
    start_link(0, 0, 0);
    run_hyperframes(0, 2);

    // Packets on the grid, ahead of the reader and inside the window until the last one arrives
    base = (eg_pos[0] + 24 + cfg[0].nbf - 1) / cfg[0].nbf * cfg[0].nbf;
    start = longint'(cycle) + 20;
    for (int i = 0; i < 2 * per_port; i++) begin
      longint p = (base + longint'(cfg[0].nbf) * i) % POS_MOD;
      int x = int'(p % 256);
      craft_axc(0, 0, i, int'((p / 256) % 150), x, x < cfg[0].nbf, d);
      rx_inject(i % 2, d, RX_GOOD, start);
    end
    rx_overflow_bounds(per_port, d.size() + 4, payload, low, high);
    repeat (per_port * (d.size() / 8 + 2) + 3000) @(posedge clk);

    for (int p = 0; p < 2; p++) begin
      port_counter(p, PEV_RX_OVERFLOW, value);
      $display("port %0d RX_OVERFLOW %0d", p, value);
      overflow += value;
    end
    flow_counter(0, 0, FEV_RX_PKTS, received);
    $display("%0d frames of %0d bytes per port: %0d overflowed, %0d taken, model bounds %0d to %0d", per_port,
             d.size() + 4, overflow, received, low, high);
    if (overflow < low || overflow > high) fail($sformatf("RX_OVERFLOW %0d outside %0d to %0d", overflow, low, high));
    if (overflow + received != 2 * per_port) fail($sformatf("%0d overflowed and %0d taken of %0d frames", overflow,
                                                            received, 2 * per_port));
    expect_flow_counter(0, 0, FEV_EARLY, 0, "EARLY");
    expect_flow_counter(0, 0, FEV_LATE, 0, "LATE");
    expect_flow_counter(0, 0, FEV_DUP, 0, "DUP");
    for (int p = 0; p < 2; p++) begin
      expect_port_counter(p, PEV_RX_BAD_HDR, 0, "RX_BAD_HDR");
      expect_port_counter(p, PEV_RX_CRC, 0, "RX_CRC");
    end
    rd(R_IRQ_STATUS, value);
    if (overflow > 0 && value[13:12] == 0) fail($sformatf("IRQ_STATUS 0x%05x without PORT_ERR", value));
  endtask

  // SHADOWED CONFIGURATION AND COMMIT
  function automatic bit [1023:0] link_vector(int l);
    link_cfg c = cfg[l];
    bit [1023:0] v = '0;
    v[0] = c.ing_en;
    v[1] = c.egr_en;
    v[2] = c.timed;
    v[3] = c.msb_first;
    v[4] = 1'(c.port_pri);
    v[5] = 1'(c.port_bak);
    v[32+:3] = 3'(c.beat_bytes - 1);
    v[40+:5] = 5'(c.cwb);
    v[64+:8] = 8'(c.nbf - 1);
    v[80+:10] = 10'(c.win - 1);
    v[96+:8] = 8'(c.lag);
    v[128+:11] = 11'(c.pcm);
    v[144+:16] = 16'(c.scm_max);
    v[160+:16] = 16'(c.etype);
    v[176+:6] = 6'(c.axc_pt);
    v[192+:48] = c.lmac;
    v[256+:48] = c.pmac;
    v[320+:48] = c.fsa;
    v[384+:48] = c.fmask;
    v[448+:32] = 32'(c.delay);
    v[480+:32] = 32'(c.start_ns);
    v[512+:32] = 32'(c.start_s);
    v[544+:12] = 12'(c.start_bfn);
    v[560+:8] = 8'(c.start_hfn);
    v[576+:16] = 16'(c.fcm_rate);
    v[592+:16] = 16'(c.fcm_burst);
    v[608+:16] = 16'((c.fcm_rate_egr >= 0) ? c.fcm_rate_egr : c.fcm_rate);
    v[624+:16] = 16'((c.fcm_burst_egr >= 0) ? c.fcm_burst_egr : c.fcm_burst);
    for (int y = 0; y < 20; y++) v[640+8*y+:8] = c.sync[y];
    return v;
  endfunction

  function automatic void update_iq_keep(int l);
    foreach (iq_keep[l][i]) iq_keep[l][i] = 1'b0;
    for (int a = 0; a < 32; a++) begin
      if (cfg[l].axc_en[a]) begin
        for (int i = 0; i < cfg[l].axc_nc[a]; i++) begin
          iq_keep[l][cfg[l].axc_first[a]+i] = 1'b1;
          iq_owner[l][cfg[l].axc_first[a]+i] = a;
        end
      end
    end
  endfunction

  // Table words of one container, flow and received flow_id entry, as program_link writes them
  task automatic write_container_tables(int l, int c);
    wr(lbase(l) + L_AXC + 16 * c, 32'(cfg[l].axc_en[c] | (cfg[l].axc_first[c] << 16)));
    wr(lbase(l) + L_AXC + 16 * c + 4, 32'(cfg[l].axc_nc[c] | (cfg[l].axc_phase[c] << 16)));
    wr(lbase(l) + L_FLOW + 32 * c, 32'(cfg[l].flow_en[c] | (cfg[l].flow_ts[c] << 1) | (cfg[l].flow_id[c] << 2)));
    wr(lbase(l) + L_FLOW + 32 * c + 4, 32'(cfg[l].flow_seq[c]));
    wr(lbase(l) + L_FLOW + 32 * c + 8, 32'h0100_0100);
    wr(lbase(l) + L_FLOW + 32 * c + 12, 32'd4000);
    wr(lbase(l) + L_FLOW + 32 * c + 16, 32'(cfg[l].ring_base[c]));
    wr(lbase(l) + L_FLOW + 32 * c + 20, 32'(cfg[l].khf[c] | (cfg[l].seg_bytes[c] << 16)));
    wr(lbase(l) + L_FLOW + 32 * c + 24, 32'(cfg[l].vbytes[c] | (cfg[l].ring_hf[c] << 16)));
    if (cfg[l].flow_en[c]) wr(lbase(l) + L_RXMAP + 4 * cfg[l].flow_id[c], 32'(c | 'h100));
  endtask

  // The pending table bank of a link that has seen one commit is still zero
  task automatic write_nonzero_tables(int l);
    for (int x = 0; x < 256; x++) begin
      if (cfg[l].map_cls[x] != CLS_NONE) begin
        wr(lbase(l) + L_MAP + 4 * x, 32'(cfg[l].map_cls[x] | (cfg[l].map_y0[x] << 4) | (cfg[l].map_y1[x] << 9)));
      end
    end
    for (int c = 0; c < 32; c++) if (cfg[l].axc_en[c]) write_container_tables(l, c);
  endtask

  function automatic bit hf_at_or_after(longint x, longint h);
    return ((x - h + 2 * HF_MOD) % HF_MOD) < HF_MOD / 2;
  endfunction

  int refusals = 0;

  // Change pending words, commit, expect a refusal with its reason, put the words back
  task automatic refuse_case(string name, int reason, int addr[], bit [31:0] data[], int label = -1);
    bit [31:0] saved[];
    bit [31:0] status;
    bit [31:0] status_before;
    bit [31:0] ing_hf;
    bit [31:0] count;
    int h = label;
    saved = new[addr.size()];
    rd(lbase(0) + L_STATUS, status_before);
    foreach (addr[i]) rd(lbase(0) + addr[i], saved[i]);
    foreach (addr[i]) wr(lbase(0) + addr[i], data[i]);
    if (h < 0) begin
      rd(lbase(0) + L_ING_HF, ing_hf);
      h = (ing_hf + 3) % HF_MOD;
    end
    wr(lbase(0) + L_COMMIT, 32'h8000_0000 | ((label == -2) ? (150 << 16) : (((h % 150) << 16) | (h / 150))));
    rd(lbase(0) + L_STATUS, status);
    refusals++;
    $display("refusal %s: STATUS 0x%03x", name, status);
    if (status[0]) begin
      fail($sformatf("commit with %s accepted", name));
      refusals--;
      while (status[0]) rd(lbase(0) + L_STATUS, status);
    end else begin
      if (!status[2] || status[7:4] != reason) fail($sformatf("commit with %s: REFUSED %0d REASON %0d, expected %0d", name,
                                                              status[2], status[7:4], reason));
      if (status[1] != status_before[1]) fail($sformatf("refused commit with %s switched the bank", name));
    end
    rd(lbase(0) + L_LINK_CNT + 4 * LEV_CMT_REFUSED, count);
    if (count != refusals) fail($sformatf("CMT_REFUSED %0d after %s, expected %0d", count, name, refusals));
    rd(R_IRQ_STATUS, status);
    if (!status[IRQ_COMMIT_REF]) fail($sformatf("no COMMIT_REF interrupt for %s", name));
    wr(R_IRQ_STATUS, 32'h10);
    foreach (addr[i]) wr(lbase(0) + addr[i], saved[i]);
  endtask

  task automatic test_regs_commit();
    /*verilator no_inline_task*/
    bit [31:0] value;
    bit [31:0] status;
    bit [1023:0] v;
    bit [31:0] ing_hf;
    bit [31:0] ing_after;
    bit [31:0] egr_hf;
    bit [31:0] egr_after;
    bit [31:0] last;
    int h;
    bit [31:0] err_value;
    bit err;
    int waits;
    int polls = 0;
    bf_period_milli = 40000;
    fast_link(0);
    cfg[0].lag = 0;
    global_setup();
    start_link(0, 4095, 146);
    run_hyperframes(0, 1);
    repeat (delay_cycles(64)) @(posedge clk);

    // After the first commit: active bank 1, scalar words copied, pending tables still zero
    rd(lbase(0) + L_STATUS, status);
    if (status[2:0] != 3'b010 || status[10:8] != 3'b111) fail($sformatf("STATUS 0x%03x after the first commit", status));
    v = link_vector(0);
    for (int w = 0; w < 26; w++) expect_reg(lbase(0) + 4 * w, v[32*w+:32], $sformatf("pending scalar word %0d", w));
    expect_reg(lbase(0) + L_MAP, 0, "pending MAP entry 0");
    expect_reg(lbase(0) + L_MAP + 4 * 64, 0, "pending MAP entry 64");
    expect_reg(lbase(0) + L_AXC + 4, 0, "pending container 0 word 1");
    expect_reg(lbase(0) + L_FLOW, 0, "pending flow 0 word 0");
    expect_reg(lbase(0) + L_RXMAP + 4, 0, "pending RXMAP entry 1");

    // Second commit adds container 1 at the first hyperframe after the BFN wrap
    foreach (iq_keep[0][i]) begin
      iq_keep_old[0][i] = iq_keep[0][i];
      iq_owner_old[0][i] = iq_owner[0][i];
    end
    iq_switch[0] = (fr_pos[0] + POS_MOD / 4) % POS_MOD;
    axc_flow(0, 1, 24, 32, 0, 0, 2);
    cfg[0].alloc_rings();
    update_iq_keep(0);
    write_nonzero_tables(0);
    expect_reg(lbase(0) + L_AXC + 16 + 4, 24, "pending container 1 word 1");
    expect_reg(lbase(0) + L_MAP, CLS_SYNC | ((cfg[0].cwb - 1) << 9), "pending MAP entry 0");
    rd(lbase(0) + L_ING_HF, ing_hf);
    $display("commit 2 issued at ING_HF %0d", ing_hf);
    h = 1;
    if (ing_hf < HF_MOD - 20) begin
      fail($sformatf("setup too slow, ING_HF %0d is not just before the wrap", ing_hf));
      h = (ing_hf + 3) % HF_MOD;
    end
    grid_origin[0] = longint'(h) * 256;
    iq_switch[0] = longint'(h) * 256;
    wr(lbase(0) + L_COMMIT, 32'h8000_0000 | ((h % 150) << 16) | (h / 150));
    rd(lbase(0) + L_STATUS, status);
    if (status[0] != 1'b1 || status[2]) fail($sformatf("commit across the BFN wrap not accepted, STATUS 0x%03x", status));

    // The pending bank is locked while the commit runs
    expect_slverr(1, lbase(0) + L_MAP + 4 * 5, 32'h5, 4'hF, "locked table");
    expect_slverr(1, lbase(0) + 4 * 3, 32'h1, 4'hF, "locked scalar");
    expect_reg(lbase(0) + L_AXC + 16 + 4, 24, "locked pending container 1 word 1");
    wr(lbase(0) + L_COMMIT, 32'h8000_0000 | (((h + 1) % 150) << 16));
    refusals++;
    expect_status(0, 1, 1, REF_BUSY, "after a commit during a commit");
    wr(R_IRQ_STATUS, 32'h10);

    // Banks follow the positions: ingress at h, egress at h + L, completion after both
    last = status;
    while (status[0] && polls < 2000) begin
      rd(lbase(0) + L_EGR_HF, egr_hf);
      rd(lbase(0) + L_ING_HF, ing_hf);
      rd(lbase(0) + L_STATUS, status);
      rd(lbase(0) + L_ING_HF, ing_after);
      rd(lbase(0) + L_EGR_HF, egr_after);
      polls++;
      if (status[9] == 1'b0 && !hf_at_or_after(ing_after, h)) fail($sformatf("ingress bank switched before ING_HF %0d", ing_after));
      if (status[9] == 1'b1 && hf_at_or_after(ing_hf, h)) fail($sformatf("ingress bank not switched at ING_HF %0d", ing_hf));
      if (status[10] == 1'b0 && !hf_at_or_after(egr_after, h)) fail($sformatf("egress bank switched before EGR_HF %0d", egr_after));
      if (status[10] == 1'b1 && hf_at_or_after(egr_hf, h)) fail($sformatf("egress bank not switched at EGR_HF %0d", egr_hf));
      if (status[0] && hf_at_or_after(ing_hf, h) && hf_at_or_after(egr_hf, h)) fail("commit still busy after both sides passed h");
      if (!status[0] && !(hf_at_or_after(ing_after, h) && hf_at_or_after(egr_after, h))) fail("commit done before both sides passed h");
      if (status[1] != status[0]) fail($sformatf("ACT_BANK %0d with BUSY %0d", status[1], status[0]));
      if (status[9] != last[9]) $display("ingress bank %0d at ING_HF %0d", status[9], ing_after);
      if (status[10] != last[10]) $display("egress bank %0d at EGR_HF %0d", status[10], egr_after);
      last = status;
    end
    if (status[0]) fail("commit across the wrap did not complete");
    $display("commit 2 completed at ING_HF %0d EGR_HF %0d, STATUS 0x%03x", ing_after, egr_after, status);
    expect_status(0, 0, 1, REF_BUSY, "after the commit completed");
    rd(R_IRQ_STATUS, value);
    if (!value[IRQ_COMMIT_DONE]) fail("no COMMIT_DONE interrupt for commit 2");
    wr(R_IRQ_STATUS, 32'h100);
    expect_reg(lbase(0) + L_AXC + 16, 0, "container 1 word 0 in the bank of two commits ago");
    expect_reg(lbase(0) + L_AXC, 1, "container 0 word 0 in the bank of two commits ago");
    expect_reg(lbase(0) + 4 * 2, v[64+:32], "scalar copy after commit 2");
    run_hyperframes(0, 1);
    if (mdl_first_pos[0][1] != longint'(h) * 256) fail($sformatf("first packet of the new flow at %0d, expected %0d",
                                                                   mdl_first_pos[0][1], longint'(h) * 256));

    // Refusals in table order, against a pending bank that equals the active one
    write_container_tables(0, 1);
    begin
      int fmt = 4;
      int nbf = 8;
      int scm = 16;
      int flow34 = L_FLOW + 32 * 34;
      int c0w0 = L_AXC;
      int c0w1 = L_AXC + 4;
      int c1w0 = L_AXC + 16;
      bit [31:0] fmt_ok = 32'(cfg[0].beat_bytes - 1) | (cfg[0].cwb << 8);
      bit [31:0] scm_ok = 32'(cfg[0].pcm) | (cfg[0].scm_max << 16);
      refuse_case("T/8 = 0", REF_FORMAT, '{fmt}, '{fmt_ok & ~32'h1F00});
      refuse_case("T/8 = 21", REF_FORMAT, '{fmt}, '{(fmt_ok & ~32'h1F00) | (21 << 8)});
      refuse_case("160 beats per basic frame", REF_BEATS, '{fmt}, '{32'h0000_0A00});
      refuse_case("N_bf = D - 1", REF_WINDOW, '{nbf}, '{32'(62 | (63 << 16))});
      refuse_case("P_cm 63", REF_PAYLOAD, '{flow34, scm}, '{32'(1 | (34 << 2)), (scm_ok & ~32'h7FF) | 63});
      refuse_case("P_cm 1501", REF_PAYLOAD, '{flow34, scm}, '{32'(1 | (34 << 2)), (scm_ok & ~32'h7FF) | 1501});
      refuse_case("N_bf N_c 12800", REF_PAYLOAD, '{nbf, c0w1}, '{32'(199 | (255 << 16)), 32'd64});
      refuse_case("T on slow C&M", REF_SCM_TS, '{flow34}, '{32'(3 | (34 << 2))});
      refuse_case("N_c = 0", REF_AXC, '{c0w1}, '{32'd0});
      refuse_case("container past the IQ area", REF_AXC, '{c0w0}, '{32'(1 | (460 << 16))});
      refuse_case("overlapping containers", REF_AXC, '{c1w0}, '{32'(1 | (16 << 16))});
      refuse_case("ring past 64 KB", REF_RING, '{L_FLOW + 16}, '{32'hFFF8});
      refuse_case("overlapping rings", REF_RING, '{L_FLOW + 32 + 16}, '{32'(cfg[0].ring_base[0])});
      refuse_case("HFN 150", REF_LABEL, '{fmt}, '{fmt_ok}, -2);
      rd(lbase(0) + L_ING_HF, ing_hf);
      refuse_case("label behind ING_HF", REF_LABEL, '{fmt}, '{fmt_ok}, (ing_hf + HF_MOD - 2) % HF_MOD);
      rd(lbase(0) + L_ING_HF, ing_hf);
      refuse_case("label at ING_HF", REF_LABEL, '{fmt}, '{fmt_ok}, ing_hf);
      rd(lbase(0) + L_ING_HF, ing_hf);
      refuse_case("label 400000 past ING_HF", REF_LABEL, '{fmt}, '{fmt_ok}, (ing_hf + 400000) % HF_MOD);
      refuse_case("FORMAT before WINDOW", REF_FORMAT, '{fmt, nbf}, '{fmt_ok & ~32'h1F00, 32'(62 | (63 << 16))});
      refuse_case("SCM_TS before AXC", REF_SCM_TS, '{flow34, c0w1}, '{32'(3 | (34 << 2)), 32'd0});
      refuse_case("WINDOW before RING", REF_WINDOW, '{nbf, L_FLOW + 16}, '{32'(62 | (63 << 16)), 32'hFFF8});
    end

    // An accepted commit clears REFUSED
    rd(lbase(0) + L_ING_HF, ing_hf);
    h = (ing_hf + 2) % HF_MOD;
    grid_origin[0] = longint'(h) * 256;
    wr(lbase(0) + L_COMMIT, 32'h8000_0000 | ((h % 150) << 16) | (h / 150));
    expect_status(0, 1, 0, 0, "after an accepted commit");
    status = 1;
    for (int i = 0; i < 2000 && status[0]; i++) rd(lbase(0) + L_STATUS, status);
    if (status[0] || status[1] != 1'b1) fail($sformatf("third commit ended with STATUS 0x%03x", status));
    expect_link_counter(0, LEV_CMT_REFUSED, refusals, "CMT_REFUSED");
    run_hyperframes(0, 1);

    freeze_far_end();
    check_link(0, 1024);
    check_flow_counters(0, 0, 0);
    check_flow_counters(0, 1, 0);
    rd(R_IRQ_STATUS, value);
    if (value[3:0] != 0 || value[19:16] != 0) fail($sformatf("IRQ_STATUS 0x%05x, error causes after a clean run", value));
  endtask

  // SHORT RUN: COUNTED REFUSAL, CRC ERROR AND A COMMIT ACROSS THE BFN WRAP
  task automatic test_regs_commit_wrap();
    /*verilator no_inline_task*/
    bit [31:0] status;
    bit [31:0] ing_hf;
    bit [1023:0] v;
    bit [31:0] fmt_ok;
    int h = 1;
    bf_period_milli = 40000;
    fast_link(0);
    cfg[0].lag = 0;
    cfg[0].alloc_rings();
    global_setup();

    // Tables are zero after reset, so only the nonzero words are written
    v = link_vector(0);
    fmt_ok = v[32+:32];
    for (int w = 0; w < 26; w++) wr(lbase(0) + 4 * w, v[32*w+:32]);
    write_nonzero_tables(0);
    update_iq_keep(0);
    commit_link(0, 4095, 147);
    start_framer(0, 4095, 147);
    run_hyperframes(0, 1);

    // The pending tables are still zero and are written again before the commit
    write_nonzero_tables(0);
    rd(lbase(0) + L_ING_HF, ing_hf);
    $display("commit issued at ING_HF %0d for label %0d", ing_hf, h);
    if (ing_hf < HF_MOD - 20) fail($sformatf("setup too slow, ING_HF %0d is not just before the wrap", ing_hf));
    grid_origin[0] = longint'(h) * 256;
    wr(lbase(0) + L_COMMIT, 32'h8000_0000 | (h << 16));
    expect_status(0, 1, 0, 0, "after a commit across the BFN wrap");
    status = 1;
    for (int i = 0; i < 3000 && status[0]; i++) rd(lbase(0) + L_STATUS, status);
    rd(lbase(0) + L_ING_HF, ing_hf);
    if (status[0] || status[1] != 1'b0) fail($sformatf("commit across the wrap ended with STATUS 0x%03x", status));
    else if (!hf_at_or_after(ing_hf, h)) fail($sformatf("commit completed at ING_HF %0d, before label %0d", ing_hf, h));

    // A label numerically far ahead lies behind ING_HF modulo 614400
    h = (ing_hf + 400000) % HF_MOD;
    wr(lbase(0) + L_COMMIT, 32'h8000_0000 | ((h % 150) << 16) | (h / 150));
    expect_status(0, 0, 1, REF_LABEL, $sformatf("after a commit for label %0d at ING_HF %0d", h, ing_hf));

    // Counted refusal and CRC error, flagged on irq
    wr(lbase(0) + 4, 32'h7);
    wr(lbase(0) + L_COMMIT, 32'h8000_0000 | (1 << 16));
    expect_status(0, 0, 1, REF_FORMAT, "after a commit with T/8 = 0");
    wr(lbase(0) + 4, fmt_ok);
    expect_link_counter(0, LEV_CMT_REFUSED, 2, "CMT_REFUSED");
    crc_error_frame(1, longint'(cycle));
    repeat (300) @(posedge clk);
    expect_port_counter(1, PEV_RX_CRC, 1, "RX_CRC");
    expect_irq_status(32'h2110, "after refused commits and a CRC error");
    expect_irq(0, "with every cause masked");
    wr(R_IRQ_ENABLE, 32'h000F_FFFF);
    expect_irq(1, "with every cause enabled");
    wr(R_IRQ_STATUS, 32'h2110);
    expect_irq(0, "after clearing every cause");
    wr(R_IRQ_ENABLE, 32'h0);
    freeze_far_end();
    check_link(0, 256);
    check_flow_counters(0, 0, 0);
  endtask

  // COMMITS WITH A CONTROL LAG, ONE OF THEM ENDING PAST THE BFN WRAP
  task automatic commit_and_wait(int l, int h, string name);
    bit [31:0] status;
    bit [31:0] value;
    bit [31:0] ing_hf;
    bit [31:0] egr_hf;
    longint limit = longint'(cycle) + longint'(16) * 256 * delay_cycles(1);
    grid_origin[l] = longint'(h) * 256;
    wr(R_IRQ_STATUS, 32'h100 << l);
    wr(lbase(l) + L_COMMIT, 32'h8000_0000 | ((h % 150) << 16) | (h / 150));
    expect_status(l, 1, 0, 0, $sformatf("after the commit %s", name));
    status = 1;
    while (status[0] && longint'(cycle) < limit) rd(lbase(l) + L_STATUS, status);
    rd(lbase(l) + L_ING_HF, ing_hf);
    rd(lbase(l) + L_EGR_HF, egr_hf);
    $display("commit %s for label %0d: BUSY %0d at ING_HF %0d EGR_HF %0d", name, h, status[0], ing_hf, egr_hf);
    if (status[0]) fail($sformatf("commit %s did not complete within 16 hyperframes", name));
    else if (!hf_at_or_after(egr_hf, (h + cfg[l].lag) % HF_MOD)) fail($sformatf("commit %s completed at EGR_HF %0d", name,
                                                                               egr_hf));
    rd(R_IRQ_STATUS, value);
    if (!status[0] && !value[IRQ_COMMIT_DONE+l]) fail($sformatf("no COMMIT_DONE for the commit %s", name));
  endtask

  task automatic test_regs_commit_lag();
    /*verilator no_inline_task*/
    bit [31:0] ing_hf;
    bf_period_milli = 40000;
    fast_link(0);
    global_setup();
    start_link(0, 4095, 135);
    run_hyperframes(0, 1);

    // Tables of the pending bank are still zero after the first commit
    write_nonzero_tables(0);
    rd(lbase(0) + L_ING_HF, ing_hf);
    commit_and_wait(0, (ing_hf + 2) % HF_MOD, "with h + L before the wrap");

    // The ingress passes the wrap while the egress still has to reach h + L
    rd(lbase(0) + L_ING_HF, ing_hf);
    if (ing_hf > HF_MOD - 3 || ing_hf < HF_MOD - 100) fail($sformatf("ING_HF %0d, too late for a label before the wrap",
                                                                     ing_hf));
    commit_and_wait(0, HF_MOD - 1, "with h + L past the wrap");
    run_hyperframes(0, 1);
    freeze_far_end();
    check_link(0, 256);
    check_flow_counters(0, 0, 0);
    expect_link_counter(0, LEV_CMT_REFUSED, 0, "CMT_REFUSED");
  endtask

  // TABLE WORDS THROUGH THE TABLE BUS WHILE ALL LINKS RUN
  task automatic test_regs_tables();
    /*verilator no_inline_task*/
    int table_base[] = '{L_MAP, L_AXC, L_MASK, L_FLOW, L_RXMAP};
    int table_words[] = '{256, 128, 256, 288, 64};
    bf_period_milli = 40000;
    for (int l = 0; l < 4; l++) begin
      fast_link(l);
      axc_flow(l, 1, 40, 64, 0, 1, 2);
      cfg[l].port_pri = l % 2;
      cfg[l].port_bak = 1 - l % 2;
    end
    global_setup();
    for (int l = 0; l < 4; l++) configure_link(l, 0, 0);
    for (int l = 0; l < 4; l++) start_framer(l, 0, 0);
    run_hyperframes(0, 1);

    for (int round = 0; round < 2; round++) begin
      for (int l = 0; l < 4; l++) begin
        int addr[$];
        bit [31:0] data[$];
        bit [31:0] field[$];
        foreach (table_base[t]) begin
          for (int i = 0; i < 6; i++) begin
            int word = $urandom_range(0, table_words[t] - 1);
            bit [31:0] mask = 32'hFFFF_FFFF;
            bit [31:0] value = $urandom;
            case (t)
              0: mask = 32'h0000_3FFF;
              1: begin
                bit [31:0] axc_mask[4] = '{32'h0FFF_0003, 32'h00FF_0FFF, 32'h0FFF_000F, 32'h0000_003F};
                mask = axc_mask[word % 4];
              end
              3: begin
                bit [31:0] flow_mask[8] = '{32'h0001_FFFF, 32'h7FFF_FFFF, 32'hFFFF_FFFF, 32'h0000_FFFF, 32'h0000_FFFF,
                                            32'h07FF_00FF, 32'h00FF_1FFF, 32'h0000_0000};
                mask = flow_mask[word % 8];
              end
              4: mask = 32'h0000_013F;
              default: ;
            endcase
            addr.push_back(lbase(l) + table_base[t] + 4 * word);
            data.push_back(value & mask);
            field.push_back(mask);
            wr(addr[$], value);
          end
        end
        for (int w = 26; w < 32; w++) begin
          addr.push_back(lbase(l) + 4 * w);
          data.push_back($urandom);
          field.push_back(32'hFFFF_FFFF);
          wr(addr[$], data[$]);
        end

        // A later write to the same word wins, so compare the last one; reserved bits are left to regs_apb
        foreach (addr[i]) begin
          bit last_write = 1;
          bit [31:0] value;
          for (int j = i + 1; j < addr.size(); j++) if (addr[j] == addr[i]) last_write = 0;
          if (!last_write) continue;
          rd(addr[i], value);
          if ((value & field[i]) != data[i]) fail($sformatf("link %0d pending word 0x%04x reads 0x%08x, fields 0x%08x", l,
                                                            addr[i] - lbase(l), value, data[i]));
        end
      end
    end
    run_hyperframes(0, 1);
    freeze_far_end();
    for (int l = 0; l < 4; l++) begin
      check_link(l, 256);
      check_flow_counters(l, 0, 0);
      check_flow_counters(l, 1, 0);
    end
  endtask

  task automatic run_test_regs(string name, output bit found);
    /*verilator no_inline_task*/
    found = 1;
    case (name)
      "regs_apb": test_regs_apb();
      "regs_irq": test_regs_irq();
      "regs_cnt_flow": test_regs_cnt_flow();
      "regs_cnt_link": test_regs_cnt_link();
      "regs_shed": test_regs_shed();
      "regs_tx_held": test_regs_tx_held();
      "regs_pkt_cap": test_regs_pkt_cap();
      "regs_pkt_nopage": test_regs_pkt_nopage();
      "regs_fco_overflow": test_regs_fco_overflow();
      "regs_bld_underrun": test_regs_bld_underrun();
      "regs_rx_overflow": test_regs_rx_overflow();
      "regs_cnt_events": test_regs_cnt_events();
      "regs_commit": test_regs_commit();
      "regs_tables": test_regs_tables();
      "regs_commit_wrap": test_regs_commit_wrap();
      "regs_commit_lag": test_regs_commit_lag();
      default: found = 0;
    endcase
  endtask
