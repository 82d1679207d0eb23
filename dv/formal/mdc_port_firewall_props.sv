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

  logic [COUNT_W-1:0] ar_count;
  logic [COUNT_W-1:0] aw_count;
  logic ar_pending;
  logic [COUNT_W-1:0] decoded;
  logic [COUNT_W-1:0] w_burst;
  logic decoded_refused;
  logic write_refused;
  logic [TRACK-1:0] read_refused_burst;
  logic [TRACK-1:0] write_refused_burst;
  logic [COUNT_W-1:0] r_done;
  logic [COUNT_W-1:0] b_done;
  logic [COUNT_W-1:0] old_reads;
  logic [COUNT_W-1:0] old_writes;
  logic settled_expect;
  // The responses are checked against the refusals, which already leave out illegal bursts.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [COUNT_W-1:0] take_count;
  logic decoded_expect;
  logic write_expect;
  /* verilator lint_on UNUSEDSIGNAL */

  logic [1:0] read_resp_expect;
  logic [1:0] write_resp_expect;
  logic counts_ok;
  logic line_ok;
  logic first_ok;
  logic fill_ok;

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
  mdc_sva_burst_track #(
      .TRACK  (TRACK),
      .COUNT_W(COUNT_W)
  ) u_track (
      .clk(clk),
      .rst_n(rst_n),
      .setting(model_q),
      .commit(commit),
      .ar_fire(ar_fire),
      .ar_page(ar_page),
      .ar_nonsecure(ar_nonsecure),
      .aw_fire(aw_fire),
      .aw_page(aw_page),
      .aw_nonsecure(aw_nonsecure),
      .r_last_fire(r_last_fire),
      .b_fire(b_fire),
      .take(take),
      .check(check),
      .decode_resp(decode_resp),
      .aw_pending(aw_pending),
      .write_decode_resp(write_decode_resp),
      .w_last_fire(w_last_fire),
      .ar_count(ar_count),
      .aw_count(aw_count),
      .ar_pending(ar_pending),
      .take_count(take_count),
      .decoded(decoded),
      .w_burst(w_burst),
      .decoded_expect(decoded_expect),
      .decoded_refused(decoded_refused),
      .write_expect(write_expect),
      .write_refused(write_refused),
      .read_refused_burst(read_refused_burst),
      .write_refused_burst(write_refused_burst),
      .r_done(r_done),
      .b_done(b_done),
      .old_reads(old_reads),
      .old_writes(old_writes),
      .settled_expect(settled_expect)
  );

  assign read_resp_expect = decoded_refused ? RESP_DECERR : decode_resp;
  assign write_resp_expect = write_refused ? RESP_DECERR : write_decode_resp;

  // Keep lines of refused bursts away from the mapper's users
  // Only the first line of a read leaves before its decode, and its verdict then drops it.
  assign line_ok = !(line_accept && !line_first) || !read_refused_burst[decoded[TRACK_W-1:0]];
  assign first_ok = !(verdict_push && decoded_refused) || verdict_drop;
  assign fill_ok = !fill || !write_refused_burst[w_burst[TRACK_W-1:0]];

  // Relate the firewall's counts to the bursts in flight
  // These make the settled property inductive, so the proof needs no depth.
  assign counts_ok =
      reads_open == FW_OUTSTANDING_W'(ar_count - COUNT_W'(ar_pending) - r_done) &&
      writes_open == FW_OUTSTANDING_W'(aw_count - COUNT_W'(aw_pending) - b_done) &&
      reads_old == FW_OUTSTANDING_W'(old_reads) && writes_old == FW_OUTSTANDING_W'(old_writes) &&
      ar_count - COUNT_W'(ar_pending) - r_done <= IN_FLIGHT_MAX &&
      aw_count - COUNT_W'(aw_pending) - b_done <= IN_FLIGHT_MAX &&
      old_reads <= ar_count - r_done && old_writes <= aw_count - b_done;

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
      assume (!r_last_fire || r_done != ar_count - COUNT_W'(ar_pending));
      assume (!b_fire || b_done != aw_count - COUNT_W'(aw_pending));
      assume (!ar_fire || ar_count - r_done < IN_FLIGHT_MAX);
      assume (!aw_fire || aw_count - b_done < IN_FLIGHT_MAX);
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
      cover (check && decoded_refused && !(ar_pending && decoded == ar_count - 1'b1));
      cover (aw_pending && write_refused && w_burst != aw_count - 1'b1);
      cover (commit && !settled && r_done != ar_count && b_done != aw_count);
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
