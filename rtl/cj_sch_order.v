// Close-order queue of the queued AxC descriptors of one link.

module cj_sch_order #(
    parameter DEPTH_AW = 8,
    parameter FLOW_W   = 5,
    parameter STAMP_W  = 16
) (
    input wire clk,
    input wire rst_n,
    input wire [STAMP_W-1:0] now,

    // OPERATIONS, at most one per cycle
    input wire               push_valid,
    input wire [ FLOW_W-1:0] push_flow,
    input wire [STAMP_W-1:0] push_stamp,
    input wire               pop_valid,
    input wire               ins_valid,
    input wire [ FLOW_W-1:0] ins_flow,
    input wire [STAMP_W-1:0] ins_stamp,

    // HEAD
    output wire               head_valid,
    output wire               head_busy,
    output wire [ FLOW_W-1:0] head_flow,
    output wire [STAMP_W-1:0] head_stamp,
    output wire [STAMP_W-1:0] head_age,
    output wire [ DEPTH_AW:0] count
);

  localparam ENTRY_W = FLOW_W + STAMP_W;
  localparam [STAMP_W-1:0] AGE_MAX = {STAMP_W{1'b1}};

  reg  [DEPTH_AW-1:0] rd_ptr;
  reg  [DEPTH_AW-1:0] wr_ptr;
  reg  [  DEPTH_AW:0] count_q;
  reg                 reload_q;
  reg                 valid_q;
  reg  [  FLOW_W-1:0] flow_q;
  reg  [ STAMP_W-1:0] stamp_q;
  reg  [ STAMP_W-1:0] age_q;
  wire [ ENTRY_W-1:0] rdata;

  wire [DEPTH_AW-1:0] front_ptr = rd_ptr - 1'b1;
  wire [DEPTH_AW-1:0] next_ptr = rd_ptr + 1'b1;
  wire                was_empty = (count_q == {(DEPTH_AW + 1) {1'b0}});
  wire                more_left = (count_q > {{DEPTH_AW{1'b0}}, 1'b1});

  // STORAGE
  wire                ram_wen = push_valid || ins_valid;
  wire [DEPTH_AW-1:0] ram_waddr = ins_valid ? front_ptr : wr_ptr;
  wire [ ENTRY_W-1:0] ram_wdata = ins_valid ? {ins_flow, ins_stamp} : {push_flow, push_stamp};

  cj_ram_dp #(
      .DW(ENTRY_W),
      .AW(DEPTH_AW)
  ) u_order_ram (
      .clk  (clk),
      .wen  (ram_wen),
      .waddr(ram_waddr),
      .wdata(ram_wdata),
      .ren  (pop_valid),
      .raddr(next_ptr),
      .rdata(rdata)
  );

  // POINTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr   <= {DEPTH_AW{1'b0}};
      wr_ptr   <= {DEPTH_AW{1'b0}};
      count_q  <= {(DEPTH_AW + 1) {1'b0}};
      reload_q <= 1'b0;
    end else begin
      reload_q <= pop_valid && more_left;
      if (push_valid) begin
        wr_ptr  <= wr_ptr + 1'b1;
        count_q <= count_q + 1'b1;
      end else if (ins_valid) begin
        rd_ptr  <= front_ptr;
        count_q <= count_q + 1'b1;
      end else if (pop_valid) begin
        rd_ptr  <= next_ptr;
        count_q <= count_q - 1'b1;
      end
    end
  end

  // HEAD REGISTER
  // A requeue in the cycle that a reload lands wins, because its entry goes
  // in front of the reloaded one.
  wire load_ins = ins_valid;
  wire load_ram = !ins_valid && reload_q;
  wire load_push = !ins_valid && !reload_q && push_valid && was_empty;
  wire [STAMP_W-1:0] load_stamp = load_ins ? ins_stamp : (load_ram ? rdata[STAMP_W-1:0] : push_stamp);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
      flow_q  <= {FLOW_W{1'b0}};
      stamp_q <= {STAMP_W{1'b0}};
      age_q   <= {STAMP_W{1'b0}};
    end else begin
      if (load_ins || load_ram || load_push) begin
        valid_q <= 1'b1;
        stamp_q <= load_stamp;
        age_q   <= now - load_stamp;
        if (load_ins) begin
          flow_q <= ins_flow;
        end else if (load_ram) begin
          flow_q <= rdata[ENTRY_W-1:STAMP_W];
        end else begin
          flow_q <= push_flow;
        end
      end else begin
        if (pop_valid) begin
          valid_q <= 1'b0;
        end
        if (age_q != AGE_MAX) begin
          age_q <= age_q + 1'b1;
        end
      end
    end
  end

  assign head_valid = valid_q;
  assign head_busy  = reload_q;
  assign head_flow  = flow_q;
  assign head_stamp = stamp_q;
  assign head_age   = age_q;
  assign count      = count_q;

endmodule
