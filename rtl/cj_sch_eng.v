// Port TX engine that fetches frames from the TX buffers, drives AXIS and handles port failure.

module cj_sch_eng (
    input wire clk,
    input wire rst_n,

    // PORT STATE
    input  wire        failed,
    input  wire [23:0] stall_limit,
    output wire        stall_fail,

    // FRAME TAKE
    output wire        take_ready,
    input  wire        take_valid,
    input  wire [ 1:0] take_link,
    input  wire [ 5:0] take_flow,
    input  wire [ 7:0] take_page,
    input  wire [10:0] take_len,
    input  wire        take_fcs,
    input  wire [15:0] take_stamp,

    // TX BUFFER READ, one lane per link
    output wire [  3:0] rd_req,
    output wire [ 11:0] rd_addr,
    input  wire [  3:0] rd_gnt,
    input  wire [  3:0] rd_valid,
    input  wire [511:0] rd_data,
    input  wire [ 31:0] rd_next,

    // PAGE FREE, one lane per link
    output wire [3:0] free_valid,
    output wire [7:0] free_page,
    input  wire [3:0] free_ready,
    input  wire       drain_push,
    input  wire [1:0] drain_link,
    input  wire [7:0] drain_page,
    output wire       drain_room,

    // REQUEUE
    output wire        rq_valid,
    output wire [ 1:0] rq_link,
    output wire [ 5:0] rq_flow,
    output wire [ 7:0] rq_page,
    output wire [10:0] rq_len,
    output wire        rq_fcs,
    output wire [15:0] rq_stamp,
    input  wire        rq_ready,
    output wire [ 3:0] held_links,

    // EVENTS
    output wire        ev_frame,
    output wire [10:0] ev_len,
    output wire        ev_abort,

    // AXIS
    output wire [63:0] tx_tdata,
    output wire [ 7:0] tx_tkeep,
    output wire        tx_tlast,
    output wire        tx_tuser,
    output wire        tx_tvalid,
    input  wire        tx_tready
);

  // The shared constant files define more names than this module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cj_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam WFIFO_PTR_W = 2;
  localparam WFIFO_CNT_W = 3;
  localparam [WFIFO_CNT_W:0] WFIFO_DEPTH = 4'd4;
  localparam FREE_PTR_W = 2;
  localparam FREE_CNT_W = 3;
  localparam [FREE_CNT_W:0] FREE_DEPTH = 4'd4;
  localparam WORDS_W = 7;  // up to 96 words of 16 bytes in a frame
  localparam STALL_W = 24;
  localparam STAMP_W = 16;
  localparam [3:0] LAST_PAGE_WORD = 4'd15;

  // FRAME SLOTS, the front is on the bus, the back is fetched behind it
  reg front_valid;
  reg [CJ_LINK_W-1:0] front_link;
  reg [CJ_FLOW_W-1:0] front_flow;
  reg [CJ_PAGE_W-1:0] front_page;
  reg [CJ_LEN_W-1:0] front_len;
  reg front_fcs;
  reg [STAMP_W-1:0] front_stamp;
  reg front_id;
  reg front_fetch;
  reg front_form;
  reg front_onbus;
  reg front_requeue;

  reg back_valid;
  reg [CJ_LINK_W-1:0] back_link;
  reg [CJ_FLOW_W-1:0] back_flow;
  reg [CJ_PAGE_W-1:0] back_page;
  reg [CJ_LEN_W-1:0] back_len;
  reg back_fcs;
  reg [STAMP_W-1:0] back_stamp;
  reg back_id;
  reg back_fetch;
  reg back_form;
  reg back_onbus;
  reg back_requeue;

  reg next_id;
  reg failed_q;
  reg flushing;

  // REQUEUE REGISTER
  reg rq_valid_q;
  reg [CJ_LINK_W-1:0] rq_link_q;
  reg [CJ_FLOW_W-1:0] rq_flow_q;
  reg [CJ_PAGE_W-1:0] rq_page_q;
  reg [CJ_LEN_W-1:0] rq_len_q;
  reg rq_fcs_q;
  reg [STAMP_W-1:0] rq_stamp_q;
  reg drain_room_q;

  // FETCH STATE
  reg fetch_active;
  reg [CJ_LINK_W-1:0] fetch_link;
  reg [CJ_PAGE_W-1:0] fetch_page;
  reg [3:0] fetch_word;
  reg [WORDS_W-1:0] fetch_left;
  reg [CJ_PAGE_W-1:0] fetch_next;
  reg req_q;
  reg [CJ_LINK_W-1:0] req_link;
  reg [11:0] req_addr;
  reg [2:0] inflight;

  // WORD FIFO
  reg [127:0] wfifo_mem[0:WFIFO_DEPTH-1];
  reg [WFIFO_PTR_W-1:0] wfifo_wr;
  reg [WFIFO_PTR_W-1:0] wfifo_rd;
  reg [WFIFO_CNT_W-1:0] wfifo_cnt;

  // FREE FIFO
  reg [CJ_LINK_W-1:0] free_link_mem[0:FREE_DEPTH-1];
  reg [CJ_PAGE_W-1:0] free_page_mem[0:FREE_DEPTH-1];
  reg [FREE_PTR_W-1:0] free_wr;
  reg [FREE_PTR_W-1:0] free_rd;
  reg [FREE_CNT_W-1:0] free_cnt;

  reg [STALL_W-1:0] stall_cnt;

  // FORMATTER
  wire word_pop;
  wire frame_start;
  wire close_busy;
  wire close_done;
  wire bus_busy;
  wire bus_end;
  wire bus_load;
  wire bus_load_id;

  wire fail_start = failed && !failed_q;

  // FRAME COMPLETION
  // A frame completes when its last beat is accepted, or at once when the port
  // fails with that beat already on the bus; the beat then completes nothing.
  wire complete = bus_end && (tx_tready || fail_start);
  wire orphan_set = fail_start && bus_end && !tx_tready;

  // TAKE
  wire [2:0] frames_held = {2'd0, front_valid} + {2'd0, back_valid};
  wire free_room_take = ({1'b0, free_cnt} + {1'b0, frames_held}) < FREE_DEPTH;
  wire quiet = !flushing && !close_busy && !front_requeue && !back_requeue && !rq_valid_q;
  wire slot_free = !front_valid || (!back_valid && front_fetch && !fetch_active);
  reg take_ready_q;
  reg take_q;
  wire take;

  // The slot state is registered before it gates a take, so a take never
  // waits on the slot update of the same cycle. Only a take or a failure can
  // close the slots again, and both are masked directly.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_ready_q <= 1'b0;
      take_q       <= 1'b0;
    end else begin
      take_ready_q <= quiet && free_room_take && slot_free;
      take_q       <= take;
    end
  end

  assign take_ready = take_ready_q && !take_q && !failed && !failed_q;
  assign take = take_ready && take_valid;
  wire take_to_front = !front_valid || (complete && !back_valid);

  // SLOT PICKS
  wire fetch_on_front = front_valid && !front_fetch;
  wire fetch_on_back = back_valid && !back_fetch && front_fetch;
  wire fetch_start = !fetch_active && !failed && !flushing && (fetch_on_front || fetch_on_back);

  wire form_on_front = front_valid && front_fetch && !front_form;
  wire form_on_back = back_valid && back_fetch && !back_form && front_form;
  wire frame_valid = !failed && !flushing && (form_on_front || form_on_back);

  // READ REQUESTS
  wire [3:0] req_link_onehot = 4'b0001 << req_link;
  wire gnt_now = req_q && |(rd_gnt & req_link_onehot);
  wire ret_now = |rd_valid;
  wire ret_keep = ret_now && !flushing && !fail_start;
  wire [WFIFO_CNT_W:0] slots_used = {1'b0, wfifo_cnt} + {1'b0, inflight} + {3'd0, gnt_now};
  wire issue = fetch_active && !failed && (!req_q || gnt_now) && (slots_used < WFIFO_DEPTH);

  wire [CJ_LEN_W-1:0] fetch_len = fetch_on_front ? front_len : back_len;
  wire [WORDS_W-1:0] fetch_words = fetch_len[CJ_LEN_W-1:4] + {6'd0, |fetch_len[3:0]};

  reg [127:0] ret_data;
  reg [CJ_PAGE_W-1:0] ret_next;
  always @(*) begin : b_return_mux
    integer link_idx;
    ret_data = 128'd0;
    ret_next = {CJ_PAGE_W{1'b0}};
    for (link_idx = 0; link_idx < CJ_LINKS; link_idx = link_idx + 1) begin
      if (rd_valid[link_idx]) begin
        ret_data = ret_data | rd_data[128*link_idx+:128];
        ret_next = ret_next | rd_next[8*link_idx+:8];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_active <= 1'b0;
      fetch_link   <= {CJ_LINK_W{1'b0}};
      fetch_page   <= {CJ_PAGE_W{1'b0}};
      fetch_word   <= 4'd0;
      fetch_left   <= {WORDS_W{1'b0}};
      fetch_next   <= {CJ_PAGE_W{1'b0}};
      req_q        <= 1'b0;
      req_link     <= {CJ_LINK_W{1'b0}};
      req_addr     <= 12'd0;
      inflight     <= 3'd0;
    end else begin
      inflight <= inflight + {2'd0, gnt_now} - {2'd0, ret_now};
      if (ret_now) begin
        fetch_next <= ret_next;
      end

      // A pending request is held until granted even after a failure.
      if (issue) begin
        req_q    <= 1'b1;
        req_link <= fetch_link;
        req_addr <= {fetch_page, fetch_word};
      end else if (gnt_now) begin
        req_q <= 1'b0;
      end

      if (fail_start || failed) begin
        fetch_active <= 1'b0;
      end else if (fetch_start) begin
        fetch_active <= 1'b1;
        fetch_link   <= fetch_on_front ? front_link : back_link;
        fetch_page   <= fetch_on_front ? front_page : back_page;
        fetch_word   <= 4'd0;
        fetch_left   <= fetch_words;
      end else if (issue) begin
        fetch_word   <= fetch_word + 4'd1;
        fetch_left   <= fetch_left - 1'b1;
        fetch_active <= (fetch_left != {{(WORDS_W - 1) {1'b0}}, 1'b1});
        if (fetch_word == LAST_PAGE_WORD) begin
          fetch_page <= fetch_next;
        end
      end
    end
  end

  assign rd_req  = {4{req_q}} & req_link_onehot;
  assign rd_addr = req_addr;

  // WORD FIFO
  always @(posedge clk) begin
    if (ret_keep) begin
      wfifo_mem[wfifo_wr] <= ret_data;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wfifo_wr  <= {WFIFO_PTR_W{1'b0}};
      wfifo_rd  <= {WFIFO_PTR_W{1'b0}};
      wfifo_cnt <= {WFIFO_CNT_W{1'b0}};
    end else if (fail_start) begin
      wfifo_wr  <= {WFIFO_PTR_W{1'b0}};
      wfifo_rd  <= {WFIFO_PTR_W{1'b0}};
      wfifo_cnt <= {WFIFO_CNT_W{1'b0}};
    end else begin
      if (ret_keep) begin
        wfifo_wr <= wfifo_wr + 1'b1;
      end
      if (word_pop) begin
        wfifo_rd <= wfifo_rd + 1'b1;
      end
      wfifo_cnt <= wfifo_cnt + {2'd0, ret_keep} - {2'd0, word_pop};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      failed_q <= 1'b1;
      flushing <= 1'b0;
    end else begin
      failed_q <= failed;
      if (fail_start) begin
        flushing <= 1'b1;
      end else if (flushing && inflight == 3'd0 && !req_q) begin
        flushing <= 1'b0;
      end
    end
  end

  // FORMATTER
  cj_sch_fmt u_fmt (
      .clk        (clk),
      .rst_n      (rst_n),
      .word_valid (wfifo_cnt != {WFIFO_CNT_W{1'b0}}),
      .word_data  (wfifo_mem[wfifo_rd]),
      .word_pop   (word_pop),
      .frame_valid(frame_valid),
      .frame_len  (form_on_front ? front_len : back_len),
      .frame_fcs  (form_on_front ? front_fcs : back_fcs),
      .frame_id   (form_on_front ? front_id : back_id),
      .frame_start(frame_start),
      .flush      (fail_start),
      .close_arm  (fail_start && front_valid && front_onbus && !complete),
      .orphan_set (orphan_set),
      .close_busy (close_busy),
      .close_done (close_done),
      .bus_busy   (bus_busy),
      .bus_end    (bus_end),
      .bus_load   (bus_load),
      .bus_load_id(bus_load_id),
      .tx_tdata   (tx_tdata),
      .tx_tkeep   (tx_tkeep),
      .tx_tlast   (tx_tlast),
      .tx_tuser   (tx_tuser),
      .tx_tvalid  (tx_tvalid),
      .tx_tready  (tx_tready)
  );

  // SLOT UPDATE
  wire front_onbus_set = bus_load && front_valid && (bus_load_id == front_id);
  wire back_onbus_set = bus_load && back_valid && (bus_load_id == back_id);
  wire rq_back = back_valid && back_requeue;
  wire rq_front = front_valid && front_requeue && !rq_back;
  wire rq_load = (rq_back || rq_front) && !rq_valid_q && !complete;
  wire rq_accept = rq_valid_q && rq_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      front_valid   <= 1'b0;
      front_link    <= {CJ_LINK_W{1'b0}};
      front_flow    <= {CJ_FLOW_W{1'b0}};
      front_page    <= {CJ_PAGE_W{1'b0}};
      front_len     <= {CJ_LEN_W{1'b0}};
      front_fcs     <= 1'b0;
      front_stamp   <= {STAMP_W{1'b0}};
      front_id      <= 1'b0;
      front_fetch   <= 1'b0;
      front_form    <= 1'b0;
      front_onbus   <= 1'b0;
      front_requeue <= 1'b0;
      back_valid    <= 1'b0;
      back_link     <= {CJ_LINK_W{1'b0}};
      back_flow     <= {CJ_FLOW_W{1'b0}};
      back_page     <= {CJ_PAGE_W{1'b0}};
      back_len      <= {CJ_LEN_W{1'b0}};
      back_fcs      <= 1'b0;
      back_stamp    <= {STAMP_W{1'b0}};
      back_id       <= 1'b0;
      back_fetch    <= 1'b0;
      back_form     <= 1'b0;
      back_onbus    <= 1'b0;
      back_requeue  <= 1'b0;
      next_id       <= 1'b0;
    end else begin
      if (complete) begin
        // the back moves to the front
        front_valid   <= back_valid;
        front_link    <= back_link;
        front_flow    <= back_flow;
        front_page    <= back_page;
        front_len     <= back_len;
        front_fcs     <= back_fcs;
        front_stamp   <= back_stamp;
        front_id      <= back_id;
        front_fetch   <= back_fetch || (fetch_start && fetch_on_back);
        front_form    <= back_form || (frame_start && form_on_back);
        front_onbus   <= back_onbus || back_onbus_set;
        front_requeue <= back_requeue || (fail_start && back_valid);
        back_valid    <= 1'b0;
        back_requeue  <= 1'b0;
      end else begin
        if (fetch_start && fetch_on_front) begin
          front_fetch <= 1'b1;
        end
        if (frame_start && form_on_front) begin
          front_form <= 1'b1;
        end
        if (front_onbus_set) begin
          front_onbus <= 1'b1;
        end
        if (fail_start && front_valid) begin
          front_requeue <= 1'b1;
        end
        if (fetch_start && fetch_on_back) begin
          back_fetch <= 1'b1;
        end
        if (frame_start && form_on_back) begin
          back_form <= 1'b1;
        end
        if (back_onbus_set) begin
          back_onbus <= 1'b1;
        end
        if (fail_start && back_valid) begin
          back_requeue <= 1'b1;
        end
        if (rq_load && rq_back) begin
          back_valid   <= 1'b0;
          back_requeue <= 1'b0;
        end
        if (rq_load && rq_front) begin
          front_valid   <= 1'b0;
          front_requeue <= 1'b0;
        end
      end

      if (take) begin
        next_id <= !next_id;
        if (take_to_front) begin
          front_valid   <= 1'b1;
          front_link    <= take_link;
          front_flow    <= take_flow;
          front_page    <= take_page;
          front_len     <= take_len;
          front_fcs     <= take_fcs;
          front_stamp   <= take_stamp;
          front_id      <= next_id;
          front_fetch   <= 1'b0;
          front_form    <= 1'b0;
          front_onbus   <= 1'b0;
          front_requeue <= 1'b0;
        end else begin
          back_valid   <= 1'b1;
          back_link    <= take_link;
          back_flow    <= take_flow;
          back_page    <= take_page;
          back_len     <= take_len;
          back_fcs     <= take_fcs;
          back_stamp   <= take_stamp;
          back_id      <= next_id;
          back_fetch   <= 1'b0;
          back_form    <= 1'b0;
          back_onbus   <= 1'b0;
          back_requeue <= 1'b0;
        end
      end
    end
  end

  // REQUEUE, back first so that the front ends up ahead of it
  // A frame leaves its slot for a register before it is offered, so the
  // queue update starts from flops. The register takes the next frame only
  // once it is empty, which costs a cycle per frame on a failure.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_valid_q <= 1'b0;
      rq_link_q  <= {CJ_LINK_W{1'b0}};
      rq_flow_q  <= {CJ_FLOW_W{1'b0}};
      rq_page_q  <= {CJ_PAGE_W{1'b0}};
      rq_len_q   <= {CJ_LEN_W{1'b0}};
      rq_fcs_q   <= 1'b0;
      rq_stamp_q <= {STAMP_W{1'b0}};
    end else if (rq_load) begin
      rq_valid_q <= 1'b1;
      rq_link_q  <= rq_back ? back_link : front_link;
      rq_flow_q  <= rq_back ? back_flow : front_flow;
      rq_page_q  <= rq_back ? back_page : front_page;
      rq_len_q   <= rq_back ? back_len : front_len;
      rq_fcs_q   <= rq_back ? back_fcs : front_fcs;
      rq_stamp_q <= rq_back ? back_stamp : front_stamp;
    end else if (rq_accept) begin
      rq_valid_q <= 1'b0;
    end
  end

  assign rq_valid = rq_valid_q;
  assign rq_link = rq_link_q;
  assign rq_flow = rq_flow_q;
  assign rq_page = rq_page_q;
  assign rq_len = rq_len_q;
  assign rq_fcs = rq_fcs_q;
  assign rq_stamp = rq_stamp_q;

  assign held_links = ({4{front_valid}} & (4'b0001 << front_link)) |
      ({4{back_valid}} & (4'b0001 << back_link)) |
      ({4{rq_valid_q}} & (4'b0001 << rq_link_q));

  // FREE FIFO, completions first, drains of shed links when there is room
  wire free_pop = (free_cnt != {FREE_CNT_W{1'b0}}) &&
      |(free_ready & (4'b0001 << free_link_mem[free_rd]));
  // Drains come only while the port is failed, when no frame can complete
  // except in the first cycle, so the room needs no tready term. The room is
  // registered and counts a drain in every cycle it was offered, because the
  // drain decision comes back too late to be added.
  wire [FREE_CNT_W:0] drain_fill = {1'b0, free_cnt} + {1'b0, frames_held} +
      {{FREE_CNT_W{1'b0}}, drain_room};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_room_q <= 1'b0;
    end else begin
      drain_room_q <= failed && (drain_fill < FREE_DEPTH);
    end
  end

  assign drain_room = drain_room_q && failed && failed_q;
  wire free_push = complete || drain_push;

  always @(posedge clk) begin
    if (free_push) begin
      free_link_mem[free_wr] <= complete ? front_link : drain_link;
      free_page_mem[free_wr] <= complete ? front_page : drain_page;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_wr  <= {FREE_PTR_W{1'b0}};
      free_rd  <= {FREE_PTR_W{1'b0}};
      free_cnt <= {FREE_CNT_W{1'b0}};
    end else begin
      if (free_push) begin
        free_wr <= free_wr + 1'b1;
      end
      if (free_pop) begin
        free_rd <= free_rd + 1'b1;
      end
      free_cnt <= free_cnt + {2'd0, free_push} - {2'd0, free_pop};
    end
  end

  assign free_valid = {4{free_cnt != {FREE_CNT_W{1'b0}}}} & (4'b0001 << free_link_mem[free_rd]);
  assign free_page  = free_page_mem[free_rd];

  // STALL DETECTION
  wire in_frame = bus_busy || (front_valid && front_onbus);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_cnt <= {STALL_W{1'b0}};
    end else if (in_frame && !tx_tready && !failed) begin
      if (stall_cnt != {STALL_W{1'b1}}) begin
        stall_cnt <= stall_cnt + 1'b1;
      end
    end else begin
      stall_cnt <= {STALL_W{1'b0}};
    end
  end

  assign stall_fail = (stall_limit != {STALL_W{1'b0}}) && (stall_cnt >= stall_limit);

  // STATUS AND EVENTS
  assign ev_frame = complete;
  assign ev_len = front_len + {8'd0, front_fcs, 2'b00};
  assign ev_abort = close_done;

endmodule
