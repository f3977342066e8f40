// Cover points on the ports and links of the whole block

module cj_cover_top (
    input logic       clk,
    input logic       core_rst_n,
    input logic [1:0] tx_tvalid,
    input logic [1:0] tx_tready,
    input logic [1:0] tx_tlast,
    input logic [1:0] sch_port_failed,
    input logic [3:0] sch_link_port,
    input logic [3:0] reg_act_bank,
    input logic [3:0] bld_run
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!core_rst_n);

  // TX FRAME IN PROGRESS
  logic [1:0] in_frame;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      in_frame <= 2'b00;
    end else begin
      for (int p = 0; p < 2; p++) begin
        if (tx_tvalid[p] && tx_tready[p]) in_frame[p] <= !tx_tlast[p];
      end
    end
  end

  wire [1:0] fail_rise = sch_port_failed & ~$past(sch_port_failed);

  // Egress of every other link running
  wire [3:0] others_run = {
    &bld_run[2:0], bld_run[3] & bld_run[1] & bld_run[0], bld_run[3] & bld_run[2] & bld_run[0], &bld_run[3:1]
  };
  wire [3:0] bank_swap = reg_act_bank ^ $past(reg_act_bank);

  // PORT FAILURE
  c_port_fail :
  cover property (|fail_rise);
  c_port_fail_mid_frame :
  cover property (|(fail_rise & in_frame));
  c_link_moved :
  cover property ($changed(sch_link_port) && |sch_port_failed);
  c_port_restore :
  cover property (|(~sch_port_failed & $past(sch_port_failed)));

  // CONFIGURATION UNDER LOAD
  c_commit :
  cover property (|bank_swap);
  c_commit_under_load :
  cover property (|(bank_swap & others_run));

  // CORE RESET IN TRAFFIC
  // Sampled without the default disable, which would hide the reset itself.
  c_reset_in_traffic :
  cover property (disable iff (1'b0) !core_rst_n && $past(core_rst_n) && $past(|bld_run));

endmodule

bind cj_roe_top cj_cover_top u_cj_cover_top (
    .clk            (clk),
    .core_rst_n     (core_rst_n),
    .tx_tvalid      (tx_tvalid),
    .tx_tready      (tx_tready),
    .tx_tlast       (tx_tlast),
    .sch_port_failed(sch_port_failed),
    .sch_link_port  (sch_link_port),
    .reg_act_bank   (reg_act_bank),
    .bld_run        (bld_run)
);
