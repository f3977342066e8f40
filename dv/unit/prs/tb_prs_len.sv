// Unit testbench of the parser payload length check

`timescale 1ns / 1ps

module tb_prs_len;

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic        reg_tbl_we = 1'b0;
  logic [ 1:0] reg_tbl_link = '0;
  logic [11:0] reg_tbl_addr = '0;
  logic [31:0] reg_tbl_wdata = '0;
  logic        reg_tbl_bank = 1'b0;
  logic        chk_valid = 1'b0;
  logic [ 1:0] chk_link = '0;
  logic        chk_bank = 1'b0;
  logic [ 5:0] chk_flow = '0;
  logic [ 7:0] chk_seg = '0;
  logic [ 7:0] chk_nbf_m1 = '0;
  logic [10:0] chk_pay_len = '0;
  logic [10:0] chk_pay_len_s1 = '0;
  logic [10:0] chk_pay_len_s2 = '0;
  logic        len_bad;
  logic        prs_clr_busy;
  logic [ 7:0] prs_clr_addr;
  logic [ 9:0] clr_cnt;

  always #1 clk = ~clk;

  // Clearing sweep of the parser, 512 cycles from reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) clr_cnt <= '0;
    else if (!clr_cnt[9]) clr_cnt <= clr_cnt + 10'd1;
  end

  assign prs_clr_busy = !clr_cnt[9];
  assign prs_clr_addr = clr_cnt[7:0];

  // The classifier gives the length with its stage 12 fields
  always @(posedge clk) begin
    chk_pay_len_s1 <= chk_pay_len;
    chk_pay_len_s2 <= chk_pay_len_s1;
  end

  cj_prs_len dut (.*);

  localparam int AXC_WORD0 = 'h200;
  localparam int FLOW_WORD0 = 'h400;  // word address of flow 0 word 0
  localparam int FLOW_VSD = 32;
  localparam int CHECKS = 20000;
  localparam int CTRL_ROUNDS = 8;
  localparam int CTRL_CHECKS = 2000;  // per round
  localparam int CLEAR_CHECKS = 400;  // fits in the 512 cycles of the sweep

  typedef struct {
    int link;
    int bank;
    int flow;  // 0 to 31 a container, 32 VSD, 33 Ctrl_AxC
    int seg;
    int nbf;
    int pay;
    bit bad;
  } check_t;

  int nc_ref[4][2][32];
  int khf_ref[4][2][2];
  int segb_ref[4][2][2];
  int v_ref[4][2][2];
  int errors = 0;
  int checked = 0;
  int mismatched = 0;
  int expected_checks = 0;
  int seed = 1;
  check_t plan_q[$];

  // TABLE BUS
  task automatic tbl_write(int link, int bank, int addr, int data);
    @(posedge clk);
    reg_tbl_we    <= 1'b1;
    reg_tbl_link  <= 2'(link);
    reg_tbl_bank  <= 1'(bank);
    reg_tbl_addr  <= 12'(addr);
    reg_tbl_wdata <= 32'(data);
    @(posedge clk);
    reg_tbl_we <= 1'b0;
  endtask

  function automatic int flow_addr(int flow, int word);
    return FLOW_WORD0 + 8 * flow + word;
  endfunction

  // Control flow words 5 and 6 with the other fields of the words set
  task automatic ctrl_write(int link, int bank, int index, int khf, int segb, int v);
    tbl_write(link, bank, flow_addr(FLOW_VSD + index, 5), 32'hF800_FF00 | (segb << 16) | khf);
    tbl_write(link, bank, flow_addr(FLOW_VSD + index, 6), 32'hFFFF_E000 | v);
    khf_ref[link][bank][index]  = khf;
    segb_ref[link][bank][index] = segb;
    v_ref[link][bank][index]    = v;
  endtask

  // REFERENCE
  function automatic int axc_bytes(int nbf, int nc);
    return (nbf * nc + 7) / 8;
  endfunction

  // Payload bytes the packetizer gives segment seg of the flow, -1 for none
  function automatic int ctrl_bytes(int khf, int segb, int v, int seg);
    if (v == 0 || khf == 0) return -1;
    if (v <= 1500) return (seg == 0) ? khf * v : -1;
    if (segb == 0 || seg * segb >= v) return -1;
    return (segb < v - seg * segb) ? segb : v - seg * segb;
  endfunction

  function automatic int clip_pay(int pay);
    if (pay < 0) return 0;
    return pay % 2048;
  endfunction

  function automatic void add_check(int link, int bank, int flow, int seg, int nbf, int pay, bit clearing);
    check_t c;
    int bytes;
    c.link = link;
    c.bank = bank;
    c.flow = flow;
    c.seg  = seg;
    c.nbf  = nbf;
    c.pay  = pay;
    if (flow < 32) begin
      bytes = axc_bytes(nbf, clearing ? 0 : nc_ref[link][bank][flow]);
    end else if (clearing) begin
      bytes = -1;
    end else begin
      bytes = ctrl_bytes(khf_ref[link][bank][flow-32], segb_ref[link][bank][flow-32],
                         v_ref[link][bank][flow-32], seg);
    end
    c.bad = (pay != bytes);
    plan_q.push_back(c);
  endfunction

  function automatic void add_lengths(int link, int bank, int flow, int seg, int lengths[$]);
    foreach (lengths[i]) add_check(link, bank, flow, seg, 1, lengths[i], 1'b0);
  endfunction

  // AxC checks with lengths on, next to and away from the configured one
  function automatic void add_axc_random(int count, bit clearing);
    int link;
    int bank;
    int axc;
    int nc;
    int nbf;
    int nbf_max;
    int bytes;
    int pay;
    for (int i = 0; i < count; i++) begin
      link = $urandom % 4;
      bank = $urandom % 2;
      axc  = $urandom % 32;
      nc   = clearing ? 0 : nc_ref[link][bank][axc];
      // Mostly N_bf that keeps the payload within a frame, sometimes any
      nbf_max = (nc == 0) ? 256 : 2047 * 8 / nc;
      if (nbf_max < 1 || nbf_max > 256 || $urandom % 8 == 0) nbf_max = 256;
      nbf   = 1 + ($urandom % nbf_max);
      bytes = axc_bytes(nbf, nc);
      case ($urandom % 4)
        0, 1: pay = bytes;
        2: pay = bytes + (($urandom % 2) ? 1 : -1);
        default: pay = $urandom % 2048;
      endcase
      add_check(link, bank, axc, $urandom % 256, nbf, clip_pay(pay), clearing);
    end
  endfunction

  // Control checks on a segment in range, the first one past it, or any,
  // with the configured length, one off or any length
  function automatic void add_ctrl_random(int count, bit clearing);
    int link;
    int bank;
    int index;
    int segs;
    int seg;
    int bytes;
    int pay;
    for (int i = 0; i < count; i++) begin
      link  = $urandom % 4;
      bank  = $urandom % 2;
      index = $urandom % 2;
      segs  = 1;
      if (v_ref[link][bank][index] > 1500 && segb_ref[link][bank][index] > 0) begin
        segs = (v_ref[link][bank][index] + segb_ref[link][bank][index] - 1) / segb_ref[link][bank][index];
      end
      case ($urandom % 8)
        0: seg = segs;
        1: seg = $urandom % 256;
        default: seg = $urandom % segs;
      endcase
      if (seg > 255) seg = 255;
      bytes = clearing ? -1 : ctrl_bytes(khf_ref[link][bank][index], segb_ref[link][bank][index],
                                         v_ref[link][bank][index], seg);
      if (bytes < 0) bytes = $urandom % 2048;
      case ($urandom % 4)
        0, 1: pay = bytes;
        2: pay = bytes + (($urandom % 2) ? 1 : -1);
        default: pay = $urandom % 2048;
      endcase
      add_check(link, bank, FLOW_VSD + index, seg, 1 + $urandom % 256, clip_pay(pay), clearing);
    end
  endfunction

  // Control words of every entry: V of every kind (zero, one packet per
  // hyperframe, segmented), K_hf and SEG zero now and then
  task automatic ctrl_random_config();
    int khf;
    int segb;
    int v;
    for (int l = 0; l < 4; l++) begin
      for (int b = 0; b < 2; b++) begin
        for (int k = 0; k < 2; k++) begin
          case ($urandom % 8)
            0: v = 0;
            1, 2, 3: v = 1 + $urandom % 1500;
            4: v = 1 + $urandom % 64;
            default: v = 1501 + $urandom % 6691;
          endcase
          khf  = ($urandom % 16 == 0) ? 0 : (($urandom % 2) ? 1 + $urandom % 4 : $urandom % 256);
          segb = ($urandom % 16 == 0) ? 0 : (($urandom % 4 == 0) ? $urandom % 2048 : 64 + $urandom % 1437);
          ctrl_write(l, b, k, khf, segb, v);
        end
      end
    end
  endtask

  // One check per cycle from the plan, verdict two cycles after each
  task automatic run_plan(bit clearing);
    int count = plan_q.size();
    bit expect_q[$];
    fork
      begin
        foreach (plan_q[i]) begin
          @(posedge clk);
          chk_valid   <= 1'b1;
          chk_link    <= 2'(plan_q[i].link);
          chk_bank    <= 1'(plan_q[i].bank);
          chk_flow    <= 6'(plan_q[i].flow);
          chk_seg     <= 8'(plan_q[i].seg);
          chk_nbf_m1  <= 8'(plan_q[i].nbf - 1);
          chk_pay_len <= 11'(plan_q[i].pay);
          expect_q.push_back(plan_q[i].bad);
          if (clearing && !prs_clr_busy) begin
            errors++;
            $display("check %0d issued after the sweep", i);
          end
        end
        @(posedge clk);
        chk_valid <= 1'b0;
      end
      begin
        bit pending[$];
        bit was_valid;
        bit expected;
        int seen = 0;
        for (int cycle = 0; cycle < count + 10; cycle++) begin
          @(posedge clk);
          #0.1;
          pending.push_back(chk_valid);
          if (pending.size() > 2) begin
            was_valid = pending.pop_front();
            if (was_valid) begin
              expected = expect_q.pop_front();
              seen++;
              checked++;
              if (expected) mismatched++;
              if (len_bad !== expected) begin
                errors++;
                if (errors < 20) begin
                  check_t c = plan_q[seen-1];
                  $display("check %0d: len_bad %0b, expected %0b (link %0d bank %0d flow %0d seg %0d nbf %0d pay %0d)",
                           checked, len_bad, expected, c.link, c.bank, c.flow, c.seg, c.nbf, c.pay);
                end
              end
            end else if (len_bad !== 1'b0) begin
              errors++;
              if (errors < 20) $display("len_bad without a request");
            end
          end
        end
      end
    join
    expected_checks += count;
    plan_q.delete();
  endtask

  // DIRECTED CONTROL CASES
  // Each entry holds one configuration, so a check names its case by link,
  // bank and flow. Bank 1 of link 0 differs from bank 0 so that the bank
  // input must select the copy.
  task automatic ctrl_directed();
    int seg_list[$] = '{0, 1, 126, 127, 128, 255};
    ctrl_write(0, 0, 0, 1, 1500, 64);  // V 64 as in rx_vsd_short
    ctrl_write(0, 1, 0, 2, 1500, 300);
    ctrl_write(0, 0, 1, 4, 0, 400);  // K_hf x V above 1500, so the packetizer sends none of that length
    ctrl_write(0, 1, 1, 1, 1000, 2400);  // segments 1000, 1000, 400
    ctrl_write(1, 0, 0, 1, 1500, 0);  // V zero
    ctrl_write(1, 0, 1, 0, 1500, 64);  // K_hf zero
    ctrl_write(1, 1, 0, 1, 0, 3000);  // SEG zero on a segmented flow
    ctrl_write(1, 1, 1, 1, 1500, 3000);  // two whole segments
    ctrl_write(2, 0, 0, 1, 2047, 8191);  // SEG above 1500
    ctrl_write(2, 0, 1, 255, 1500, 1500);  // K_hf x V beyond any payload
    ctrl_write(2, 1, 0, 1, 1500, 1501);  // last segment of one byte
    ctrl_write(2, 1, 1, 1, 1500, 1500);
    ctrl_write(3, 0, 0, 3, 1500, 500);
    ctrl_write(3, 0, 1, 7, 64, 1);
    ctrl_write(3, 1, 0, 1, 64, 8191);
    ctrl_write(3, 1, 1, 1, 1, 2000);  // segment index up to 255
    repeat (4) @(posedge clk);

    // Short, exact and long packets of one hyperframe
    add_lengths(0, 0, 32, 0, '{16, 63, 64, 65, 128, 1500});
    add_lengths(0, 1, 32, 0, '{64, 599, 600, 601});
    add_lengths(0, 0, 33, 0, '{400, 1499, 1500, 1599, 1600, 1601});

    // A segment index on a flow of one packet per hyperframe
    add_lengths(0, 0, 32, 1, '{16, 64});
    add_lengths(0, 0, 32, 255, '{64});
    add_lengths(0, 1, 32, 1, '{600});
    add_lengths(0, 0, 33, 1, '{1600});

    // Segments, the last one shorter, and indexes past V
    for (int seg = 0; seg < 5; seg++) add_lengths(0, 1, 33, seg, '{16, 400, 999, 1000, 1001});
    for (int seg = 0; seg < 3; seg++) add_lengths(1, 1, 33, seg, '{1500, 1501});
    for (int seg = 0; seg < 6; seg++) add_lengths(2, 0, 32, seg, '{3, 2046, 2047});
    for (int seg = 0; seg < 3; seg++) add_lengths(2, 1, 32, seg, '{1, 2, 1500});
    add_lengths(2, 0, 33, 0, '{1499, 1500, 1501, 2047});
    add_lengths(2, 1, 33, 0, '{1499, 1500, 1501});
    add_lengths(3, 0, 32, 0, '{1499, 1500, 1501});
    add_lengths(3, 0, 33, 0, '{1, 6, 7, 8});
    foreach (seg_list[i]) add_lengths(3, 1, 32, seg_list[i], '{63, 64});
    add_lengths(3, 1, 33, 0, '{1, 2});
    add_lengths(3, 1, 33, 254, '{1, 2});
    add_lengths(3, 1, 33, 255, '{1, 2});

    // No length at all
    add_lengths(1, 0, 32, 0, '{0, 1, 16, 64, 1500});
    add_lengths(1, 0, 33, 0, '{0, 1, 16, 64, 1500});
    add_lengths(1, 1, 32, 0, '{0, 1, 16, 64, 1500});

    // N_bf has no part in a control check
    for (int n = 1; n <= 256; n += 51) add_check(0, 0, 32, 0, n, 64, 0);
    run_plan(1'b0);

    // A write to word 5 or 6 leaves the other word alone
    tbl_write(0, 0, flow_addr(32, 5), 3);
    khf_ref[0][0][0] = 3;
    segb_ref[0][0][0] = 0;
    repeat (4) @(posedge clk);
    add_lengths(0, 0, 32, 0, '{64, 192});
    run_plan(1'b0);

    // K_hf zero also stops a segmented flow
    tbl_write(1, 0, flow_addr(33, 6), 3000);
    v_ref[1][0][1] = 3000;
    repeat (4) @(posedge clk);
    add_lengths(1, 0, 33, 0, '{64, 1500});
    run_plan(1'b0);
    tbl_write(1, 0, flow_addr(33, 5), 1 | (1500 << 16));
    khf_ref[1][0][1] = 1;
    repeat (4) @(posedge clk);
    add_lengths(1, 0, 33, 0, '{64, 1500});
    add_lengths(1, 0, 33, 1, '{1499, 1500});
    add_lengths(1, 0, 33, 2, '{0, 1500});
    run_plan(1'b0);
  endtask

  // Writes next to the control words that must not land
  task automatic stray_writes();
    for (int l = 0; l < 4; l++) begin
      for (int f = 31; f < 36; f++) begin
        for (int w = 0; w < 8; w++) begin
          if ((f == 32 || f == 33) && (w == 5 || w == 6)) continue;
          tbl_write(l, w % 2, flow_addr(f, w), 32'hFFFF_FFFF);
        end
      end
    end
  endtask

  // Mode power_up checks bank 1 of N_c at its reset value of zero, makes
  // checks during both sweeps, and runs with the RAMs at random power-up
  // values (+verilator+rand+reset+2). The control words are zero through a
  // sweep and after it until they are written.
  initial begin
    bit power_up;
    string mode;
    int ctrl_rounds;
    if (!$value$plusargs("MODE=%s", mode)) mode = "all";
    power_up = (mode == "power_up");
    if (mode != "all" && !power_up) begin
      $display("unknown mode %s", mode);
      errors++;
    end
    ctrl_rounds = power_up ? 2 : CTRL_ROUNDS;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    if (power_up) begin
      add_axc_random(CLEAR_CHECKS / 2, 1'b1);
      add_ctrl_random(CLEAR_CHECKS / 2, 1'b1);
      run_plan(1'b1);
    end

    // No table write while the sweep runs, as the register unit refuses APB
    // accesses for far longer
    while (prs_clr_busy) @(posedge clk);

    // Control words read as zero before they are written
    add_ctrl_random(200, 1'b1);
    run_plan(1'b0);

    // N_c of every container, then writes to the other container words and the map that must not land
    for (int l = 0; l < 4; l++) begin
      for (int b = 0; b < 2; b++) begin
        for (int c = 0; c < 32; c++) begin
          if (power_up && b == 1) begin
            nc_ref[l][b][c] = 0;
          end else begin
            nc_ref[l][b][c] = 1 + ($urandom(seed) % 4095);
            seed++;
            tbl_write(l, b, AXC_WORD0 + 4 * c + 1, 32'hFFFF_F000 | nc_ref[l][b][c]);
          end
        end
      end
    end
    for (int l = 0; l < 4; l++) begin
      for (int c = 0; c < 32; c++) begin
        tbl_write(l, c % 2, AXC_WORD0 + 4 * c, 'hfff);
        tbl_write(l, c % 2, AXC_WORD0 + 4 * c + 2, 'hfff);
        tbl_write(l, c % 2, AXC_WORD0 + 4 * c + 3, 'hfff);
        tbl_write(l, c % 2, 'h600 + c, 'hfff);
      end
    end
    repeat (4) @(posedge clk);

    ctrl_directed();

    // Random configurations, AxC and control checks mixed
    for (int r = 0; r < ctrl_rounds; r++) begin
      ctrl_random_config();
      if (r == 0) stray_writes();
      repeat (4) @(posedge clk);
      add_axc_random(CHECKS / ctrl_rounds, 1'b0);
      add_ctrl_random(CTRL_CHECKS, 1'b0);
      plan_q.shuffle();
      run_plan(1'b0);
    end

    // A core reset clears the control words: checks during the sweep and
    // after it see zero
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    add_ctrl_random(CLEAR_CHECKS, 1'b1);
    run_plan(1'b1);
    while (prs_clr_busy) @(posedge clk);
    add_ctrl_random(200, 1'b1);
    run_plan(1'b0);

    $display("%0d checks, %0d with a wrong length, %0d errors", checked, mismatched, errors);
    if (checked != expected_checks) errors++;
    if (errors == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
