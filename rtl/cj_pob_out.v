// Playout read engine: RAM reads of AxC and control jobs and their alignment

module cj_pob_out (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        ax_job_valid,
    output wire        ax_job_pop,
    input  wire [18:0] ax_job_bit,
    input  wire [11:0] ax_job_nbits,
    input  wire        ax_job_hit,
    output wire        ax_job_done,
    input  wire        cr_job_valid,
    output wire        cr_job_pop,
    input  wire [18:0] cr_job_bit,
    input  wire [11:0] cr_job_nbits,
    input  wire        cr_job_hit,
    output wire        cr_job_done,
    output wire        out_ram_req,
    output wire [12:0] out_ram_addr,
    input  wire        out_ram_gnt,
    input  wire [63:0] ram_rdata,
    output reg         pob_ax_valid,
    output reg  [63:0] pob_ax_data,
    output reg         pob_ax_last,
    output reg         pob_ax_hit,
    output reg         pob_cr_valid,
    output reg  [63:0] pob_cr_data,
    output reg         pob_cr_last,
    output reg         pob_cr_hit
);

  // CURRENT JOB
  reg         jb_busy;
  reg         jb_ctrl;
  reg         jb_hit;
  reg  [12:0] jb_w0;
  reg  [ 5:0] jb_sh;
  reg  [ 5:0] jb_rem;
  reg  [ 6:0] jb_tok;
  reg  [ 6:0] jb_ntok;
  reg         jb_rr;  // control goes next when both wait

  // TOKEN PIPELINE
  reg         tk_v_s1;
  reg         tk_ctrl_s1;
  reg         tk_hit_s1;
  reg         tk_prime_s1;
  reg         tk_last_s1;
  reg  [ 5:0] tk_sh_s1;
  reg  [ 5:0] tk_rem_s1;
  reg  [63:0] al_prev;

  wire        tk_go;
  wire        tk_last;
  wire        jb_load;
  wire        jb_pick_ctrl;
  wire [11:0] ld_nbits;
  wire        ld_hit;
  wire [18:0] ld_bit;
  wire [ 6:0] ld_words;


  // JOB SELECTION
  assign tk_go        = jb_busy && (!jb_hit || out_ram_gnt);
  assign tk_last      = jb_tok == jb_ntok - 7'd1;
  assign jb_load      = (!jb_busy || (tk_go && tk_last)) && (ax_job_valid || cr_job_valid);
  assign jb_pick_ctrl = cr_job_valid && (!ax_job_valid || jb_rr);
  assign ax_job_pop   = jb_load && !jb_pick_ctrl;
  assign cr_job_pop   = jb_load && jb_pick_ctrl;
  assign ld_nbits     = jb_pick_ctrl ? cr_job_nbits : ax_job_nbits;
  assign ld_hit       = jb_pick_ctrl ? cr_job_hit : ax_job_hit;
  assign ld_bit       = jb_pick_ctrl ? cr_job_bit : ax_job_bit;
  assign ld_words     = ld_nbits[11:6] + {5'd0, ld_nbits[5:0] != 6'd0};
  assign ax_job_done  = tk_go && tk_last && !jb_ctrl;
  assign cr_job_done  = tk_go && tk_last && jb_ctrl;

  // A hit reads one word more than it answers, so every answer word takes two RAM words
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jb_busy <= 1'b0;
      jb_ctrl <= 1'b0;
      jb_hit  <= 1'b0;
      jb_tok  <= 7'd0;
      jb_ntok <= 7'd0;
      jb_rr   <= 1'b0;
    end else begin
      if (jb_load) begin
        jb_busy <= 1'b1;
        jb_ctrl <= jb_pick_ctrl;
        jb_hit  <= ld_hit;
        jb_tok  <= 7'd0;
        jb_ntok <= ld_words + {6'd0, ld_hit};
        jb_rr   <= !jb_pick_ctrl;
      end else if (tk_go) begin
        if (tk_last) begin
          jb_busy <= 1'b0;
        end
        jb_tok <= jb_tok + 7'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (jb_load) begin
      jb_w0  <= ld_bit[18:6];
      jb_sh  <= ld_bit[5:0];
      jb_rem <= ld_nbits[5:0];
    end
  end

  assign out_ram_req  = jb_busy && jb_hit;
  assign out_ram_addr = jb_w0 + {6'd0, jb_tok};

  // TOKENS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tk_v_s1 <= 1'b0;
    end else begin
      tk_v_s1 <= tk_go;
    end
  end

  always @(posedge clk) begin
    tk_ctrl_s1  <= jb_ctrl;
    tk_hit_s1   <= jb_hit;
    tk_prime_s1 <= jb_hit && jb_tok == 7'd0;
    tk_last_s1  <= tk_last;
    tk_sh_s1    <= jb_sh;
    tk_rem_s1   <= jb_rem;
  end

  // ALIGNMENT
  // Answer word k is RAM word k shifted up by sh with the top of word k + 1 below it.
  wire [63:0] al_cur = {
    ram_rdata[7:0],
    ram_rdata[15:8],
    ram_rdata[23:16],
    ram_rdata[31:24],
    ram_rdata[39:32],
    ram_rdata[47:40],
    ram_rdata[55:48],
    ram_rdata[63:56]
  };
  /* verilator lint_off UNUSEDSIGNAL */
  wire [127:0] al_wide = {al_prev, al_cur} << tk_sh_s1;  // high half is the answer
  /* verilator lint_on UNUSEDSIGNAL */
  wire [63:0] al_mask = (tk_last_s1 && tk_rem_s1 != 6'd0) ? ~({64{1'b1}} >> tk_rem_s1) : {64{1'b1}};
  wire [63:0] al_be = al_wide[127:64] & al_mask;
  wire [ 63:0] al_word = tk_hit_s1 ? {al_be[7:0], al_be[15:8], al_be[23:16], al_be[31:24], al_be[39:32], al_be[47:40], al_be[55:48], al_be[63:56]} : 64'd0;
  wire al_out = tk_v_s1 && !tk_prime_s1;

  always @(posedge clk) begin
    if (tk_v_s1 && tk_hit_s1) begin
      al_prev <= al_cur;
    end
  end

  // OUTPUTS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pob_ax_valid <= 1'b0;
      pob_cr_valid <= 1'b0;
    end else begin
      pob_ax_valid <= al_out && !tk_ctrl_s1;
      pob_cr_valid <= al_out && tk_ctrl_s1;
    end
  end

  always @(posedge clk) begin
    if (al_out && !tk_ctrl_s1) begin
      pob_ax_data <= al_word;
      pob_ax_last <= tk_last_s1;
      pob_ax_hit  <= tk_hit_s1;
    end
    if (al_out && tk_ctrl_s1) begin
      pob_cr_data <= al_word;
      pob_cr_last <= tk_last_s1;
      pob_cr_hit  <= tk_hit_s1;
    end
  end

endmodule
