// Port write properties

module mdc_port_write_props
  import mdc_pkg::*;
#(
    parameter int AXI_ID_W = 8,
    parameter int WR_BURSTS = 8,
    parameter int WBUF_DEPTH = 8,
    parameter bit CHECK_ORDER = 1'b1,
    localparam int WBUF_IDX_W = $clog2(WBUF_DEPTH)
) (
    input logic clk,
    input logic rst_n,
    input logic [AXI_ID_W-1:0] watch_id,
    input logic choose,

    // AXI write address, data and response
    input logic [AXI_ID_W-1:0] awid,
    input logic [AXI_ADDR_W-1:0] awaddr,
    input logic [7:0] awlen,
    input logic [2:0] awsize,
    input logic [1:0] awburst,
    input logic awvalid,
    input logic awready,
    input logic wvalid,
    input logic wready,
    input logic [AXI_ID_W-1:0] bid,
    input logic [1:0] bresp,
    input logic bvalid,
    input logic bready,

    // Capacity
    input logic two_ranks,
    input logic [4:0] row_bits,

    // Reads ahead of the writes
    input logic read_accepted,
    input logic read_split_done,

    // Staging lines
    input logic line_valid,
    input logic [WBUF_IDX_W-1:0] line_index,
    input logic line_accept,
    input logic [NUM_SUBCH-1:0] free_valid,
    input logic [NUM_SUBCH-1:0][WBUF_IDX_W-1:0] free_index,
    output logic watch_free
);

  localparam int PAGE_W = 12;
  localparam int SPAN_W = PAGE_W + 2;
  localparam int MODEL_DEPTH = WR_BURSTS + 2;
  localparam int MODEL_IDX_W = $clog2(MODEL_DEPTH);
  localparam int MODEL_COUNT_W = MODEL_IDX_W + 1;
  localparam int LINE_COUNT_W = 9;
  localparam int CAP_BASE_LOG2 = LINE_OFFSET_W + SUBCH_SEL_W + BG_W + COL_W + BANK_W;

  typedef struct packed {
    logic [PAGE_W-1:0] offset;
    logic [2:0] size;
    logic [7:0] len;
    logic error;
  } burst_model_t;

  burst_model_t model_q[MODEL_DEPTH];
  logic [MODEL_IDX_W-1:0] model_head_q;
  logic [MODEL_IDX_W-1:0] model_tail_q;
  logic [MODEL_COUNT_W-1:0] model_count_q;
  logic beat_started_q;
  logic [PAGE_W-1:0] beat_offset_q;
  logic [7:0] beat_count_q;
  logic [LINE_COUNT_W-1:0] unpopped_q;
  logic [7:0] reads_open_q;
  logic [MODEL_COUNT_W-1:0] watch_open_q;
  logic [MODEL_COUNT_W-1:0] open_q;

  logic tag_valid_q;
  logic [1:0] tag_resp_q;
  logic [MODEL_COUNT_W-1:0] tag_w_ahead_q;
  logic [MODEL_COUNT_W-1:0] tag_b_ahead_q;
  logic tag_w_done_q;
  logic [LINE_COUNT_W-1:0] tag_lines_q;
  logic [WBUF_DEPTH-1:0] tag_marked_q;
  logic [WBUF_DEPTH-1:0] staged_q;

  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic pop;
  logic [1:0] aw_resp;
  logic [SPAN_W-1:0] size_mask;
  logic [SPAN_W-1:0] last_byte;
  logic [6:0] cap_log2;
  logic outside;
  burst_model_t head;
  logic [PAGE_W-1:0] beat_offset;
  logic [PAGE_W-1:0] next_offset;
  logic beat_last;
  logic line_end;
  logic line_push;
  logic [LINE_COUNT_W-1:0] unpopped_next;
  logic tag_now;
  logic tag_w_end;
  logic tag_b;
  logic tag_pop;
  logic b_ok;
  logic [WBUF_DEPTH-1:0] freed;

  assign aw_fire = awvalid && awready;
  assign w_fire = wvalid && wready;
  assign b_fire = bvalid && bready;
  assign pop = line_valid && line_accept;

  // Expected response of the offered burst
  assign size_mask = (SPAN_W'(1) << awsize) - 1'b1;
  assign last_byte = (SPAN_W'(awaddr[PAGE_W-1:0]) & ~size_mask)
      + (SPAN_W'({1'b0, awlen} + 9'd1) << awsize) - 1'b1;
  assign cap_log2 = 7'(CAP_BASE_LOG2) + 7'(two_ranks) + 7'(row_bits);
  assign outside = cap_log2 < 7'(AXI_ADDR_W) && (awaddr >> cap_log2) != '0;

  always_comb begin
    if (awburst != BURST_INCR || awsize > 3'd5 || last_byte[SPAN_W-1:PAGE_W] != '0) begin
      aw_resp = RESP_SLVERR;
    end else if (outside) begin
      aw_resp = RESP_DECERR;
    end else begin
      aw_resp = RESP_OKAY;
    end
  end

  // Split the W burst into lines
  assign head = model_q[model_head_q];
  assign beat_offset = beat_started_q ? beat_offset_q : head.offset;
  assign next_offset = (beat_offset & ~PAGE_W'((1 << head.size) - 1)) + PAGE_W'(1 << head.size);
  assign beat_last = beat_count_q == head.len;
  assign line_end = beat_last || next_offset[PAGE_W-1:LINE_OFFSET_W]
      != beat_offset[PAGE_W-1:LINE_OFFSET_W];
  assign line_push = w_fire && line_end && !head.error;
  assign unpopped_next = unpopped_q + LINE_COUNT_W'(line_push) - LINE_COUNT_W'(pop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_head_q <= '0;
      model_tail_q <= '0;
      model_count_q <= '0;
      beat_started_q <= 1'b0;
      beat_offset_q <= '0;
      beat_count_q <= '0;
      unpopped_q <= '0;
      reads_open_q <= '0;
      watch_open_q <= '0;
      open_q <= '0;
    end else begin
      if (aw_fire) begin
        model_q[model_tail_q] <= '{
            offset: awaddr[PAGE_W-1:0],
            size: awsize,
            len: awlen,
            error: aw_resp != RESP_OKAY
        };
        model_tail_q <= model_tail_q == MODEL_IDX_W'(MODEL_DEPTH - 1) ? '0 : model_tail_q + 1'b1;
      end
      if (w_fire) begin
        beat_started_q <= !beat_last;
        beat_offset_q  <= next_offset;
        beat_count_q   <= beat_last ? 8'd0 : beat_count_q + 1'b1;
        if (beat_last) begin
          model_head_q <= model_head_q == MODEL_IDX_W'(MODEL_DEPTH - 1) ? '0 : model_head_q + 1'b1;
        end
      end
      model_count_q <= model_count_q + MODEL_COUNT_W'(aw_fire) - MODEL_COUNT_W'(w_fire && beat_last);
      unpopped_q <= unpopped_next;
      reads_open_q <= reads_open_q + 8'(read_accepted) - 8'(read_split_done);
      watch_open_q <= watch_open_q + MODEL_COUNT_W'(aw_fire && awid == watch_id)
          - MODEL_COUNT_W'(b_fire && bid == watch_id);
      open_q <= open_q + MODEL_COUNT_W'(aw_fire) - MODEL_COUNT_W'(b_fire);
    end
  end

  assign watch_free = open_q == '0 && !tag_valid_q;

  // Follow one burst of the watched ID
  assign tag_now = aw_fire && awid == watch_id && choose && !tag_valid_q;
  assign tag_w_end = tag_valid_q && !tag_w_done_q && tag_w_ahead_q == '0 && w_fire && beat_last;
  assign tag_b = tag_valid_q && b_fire && bid == watch_id && tag_b_ahead_q == '0;
  assign tag_pop = pop && (tag_now || (tag_valid_q && (!tag_w_done_q || tag_lines_q != '0)));
  assign b_ok = tag_w_done_q && tag_lines_q == '0 && tag_marked_q == '0 && bresp == tag_resp_q;

  always_comb begin
    freed = '0;
    for (int subch = 0; subch < NUM_SUBCH; subch++) begin
      if (free_valid[subch]) begin
        freed[free_index[subch]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_valid_q <= 1'b0;
      tag_resp_q <= RESP_OKAY;
      tag_w_ahead_q <= '0;
      tag_b_ahead_q <= '0;
      tag_w_done_q <= 1'b0;
      tag_lines_q <= '0;
      tag_marked_q <= '0;
    end else begin
      tag_marked_q <= (tag_marked_q & ~freed) | (tag_pop ? WBUF_DEPTH'(1) << line_index : '0);
      if (tag_pop && tag_w_done_q) begin
        tag_lines_q <= tag_lines_q - 1'b1;
      end
      if (tag_valid_q && !tag_w_done_q && w_fire && beat_last) begin
        if (tag_w_ahead_q == '0) begin
          tag_w_done_q <= 1'b1;
          tag_lines_q  <= unpopped_next;
        end else begin
          tag_w_ahead_q <= tag_w_ahead_q - 1'b1;
        end
      end
      if (tag_valid_q && b_fire && bid == watch_id && tag_b_ahead_q != '0) begin
        tag_b_ahead_q <= tag_b_ahead_q - 1'b1;
      end
      if (tag_b) begin
        tag_valid_q  <= 1'b0;
        tag_w_done_q <= 1'b0;
        tag_marked_q <= '0;
      end
      if (tag_now) begin
        tag_valid_q <= 1'b1;
        tag_resp_q <= aw_resp;
        tag_w_ahead_q <= model_count_q - MODEL_COUNT_W'(w_fire && beat_last);
        tag_b_ahead_q <= watch_open_q - MODEL_COUNT_W'(b_fire && bid == watch_id);
        tag_w_done_q <= 1'b0;
        tag_lines_q <= '0;
        tag_marked_q <= (staged_q & ~freed) | (pop ? WBUF_DEPTH'(1) << line_index : '0);
      end
    end
  end

  // Follow every staging line from the line output to its free
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      staged_q <= '0;
    end else begin
      staged_q <= (staged_q & ~freed) | (pop ? WBUF_DEPTH'(1) << line_index : '0);
    end
  end

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  // Start in reset
  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // Keep the users to their rules
  always_comb begin
    if (!rst_n) begin
      assume (!awvalid && !wvalid && !read_accepted && !read_split_done && free_valid == '0);
    end else begin
      assume (!read_split_done || reads_open_q != '0);
      for (int subch = 0; subch < NUM_SUBCH; subch++) begin
        assume (!free_valid[subch] || staged_q[free_index[subch]]);
      end
      assume (!(free_valid == '1 && free_index[0] == free_index[1]));
    end
  end

  always_ff @(posedge clk) begin
    if (started_q && $past(rst_n) && rst_n && $past(bvalid && !bready)) begin
      assert (bvalid && bid == $past(bid) && bresp == $past(bresp));
    end
  end

  // Check B order and staging line ownership
  always_comb begin
    if (started_q && rst_n) begin
      assert (!w_fire || model_count_q != '0);
      if (CHECK_ORDER) begin
        assert (!tag_b || b_ok);
      end
      assert (!pop || !staged_q[line_index]);
      assert (unpopped_q <= LINE_COUNT_W'(WBUF_DEPTH));
    end
  end

  // Reach a B behind an older burst of the same ID
  always_comb begin
    if (started_q && rst_n) begin
      cover (tag_b && b_ok && tag_resp_q == RESP_OKAY && watch_open_q > 1);
      cover (tag_b && b_ok && tag_resp_q != RESP_OKAY && watch_open_q > 1);
      cover (staged_q == '1);
    end
  end
`else
  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && bid == $past(
      bid
  ) && bresp == $past(
      bresp
  ))
  else $fatal(1, "%m failed");

  a_split_counted :
  assert property (@(posedge clk) disable iff (!rst_n) read_split_done |-> reads_open_q != '0)
  else $fatal(1, "%m failed");

  a_free_staged :
  assert property (@(posedge clk) disable iff (!rst_n)
      (freed & ~staged_q) == '0 && !(free_valid == '1 && free_index[0] == free_index[1]))
  else $fatal(1, "%m failed");

  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) w_fire |-> model_count_q != '0)
  else $fatal(1, "%m failed");

  a_b_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) tag_b |-> b_ok)
  else $fatal(1, "%m failed");

  a_line_once :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !staged_q[line_index])
  else $fatal(1, "%m failed");

  a_lines_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) unpopped_q <= LINE_COUNT_W'(WBUF_DEPTH))
  else $fatal(1, "%m failed");
`endif

endmodule
