// Unit testbench of the parser payload length check

`timescale 1ns / 1ps

module tb_prs_len;

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic        reg_tbl_we = 1'b0;
  logic [ 1:0] reg_tbl_link = '0;
  logic [11:0] reg_tbl_addr = '0;
  logic [11:0] reg_tbl_wdata = '0;
  logic        reg_tbl_bank = 1'b0;
  logic        chk_valid = 1'b0;
  logic [ 1:0] chk_link = '0;
  logic        chk_bank = 1'b0;
  logic [ 4:0] chk_axc = '0;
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
  localparam int CHECKS = 20000;
  localparam int CLEAR_CHECKS = 400;  // fits in the 512 cycles of the sweep

  int nc_ref[4][2][32];
  int errors = 0;
  int checked = 0;
  int mismatched = 0;

  // TABLE BUS
  task automatic tbl_write(int link, int bank, int addr, int data);
    @(posedge clk);
    reg_tbl_we    <= 1'b1;
    reg_tbl_link  <= 2'(link);
    reg_tbl_bank  <= 1'(bank);
    reg_tbl_addr  <= 12'(addr);
    reg_tbl_wdata <= 12'(data);
    @(posedge clk);
    reg_tbl_we <= 1'b0;
  endtask

  bit expect_q[$];

  function automatic int payload_bytes(int nbf, int nc);
    return (nbf * nc + 7) / 8;
  endfunction

  // One check per cycle, lengths on, next to and away from the configured
  // one. A check during the sweep expects N_c zero.
  task automatic run_checks(int count, bit clearing);
    fork
      begin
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
          bytes = payload_bytes(nbf, nc);
          case ($urandom % 4)
            0, 1: pay = bytes;
            2: pay = bytes + (($urandom % 2) ? 1 : -1);
            default: pay = $urandom % 2048;
          endcase
          if (pay < 0) pay = 0;
          pay = pay % 2048;
          @(posedge clk);
          chk_valid   <= 1'b1;
          chk_link    <= 2'(link);
          chk_bank    <= 1'(bank);
          chk_axc     <= 5'(axc);
          chk_nbf_m1  <= 8'(nbf - 1);
          chk_pay_len <= 11'(pay);
          expect_q.push_back(pay != bytes);
          if (clearing && !prs_clr_busy) begin
            errors++;
            $display("check %0d issued after the sweep", i);
          end
        end
        @(posedge clk);
        chk_valid <= 1'b0;
      end
      begin
        // Verdict of the request the DUT took two cycles earlier
        bit pending[$];
        bit was_valid;
        bit expected;
        for (int cycle = 0; cycle < count + 10; cycle++) begin
          @(posedge clk);
          #0.1;
          pending.push_back(chk_valid);
          if (pending.size() > 2) begin
            was_valid = pending.pop_front();
            if (was_valid) begin
              expected = expect_q.pop_front();
              checked++;
              if (expected) mismatched++;
              if (len_bad !== expected) begin
                errors++;
                if (errors < 10) $display("check %0d: len_bad %0b, expected %0b", checked, len_bad, expected);
              end
            end else if (len_bad !== 1'b0) begin
              errors++;
              if (errors < 10) $display("len_bad without a request");
            end
          end
        end
      end
    join
  endtask

  // Mode power_up writes bank 0 only and checks bank 1 at its reset value of
  // zero, as well as checks made during the sweep. Run it with the RAMs at
  // random power-up values (+verilator+rand+reset+2).
  initial begin
    int seed;
    int expected_checks;
    bit power_up;
    string mode;
    if (!$value$plusargs("MODE=%s", mode)) mode = "all";
    power_up = (mode == "power_up");
    if (mode != "all" && !power_up) begin
      $display("unknown mode %s", mode);
      errors++;
    end
    expected_checks = CHECKS;
    seed = 1;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    if (power_up) begin
      run_checks(CLEAR_CHECKS, 1'b1);
      expected_checks += CLEAR_CHECKS;
    end

    // No table write while the sweep runs, as the register unit refuses APB
    // accesses for far longer
    while (prs_clr_busy) @(posedge clk);

    // N_c of every container, then writes to the other container words and the map that must not land
    for (int l = 0; l < 4; l++) begin
      for (int b = 0; b < 2; b++) begin
        for (int c = 0; c < 32; c++) begin
          if (power_up && b == 1) begin
            nc_ref[l][b][c] = 0;
          end else begin
            nc_ref[l][b][c] = 1 + ($urandom(seed) % 4095);
            seed++;
            tbl_write(l, b, AXC_WORD0 + 4 * c + 1, nc_ref[l][b][c]);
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

    run_checks(CHECKS, 1'b0);

    $display("%0d checks, %0d with a wrong length, %0d errors", checked, mismatched, errors);
    if (checked != expected_checks) errors++;
    if (errors == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
