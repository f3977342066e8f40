// Per-packet round-robin arbiter of the two parsers toward one link stream

module cj_prs_arb #(
    parameter W = 64
) (
    input  wire           clk,
    input  wire           rst_n,
    input  wire [    1:0] req_valid,
    input  wire [    1:0] req_last,
    input  wire [2*W-1:0] req_data,
    output wire [    1:0] arb_ready,
    output wire           arb_valid,
    output wire [  W-1:0] arb_data,
    input  wire           out_ready
);

  reg  locked;  // a packet is under way
  reg  owner;
  reg  prefer;

  wire sel = locked ? owner : (req_valid[prefer] ? prefer : !prefer);
  wire take = req_valid[sel] && out_ready;

  assign arb_valid = req_valid[sel];
  assign arb_data  = sel ? req_data[2*W-1:W] : req_data[W-1:0];
  assign arb_ready = {sel && take, !sel && take};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      locked <= 1'b0;
      owner  <= 1'b0;
      prefer <= 1'b0;
    end else if (take && req_last[sel]) begin
      locked <= 1'b0;
      prefer <= !sel;
    end else if (req_valid[sel]) begin
      locked <= 1'b1;
      owner  <= sel;
    end
  end

endmodule
