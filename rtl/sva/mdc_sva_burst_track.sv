// Port burst verdicts for checkers

module mdc_sva_burst_track
  import mdc_pkg::*;
#(
    parameter  int TRACK   = 8,
    parameter  int COUNT_W = 8,
    localparam int TRACK_W = $clog2(TRACK)
) (
    input logic clk,
    input logic rst_n,

    // Setting in force and its commits
    input fw_port_cfg_t setting,
    input logic commit,

    // Address handshakes and responses
    input logic ar_fire,
    input logic [FW_PAGE_W-1:0] ar_page,
    input logic ar_nonsecure,
    input logic aw_fire,
    input logic [FW_PAGE_W-1:0] aw_page,
    input logic aw_nonsecure,
    input logic r_last_fire,
    input logic b_fire,

    // Read decode, write decode and W bursts
    input logic take,
    input logic check,
    input logic [1:0] decode_resp,
    input logic aw_pending,
    input logic [1:0] write_decode_resp,
    input logic w_last_fire,

    // Bursts in handshake order
    output logic [COUNT_W-1:0] ar_count,
    output logic [COUNT_W-1:0] aw_count,
    output logic ar_pending,
    output logic [COUNT_W-1:0] take_count,
    output logic [COUNT_W-1:0] decoded,
    output logic [COUNT_W-1:0] w_burst,

    // Verdicts of the bursts in decode, and refusals by burst number
    output logic decoded_expect,
    output logic decoded_refused,
    output logic write_expect,
    output logic write_refused,
    output logic [TRACK-1:0] read_refused_burst,
    output logic [TRACK-1:0] write_refused_burst,

    // Responses and the bursts before the last commit
    output logic [COUNT_W-1:0] r_done,
    output logic [COUNT_W-1:0] b_done,
    output logic [COUNT_W-1:0] old_reads,
    output logic [COUNT_W-1:0] old_writes,
    output logic settled_expect
);

  logic [COUNT_W-1:0] ar_count_q;
  logic [COUNT_W-1:0] aw_count_q;
  logic ar_pending_q;
  logic [COUNT_W-1:0] take_count_q;
  logic [COUNT_W-1:0] w_burst_q;
  logic [FW_PAGE_W-1:0] ar_page_q;
  logic ar_nonsecure_q;
  logic [FW_PAGE_W-1:0] aw_page_q;
  logic aw_nonsecure_q;
  logic [TRACK-1:0] read_expect_q;
  logic [TRACK-1:0] read_refused_q;
  logic [TRACK-1:0] write_refused_q;
  logic read_expect_now;

  logic [COUNT_W-1:0] r_done_q;
  logic [COUNT_W-1:0] b_done_q;
  logic [COUNT_W-1:0] read_boundary_q;
  logic [COUNT_W-1:0] write_boundary_q;

  function automatic logic allowed(input fw_port_cfg_t cfg, input logic [FW_PAGE_W-1:0] page,
                                   input logic nonsecure, input logic write);
    allowed = cfg.default_access[{nonsecure, write}];
    for (int index = 0; index < FW_WINDOWS; index++) begin
      if (cfg.window[index].enable && cfg.window[index].base <= page &&
          page <= cfg.window[index].limit) begin
        allowed = cfg.window[index].access[{nonsecure, write}];
      end
    end
  endfunction

  // Work out the verdicts from the setting in the cycle after each handshake
  // A read decoded in the cycle after its AR takes the verdict before it is stored.
  assign read_expect_now = !allowed(setting, ar_page_q, ar_nonsecure_q, 1'b0);
  assign write_expect = !allowed(setting, aw_page_q, aw_nonsecure_q, 1'b1);
  assign decoded = take_count_q - 1'b1;
  assign decoded_expect = (ar_pending_q && decoded == ar_count_q - 1'b1) ? read_expect_now :
      read_expect_q[decoded[TRACK_W-1:0]];
  assign decoded_refused = decoded_expect && decode_resp != RESP_SLVERR;
  assign write_refused = write_expect && write_decode_resp != RESP_SLVERR;

  // Number the bursts and store their verdicts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_count_q <= '0;
      aw_count_q <= '0;
      ar_pending_q <= 1'b0;
      take_count_q <= '0;
      w_burst_q <= '0;
      read_expect_q <= '0;
      read_refused_q <= '0;
      write_refused_q <= '0;
    end else begin
      ar_count_q <= ar_count_q + COUNT_W'(ar_fire);
      aw_count_q <= aw_count_q + COUNT_W'(aw_fire);
      ar_pending_q <= ar_fire;
      take_count_q <= take_count_q + COUNT_W'(take);
      w_burst_q <= w_burst_q + COUNT_W'(w_last_fire);
      if (ar_pending_q) begin
        read_expect_q[TRACK_W'(ar_count_q-1'b1)] <= read_expect_now;
      end
      if (check) begin
        read_refused_q[decoded[TRACK_W-1:0]] <= decoded_refused;
      end
      if (aw_pending) begin
        write_refused_q[TRACK_W'(aw_count_q-1'b1)] <= write_refused;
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

  // Count responses against the bursts before the last commit
  // The boundary follows the responses once all of them have answered, so the counts never wrap.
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

  // Settle in the commit cycle only when nothing is in flight
  assign settled_expect = commit ? (r_done_q == ar_count_q && b_done_q == aw_count_q) :
      (old_reads == '0 && old_writes == '0);

  assign ar_count = ar_count_q;
  assign aw_count = aw_count_q;
  assign ar_pending = ar_pending_q;
  assign take_count = take_count_q;
  assign w_burst = w_burst_q;
  assign read_refused_burst = read_refused_q;
  assign write_refused_burst = write_refused_q;
  assign r_done = r_done_q;
  assign b_done = b_done_q;

endmodule
