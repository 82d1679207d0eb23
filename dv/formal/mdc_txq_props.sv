// Transaction queue properties

module mdc_txq_props
  import mdc_pkg::*;
#(
    parameter int LINE_KEY_W = RANK_W + BG_W + BANK_W + ROW_W + COL_W
) (
    input logic clk,
    input logic rst_n,
    input logic [LINE_KEY_W-1:0] watch_key,

    // Admission
    input logic grant,
    input logic free_valid,
    input logic [QIDX_W-1:0] free_idx,
    input logic adm_valid,
    input logic [QIDX_W-1:0] adm_idx,
    input line_kind_e adm_kind,
    input logic [LINE_KEY_W-1:0] adm_key,

    // Column commands and the state shown to the scheduler
    input logic col_valid,
    input logic [QIDX_W-1:0] col_idx,
    input tag_kind_e col_kind,
    input logic [MERGE_IDX_W-1:0] col_merge_idx,
    input logic [QDEPTH-1:0] col_read,
    input logic [QDEPTH-1:0] col_write,
    input logic [QDEPTH-1:0] hazard_clear,
    input logic [QDEPTH-1:0] starved,
    input tag_kind_e [QDEPTH-1:0] tag_kind,
    input logic merge_free_next,
    input logic [MERGE_IDX_W-1:0] merge_free_idx,

    // Verdicts and write completion
    input logic dec_valid,
    input logic [QIDX_W-1:0] dec_idx,
    input line_action_e dec_action,
    input logic ack_valid,
    input logic [QIDX_W-1:0] ack_idx,
    input logic out_valid,
    input logic [QIDX_W-1:0] out_idx,
    output logic watch_free
);

  typedef enum logic [2:0] {
    SHADOW_IDLE,
    SHADOW_READ_WAIT,
    SHADOW_READ_ISSUED,
    SHADOW_WRITE_WAIT,
    SHADOW_WRITE_ISSUED
  } shadow_e;

  shadow_e [QDEPTH-1:0] state_q;
  logic [QDEPTH-1:0] acked_q;
  logic [QDEPTH-1:0] read_out_q;
  logic [QDEPTH-1:0] watched_q;
  logic [QDEPTH-1:0] was_read_q;
  logic [QDEPTH-1:0] had_ahead_q;
  logic [QDEPTH-1:0] issued_q;
  logic [QDEPTH-1:0][QDEPTH-1:0] ahead_q;
  logic [QDEPTH-1:0] avail_q;
  logic [QDEPTH-1:0] hold_q;
  logic [QDEPTH-1:0] avail_d;
  logic free_valid_expect_q;
  logic [MERGE_DEPTH-1:0] merge_owned_q;
  logic [MERGE_DEPTH-1:0] merge_owned_d;
  logic [QDEPTH-1:0] merge_held_q;
  logic [QDEPTH-1:0][MERGE_IDX_W-1:0] merge_line_q;
  logic merge_free_now_q;
  logic grant_q;
  logic [QIDX_W-1:0] grant_idx_q;

  logic [QDEPTH-1:0] held;
  logic [QDEPTH-1:0] ack_now;
  logic [QDEPTH-1:0] out_now;
  logic [QDEPTH-1:0] read_free;
  logic [QDEPTH-1:0] write_free;
  logic [QDEPTH-1:0] free_now;
  logic [QDEPTH-1:0] retry_now;
  logic [QDEPTH-1:0] younger_queued;
  logic watched_issue;
  logic watched_ahead;
  logic issue_ok;
  logic verdict_ok;
  logic ack_ok;
  logic out_ok;

  // Decode the events of every entry
  always_comb begin
    for (int entry = 0; entry < QDEPTH; entry++) begin
      held[entry] = state_q[entry] != SHADOW_IDLE;
      ack_now[entry] = ack_valid && ack_idx == QIDX_W'(entry);
      out_now[entry] = out_valid && out_idx == QIDX_W'(entry);
      read_free[entry] = dec_valid && dec_idx == QIDX_W'(entry) && dec_action == ACTION_FREE;
      retry_now[entry] = dec_valid && dec_idx == QIDX_W'(entry) && dec_action == ACTION_RETRY;
      write_free[entry] = state_q[entry] == SHADOW_WRITE_ISSUED && (ack_now[entry] || out_now[entry])
          && (acked_q[entry] || ack_now[entry]) && (read_out_q[entry] || out_now[entry]);
    end
    free_now = read_free | write_free;
  end

  // Follow every entry through its life
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= {QDEPTH{SHADOW_IDLE}};
      acked_q <= '0;
      read_out_q <= '0;
      watched_q <= '0;
      was_read_q <= '0;
      had_ahead_q <= '0;
      issued_q <= '0;
      ahead_q <= '0;
    end else begin
      for (int entry = 0; entry < QDEPTH; entry++) begin
        if (col_valid && col_idx == QIDX_W'(entry)) begin
          state_q[entry] <= state_q[entry] == SHADOW_WRITE_WAIT ? SHADOW_WRITE_ISSUED
              : SHADOW_READ_ISSUED;
          issued_q[entry] <= 1'b1;
        end
        if (dec_valid && dec_idx == QIDX_W'(entry)) begin
          if (dec_action == ACTION_MERGE || dec_action == ACTION_WRITE_BACK) begin
            state_q[entry] <= SHADOW_WRITE_WAIT;
            was_read_q[entry] <= 1'b1;
          end else if (dec_action == ACTION_RETRY) begin
            state_q[entry] <= SHADOW_READ_WAIT;
          end
        end
        if (ack_now[entry]) begin
          acked_q[entry] <= 1'b1;
        end
        if (out_now[entry]) begin
          read_out_q[entry] <= 1'b1;
        end
        if (free_now[entry]) begin
          state_q[entry]   <= SHADOW_IDLE;
          watched_q[entry] <= 1'b0;
        end

        // Drop a freed entry from the order of the others
        for (int other = 0; other < QDEPTH; other++) begin
          if (free_now[other]) begin
            ahead_q[entry][other] <= 1'b0;
          end
        end

        if (adm_valid && adm_idx == QIDX_W'(entry)) begin
          state_q[entry] <= adm_kind == LINE_WRITE ? SHADOW_WRITE_WAIT : SHADOW_READ_WAIT;
          acked_q[entry] <= 1'b0;
          read_out_q[entry] <= 1'b0;
          was_read_q[entry] <= adm_kind == LINE_RMW;
          issued_q[entry] <= 1'b0;
          watched_q[entry] <= adm_key == watch_key;
          ahead_q[entry] <= adm_key == watch_key ? watched_q & held & ~free_now : '0;
          had_ahead_q[entry] <= adm_key == watch_key && (watched_q & held & ~free_now) != '0;
        end
      end
    end
  end

  // Expect the free list the queue should offer
  always_comb begin
    avail_d = avail_q | hold_q;
    if (grant) begin
      avail_d[free_idx] = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      avail_q <= '1;
      hold_q <= '0;
      free_valid_expect_q <= 1'b1;
      grant_q <= 1'b0;
      grant_idx_q <= '0;
    end else begin
      avail_q <= avail_d;
      hold_q <= free_now;
      free_valid_expect_q <= avail_d != '0;
      grant_q <= grant;
      grant_idx_q <= free_idx;
    end
  end

  // Follow the owner of every merge line
  always_comb begin
    merge_owned_d = merge_owned_q;
    if (col_valid && col_kind == TAG_RMW_READ) begin
      merge_owned_d[col_merge_idx] = 1'b1;
    end
    for (int entry = 0; entry < QDEPTH; entry++) begin
      if ((free_now[entry] || retry_now[entry]) && merge_held_q[entry]) begin
        merge_owned_d[merge_line_q[entry]] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      merge_owned_q <= '0;
      merge_held_q <= '0;
      merge_line_q <= '0;
      merge_free_now_q <= 1'b1;
    end else begin
      merge_owned_q <= merge_owned_d;
      merge_free_now_q <= merge_free_next;
      for (int entry = 0; entry < QDEPTH; entry++) begin
        if (free_now[entry] || retry_now[entry]) begin
          merge_held_q[entry] <= 1'b0;
        end
        if (col_valid && col_idx == QIDX_W'(entry) && col_kind == TAG_RMW_READ) begin
          merge_held_q[entry] <= 1'b1;
          merge_line_q[entry] <= col_merge_idx;
        end
      end
    end
  end

  assign watch_free = held == '0;

  // Find watched entries that a younger queued entry of the line waits behind
  always_comb begin
    for (int entry = 0; entry < QDEPTH; entry++) begin
      younger_queued[entry] = 1'b0;
      for (int other = 0; other < QDEPTH; other++) begin
        younger_queued[entry] = younger_queued[entry] || (held[other] && ahead_q[other][entry]);
      end
    end
  end

  // Check a column command of the watched line against older entries
  assign watched_issue = col_valid && watched_q[col_idx];
  assign watched_ahead = (ahead_q[col_idx] & held) != '0;

  // Rules for the scheduler, the data path and the admission stage
  assign issue_ok = hazard_clear[col_idx] && col_kind == tag_kind[col_idx]
      && (state_q[col_idx] == SHADOW_READ_WAIT || state_q[col_idx] == SHADOW_WRITE_WAIT)
      && (col_kind != TAG_RMW_READ || (merge_free_now_q && col_merge_idx == merge_free_idx));
  assign verdict_ok = state_q[dec_idx] == SHADOW_READ_ISSUED;
  assign ack_ok = state_q[ack_idx] == SHADOW_WRITE_ISSUED && !acked_q[ack_idx];
  assign out_ok = state_q[out_idx] == SHADOW_WRITE_ISSUED && !read_out_q[out_idx];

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
      assume (!grant && !col_valid && !dec_valid && !ack_valid && !out_valid);
    end else begin
      assume (!grant || free_valid);
      assume (adm_valid == grant_q);
      assume (!adm_valid || adm_idx == grant_idx_q);
      assume (!col_valid || issue_ok);
      assume (!dec_valid || verdict_ok);
      assume (!ack_valid || ack_ok);
      assume (!out_valid || out_ok);
    end
  end

  // Check order, entry state, free list and merge lines
  always_comb begin
    if (started_q && rst_n) begin
      assert (!(watched_issue && col_kind != TAG_WRITE) || !watched_ahead);
      assert (!(watched_issue && col_kind == TAG_WRITE) || !watched_ahead);
      assert (!(watched_issue && col_kind == TAG_WRITE && was_read_q[col_idx]) || !watched_ahead);
      assert (!adm_valid || !held[adm_idx]);
      for (int entry = 0; entry < QDEPTH; entry++) begin
        assert (!(watched_q[entry] && held[entry] && (hazard_clear[entry] || issued_q[entry]))
            || (ahead_q[entry] & held) == '0);
      end
      assert (free_valid == free_valid_expect_q);
      assert (!free_valid || avail_q[free_idx]);
      assert (merge_free_next == (merge_owned_d != '1));
      assert (!merge_free_now_q || !merge_owned_q[merge_free_idx]);
      for (int entry = 0; entry < QDEPTH; entry++) begin
        assert (col_read[entry] == (state_q[entry] == SHADOW_READ_WAIT));
        assert (col_write[entry] == (state_q[entry] == SHADOW_WRITE_WAIT));
        assert (!(held[entry] && younger_queued[entry]) || starved[entry]);
      end
    end
  end

  // Reach two waiting entries of the line and a merged write behind an older one
  logic [QIDX_W:0] watched_count;

  always_comb begin
    watched_count = '0;
    for (int entry = 0; entry < QDEPTH; entry++) begin
      watched_count = watched_count + (QIDX_W + 1)'(watched_q[entry] && held[entry]);
    end
  end

  always_comb begin
    if (started_q && rst_n) begin
      cover (watched_count == (QIDX_W + 1)'(QDEPTH > 2 ? 3 : 2));
      cover (watched_issue && had_ahead_q[col_idx] && col_kind == TAG_WRITE && was_read_q[col_idx]);
      cover (watched_issue && had_ahead_q[col_idx] && col_kind != TAG_WRITE);
    end
  end
`else
  // Keep the users to their rules
  a_grant_free :
  assert property (@(posedge clk) disable iff (!rst_n) grant |-> free_valid)
  else $fatal(1, "%m failed");

  a_admit_granted :
  assert property (@(posedge clk) disable iff (!rst_n)
      adm_valid == grant_q && (!adm_valid || adm_idx == grant_idx_q))
  else $fatal(1, "%m failed");

  a_issue_rule :
  assert property (@(posedge clk) disable iff (!rst_n) col_valid |-> issue_ok)
  else $fatal(1, "%m failed");

  a_verdict_rule :
  assert property (@(posedge clk) disable iff (!rst_n) dec_valid |-> verdict_ok)
  else $fatal(1, "%m failed");

  a_ack_rule :
  assert property (@(posedge clk) disable iff (!rst_n) ack_valid |-> ack_ok)
  else $fatal(1, "%m failed");

  a_out_rule :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_ok)
  else $fatal(1, "%m failed");

  // Check the order of one line
  a_read_behind_older :
  assert property (@(posedge clk) disable iff (!rst_n)
      watched_issue && col_kind != TAG_WRITE |-> !watched_ahead)
  else $fatal(1, "%m failed");

  a_write_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      watched_issue && col_kind == TAG_WRITE |-> !watched_ahead)
  else $fatal(1, "%m failed");

  a_merged_write_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      watched_issue && col_kind == TAG_WRITE && was_read_q[col_idx] |-> !watched_ahead)
  else $fatal(1, "%m failed");

  // Check entry ownership and the free list
  a_admit_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n) adm_valid |-> !held[adm_idx])
  else $fatal(1, "%m failed");

  a_free_valid :
  assert property (@(posedge clk) disable iff (!rst_n) free_valid == free_valid_expect_q)
  else $fatal(1, "%m failed");

  a_free_idx :
  assert property (@(posedge clk) disable iff (!rst_n) free_valid |-> avail_q[free_idx])
  else $fatal(1, "%m failed");

  // Check merge line ownership
  a_merge_free :
  assert property (@(posedge clk) disable iff (!rst_n) merge_free_next == (merge_owned_d != '1))
  else $fatal(1, "%m failed");

  a_merge_idx :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_free_now_q |-> !merge_owned_q[merge_free_idx])
  else $fatal(1, "%m failed");

  // Check the entry state shown to the scheduler
  for (genvar entry = 0; entry < QDEPTH; entry++) begin : g_state
    a_col_read :
    assert property (@(posedge clk) disable iff (!rst_n)
        col_read[entry] == (state_q[entry] == SHADOW_READ_WAIT))
    else $fatal(1, "%m failed");

    a_col_write :
    assert property (@(posedge clk) disable iff (!rst_n)
        col_write[entry] == (state_q[entry] == SHADOW_WRITE_WAIT))
    else $fatal(1, "%m failed");

    // Mark an entry starved from the cycle after a younger line to it is written
    a_waited_on_starved :
    assert property (@(posedge clk) disable iff (!rst_n)
        held[entry] && younger_queued[entry] |-> starved[entry])
    else $fatal(1, "%m failed");
  end
`endif

endmodule
