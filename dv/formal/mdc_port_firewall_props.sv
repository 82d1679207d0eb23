// Port firewall properties

module mdc_port_firewall_props
  import mdc_pkg::*;
#(
    parameter bit SETTLED_ONLY = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // Setting
    input fw_port_cfg_t shadow,
    input logic commit,
    input logic [FW_ACCESS_W-1:0] reset_access,
    input logic settled,
    input logic [FW_OUTSTANDING_W-1:0] reads_open,
    input logic [FW_OUTSTANDING_W-1:0] writes_open,
    input logic [FW_OUTSTANDING_W-1:0] reads_old,
    input logic [FW_OUTSTANDING_W-1:0] writes_old,

    // Address handshakes and responses
    input logic ar_fire,
    input logic [FW_PAGE_W-1:0] ar_page,
    input logic ar_nonsecure,
    input logic aw_fire,
    input logic [FW_PAGE_W-1:0] aw_page,
    input logic aw_nonsecure,
    input logic r_last_fire,
    input logic b_fire,

    // Read decode and lines toward the mapper
    input logic take,
    input logic check,
    input logic [1:0] decode_resp,
    input logic [1:0] check_resp,
    input logic line_accept,
    input logic line_first,
    input logic verdict_push,
    input logic verdict_drop,

    // Write decode and staging
    input logic aw_pending,
    input logic [1:0] write_decode_resp,
    input logic [1:0] write_resp,
    input logic fill,
    input logic w_last_fire
);

  localparam int TRACK = 8;
  localparam int TRACK_W = $clog2(TRACK);
  localparam int COUNT_W = 8;
  // The port holds fewer than 64 bursts of each direction, so the limit leaves every port case in.
  localparam logic [COUNT_W-1:0] IN_FLIGHT_MAX = 8'd64;

  fw_port_cfg_t model_q;
  logic [COUNT_W-1:0] ar_count_q;
  logic [COUNT_W-1:0] aw_count_q;
  logic [COUNT_W-1:0] take_count_q;
  logic [COUNT_W-1:0] w_burst_q;
  logic [COUNT_W-1:0] r_done_q;
  logic [COUNT_W-1:0] b_done_q;
  logic [COUNT_W-1:0] read_boundary_q;
  logic [COUNT_W-1:0] write_boundary_q;
  logic ar_pending_q;
  logic [FW_PAGE_W-1:0] ar_page_q;
  logic ar_nonsecure_q;
  logic [FW_PAGE_W-1:0] aw_page_q;
  logic aw_nonsecure_q;
  logic [TRACK-1:0] read_expect_q;
  logic [TRACK-1:0] read_refused_q;
  logic [TRACK-1:0] write_refused_q;

  logic read_expect_now;
  logic write_expect_now;
  logic [COUNT_W-1:0] decoded;
  logic decoded_expect;
  logic decoded_refused;
  logic [1:0] read_resp_expect;
  logic write_refused_now;
  logic [1:0] write_resp_expect;
  logic settled_expect;
  logic counts_ok;
  // Bursts before the last commit still without a response
  // The boundary follows the responses once all of them have answered, so the counts never wrap.
  logic [COUNT_W-1:0] old_reads;
  logic [COUNT_W-1:0] old_writes;
  logic line_ok;
  logic first_ok;
  logic fill_ok;

  function automatic logic allowed(input fw_port_cfg_t setting, input logic [FW_PAGE_W-1:0] page,
                                   input logic nonsecure, input logic write);
    allowed = setting.default_access[{nonsecure, write}];
    for (int index = 0; index < FW_WINDOWS; index++) begin
      if (setting.window[index].enable && setting.window[index].base <= page &&
          page <= setting.window[index].limit) begin
        allowed = setting.window[index].access[{nonsecure, write}];
      end
    end
  endfunction

  // Follow the setting from the shadows and the commits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_q.window <= '0;
      model_q.default_access <= reset_access;
    end else if (commit) begin
      model_q <= shadow;
    end
  end

  // Number the bursts and note the verdict each must get
  assign read_expect_now = !allowed(model_q, ar_page_q, ar_nonsecure_q, 1'b0);
  assign write_expect_now = !allowed(model_q, aw_page_q, aw_nonsecure_q, 1'b1);
  assign decoded = take_count_q - 1'b1;
  assign decoded_expect = (ar_pending_q && decoded == ar_count_q - 1'b1) ? read_expect_now :
      read_expect_q[decoded[TRACK_W-1:0]];
  assign decoded_refused = decoded_expect && decode_resp != RESP_SLVERR;
  assign read_resp_expect = decoded_refused ? RESP_DECERR : decode_resp;
  assign write_refused_now = write_expect_now && write_decode_resp != RESP_SLVERR;
  assign write_resp_expect = write_refused_now ? RESP_DECERR : write_decode_resp;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_count_q <= '0;
      aw_count_q <= '0;
      take_count_q <= '0;
      w_burst_q <= '0;
      ar_pending_q <= 1'b0;
      read_expect_q <= '0;
      read_refused_q <= '0;
      write_refused_q <= '0;
    end else begin
      ar_count_q <= ar_count_q + COUNT_W'(ar_fire);
      aw_count_q <= aw_count_q + COUNT_W'(aw_fire);
      take_count_q <= take_count_q + COUNT_W'(take);
      w_burst_q <= w_burst_q + COUNT_W'(w_last_fire);
      ar_pending_q <= ar_fire;
      if (ar_pending_q) begin
        read_expect_q[TRACK_W'(ar_count_q-1'b1)] <= read_expect_now;
      end
      if (check) begin
        read_refused_q[decoded[TRACK_W-1:0]] <= decoded_refused;
      end
      if (aw_pending) begin
        write_refused_q[TRACK_W'(aw_count_q-1'b1)] <= write_refused_now;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ar_fire) begin
      ar_page_q <= ar_page;
      ar_nonsecure_q <= ar_nonsecure;
    end
    if (aw_fire) begin
      aw_page_q <= aw_page;
      aw_nonsecure_q <= aw_nonsecure;
    end
  end

  // Keep lines of refused bursts away from the mapper's users
  // Only the first line of a read leaves before its decode, and its verdict then drops it.
  assign line_ok  = !(line_accept && !line_first) || !read_refused_q[decoded[TRACK_W-1:0]];
  assign first_ok = !(verdict_push && decoded_refused) || verdict_drop;
  assign fill_ok  = !fill || !write_refused_q[w_burst_q[TRACK_W-1:0]];

  // Count responses against the bursts before the last commit
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_done_q <= '0;
      b_done_q <= '0;
      read_boundary_q <= '0;
      write_boundary_q <= '0;
    end else begin
      r_done_q <= r_done_q + COUNT_W'(r_last_fire);
      b_done_q <= b_done_q + COUNT_W'(b_fire);
      if (commit) begin
        read_boundary_q  <= ar_count_q;
        write_boundary_q <= aw_count_q;
      end else begin
        if (old_reads == '0 || (old_reads == COUNT_W'(1) && r_last_fire)) begin
          read_boundary_q <= r_done_q + COUNT_W'(r_last_fire);
        end
        if (old_writes == '0 || (old_writes == COUNT_W'(1) && b_fire)) begin
          write_boundary_q <= b_done_q + COUNT_W'(b_fire);
        end
      end
    end
  end

  assign old_reads = read_boundary_q - r_done_q;
  assign old_writes = write_boundary_q - b_done_q;
  assign settled_expect = commit ? (r_done_q == ar_count_q && b_done_q == aw_count_q) :
      (old_reads == '0 && old_writes == '0);

  // Relate the firewall's counts to the bursts in flight
  // These make the settled property inductive, so the proof needs no depth.
  assign counts_ok =
      reads_open == FW_OUTSTANDING_W'(ar_count_q - COUNT_W'(ar_pending_q) - r_done_q) &&
      writes_open == FW_OUTSTANDING_W'(aw_count_q - COUNT_W'(aw_pending) - b_done_q) &&
      reads_old == FW_OUTSTANDING_W'(old_reads) && writes_old == FW_OUTSTANDING_W'(old_writes) &&
      ar_count_q - COUNT_W'(ar_pending_q) - r_done_q <= IN_FLIGHT_MAX &&
      aw_count_q - COUNT_W'(aw_pending) - b_done_q <= IN_FLIGHT_MAX &&
      old_reads <= ar_count_q - r_done_q && old_writes <= aw_count_q - b_done_q;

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

  // Answer only bursts that the firewall has counted, at least two cycles after their handshake, and
  // keep as few bursts in flight as the port does
  always_comb begin
    if (!rst_n) begin
      assume (!r_last_fire && !b_fire);
    end else begin
      assume (!r_last_fire || r_done_q != ar_count_q - COUNT_W'(ar_pending_q));
      assume (!b_fire || b_done_q != aw_count_q - COUNT_W'(aw_pending));
      assume (!ar_fire || ar_count_q - r_done_q < IN_FLIGHT_MAX);
      assume (!aw_fire || aw_count_q - b_done_q < IN_FLIGHT_MAX);
    end
  end

  always_comb begin
    if (started_q && rst_n) begin
      if (!SETTLED_ONLY) begin
        assert (!check || check_resp == read_resp_expect);
        assert (!aw_pending || write_resp == write_resp_expect);
        assert (line_ok);
        assert (first_ok);
        assert (fill_ok);
      end
      assert (settled == settled_expect);
      assert (counts_ok);
    end
  end

  // Reach a refused queued read, a refused write and a commit over bursts in flight
  always_comb begin
    if (started_q && rst_n) begin
      cover (check && decoded_refused && !(ar_pending_q && decoded == ar_count_q - 1'b1));
      cover (aw_pending && write_refused_now && w_burst_q != aw_count_q - 1'b1);
      cover (commit && !settled && r_done_q != ar_count_q && b_done_q != aw_count_q);
    end
  end
`else
  a_read_response :
  assert property (@(posedge clk) disable iff (!rst_n) check |-> check_resp == read_resp_expect)
  else $fatal(1, "%m failed");

  a_write_response :
  assert property (@(posedge clk) disable iff (!rst_n) aw_pending |-> write_resp == write_resp_expect)
  else $fatal(1, "%m failed");

  a_no_refused_line :
  assert property (@(posedge clk) disable iff (!rst_n) line_ok)
  else $fatal(1, "%m failed");

  a_first_line_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) first_ok)
  else $fatal(1, "%m failed");

  a_no_refused_fill :
  assert property (@(posedge clk) disable iff (!rst_n) fill_ok)
  else $fatal(1, "%m failed");

  a_settled_exact :
  assert property (@(posedge clk) disable iff (!rst_n) settled == settled_expect)
  else $fatal(1, "%m failed");

  a_counts :
  assert property (@(posedge clk) disable iff (!rst_n) counts_ok)
  else $fatal(1, "%m failed");
`endif

endmodule
