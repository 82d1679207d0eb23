// Port firewall checks

module mdc_port_firewall_sva
  import mdc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Address handshakes and responses
    input logic ar_fire,
    input logic [FW_PAGE_W-1:0] ar_page,
    input logic ar_nonsecure,
    input logic aw_fire,
    input logic [FW_PAGE_W-1:0] aw_page,
    input logic aw_nonsecure,
    input logic r_last_fire,
    input logic b_fire,

    // Setting
    input fw_port_cfg_t shadow,
    input logic commit,
    input fw_port_cfg_t active,
    input logic settled,

    // Firewall counts
    input logic [FW_OUTSTANDING_W-1:0] reads_open,
    input logic [FW_OUTSTANDING_W-1:0] writes_open,
    input logic [FW_OUTSTANDING_W-1:0] reads_old,
    input logic [FW_OUTSTANDING_W-1:0] writes_old,

    // Read decode
    input logic take,
    input logic check,
    input logic check_from_queue,
    input logic check_refuse,
    input logic [1:0] decode_resp,
    input logic queued,
    input logic verdict_empty,
    input logic verdict_full,
    input logic read_refused,

    // Write decode and fill
    input logic aw_pending,
    input logic write_refuse,
    input logic [1:0] write_decode_resp,
    input logic write_refused,
    input logic fill,
    input logic w_last_fire,

    // Lines through the mapper
    input logic map_fire,
    input logic map_first,
    input logic rsp_fire,
    input logic rsp_keep,
    input logic rsp_write
);

  localparam int TRACK = 64;
  localparam int TRACK_W = $clog2(TRACK);
  localparam int SIDE = 8;
  localparam int SIDE_W = $clog2(SIDE);
  localparam int SEQ_W = 32;

  // Burst numbers and verdicts
  logic [SEQ_W-1:0] aw_count;
  logic [SEQ_W-1:0] take_count;
  logic [SEQ_W-1:0] decoded;
  logic [SEQ_W-1:0] w_burst;
  logic decoded_expect;
  logic decoded_refused;
  logic write_expect;
  logic write_refused_expect;
  logic [TRACK-1:0] read_refused_burst;
  logic [TRACK-1:0] write_refused_burst;
  logic settled_expect;
  // The response counts are read only through the settled reference.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SEQ_W-1:0] ar_count;
  logic ar_pending;
  logic [SEQ_W-1:0] r_done;
  logic [SEQ_W-1:0] b_done;
  logic [SEQ_W-1:0] old_reads;
  logic [SEQ_W-1:0] old_writes;
  /* verilator lint_on UNUSEDSIGNAL */

  // Lines beside the mapper
  logic [SIDE-1:0][SEQ_W-1:0] side_burst_q;
  logic [SIDE_W-1:0] side_push_q;
  logic [SIDE_W-1:0] side_pop_q;
  logic [SEQ_W-1:0] line_burst;
  logic [SEQ_W-1:0] exit_burst;

  // Follow every burst against the port's own setting
  mdc_sva_burst_track #(
      .TRACK  (TRACK),
      .COUNT_W(SEQ_W)
  ) u_track (
      .clk(clk),
      .rst_n(rst_n),
      .setting(active),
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
      .write_refused(write_refused_expect),
      .read_refused_burst(read_refused_burst),
      .write_refused_burst(write_refused_burst),
      .r_done(r_done),
      .b_done(b_done),
      .old_reads(old_reads),
      .old_writes(old_writes),
      .settled_expect(settled_expect)
  );

  // Follow every line through the mapper
  assign line_burst = map_first ? take_count : take_count - 1'b1;
  assign exit_burst = side_burst_q[side_pop_q];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      side_push_q <= '0;
      side_pop_q  <= '0;
    end else begin
      if (map_fire) begin
        side_burst_q[side_push_q] <= line_burst;
        side_push_q <= side_push_q + 1'b1;
      end
      if (rsp_fire) begin
        side_pop_q <= side_pop_q + 1'b1;
      end
    end
  end

  // Apply a commit in one cycle and hold the setting otherwise
  a_commit_applies :
  assert property (@(posedge clk) disable iff (!rst_n) commit |=> active == $past(shadow))
  else $error("port firewall setting differs from the shadows after a commit");

  a_setting_held :
  assert property (@(posedge clk) disable iff (!rst_n) !commit |=> $stable(active))
  else $error("port firewall setting changed without a commit");

  // Give every burst the verdict of the setting in the cycle after its handshake
  a_read_verdict :
  assert property (@(posedge clk) disable iff (!rst_n) check |-> check_refuse == decoded_expect)
  else $error("read burst %0d decoded with the wrong firewall verdict", decoded);

  a_write_verdict :
  assert property (@(posedge clk) disable iff (!rst_n) aw_pending |-> write_refuse == write_expect)
  else $error("write burst %0d decoded with the wrong firewall verdict", aw_count - 1);

  a_read_refusal_reported :
  assert property (@(posedge clk) disable iff (!rst_n) check |-> read_refused == decoded_refused)
  else $error("read refusal of burst %0d reported wrongly", decoded);

  a_write_refusal_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_pending |-> write_refused == write_refused_expect)
  else $error("write refusal of burst %0d reported wrongly", aw_count - 1);

  // Keep every line of a refused burst away from admission
  a_refused_read_line_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_keep && !rsp_write |-> !read_refused_burst[exit_burst[TRACK_W-1:0]])
  else $error("line of refused read burst %0d left the mapper for a slot", exit_burst);

  a_refused_write_not_staged :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill |-> !write_refused_burst[w_burst[TRACK_W-1:0]])
  else $error("W beat of refused write burst %0d filled a staging line", w_burst);

  // Keep each queued verdict until its decode
  a_verdict_room :
  assert property (@(posedge clk) disable iff (!rst_n) queued |-> !verdict_full)
  else $error("firewall verdict FIFO overflow");

  a_verdict_present :
  assert property (@(posedge clk) disable iff (!rst_n) check && check_from_queue |-> !verdict_empty)
  else $error("queued read decoded without its firewall verdict");

  // Report settled exactly
  a_settled_exact :
  assert property (@(posedge clk) disable iff (!rst_n) settled == settled_expect)
  else $error("settled reads %0d, bursts before the commit say %0d", settled, settled_expect);

  a_open_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      reads_open != '1 && writes_open != '1 && reads_old <= reads_open && writes_old <= writes_open)
  else $error("firewall burst counts out of range");

  c_read_refused :
  cover property (@(posedge clk) disable iff (!rst_n) read_refused);

  c_write_refused :
  cover property (@(posedge clk) disable iff (!rst_n) write_refused);

  c_queued_read_refused :
  cover property (@(posedge clk) disable iff (!rst_n) read_refused && check_from_queue);

  c_illegal_over_refusal :
  cover property (@(posedge clk) disable iff (!rst_n)
      (check && check_refuse && decode_resp == RESP_SLVERR) ||
      (aw_pending && write_refuse && write_decode_resp == RESP_SLVERR));

  c_commit_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n) commit && !settled);

  c_settled_after_commit :
  cover property (@(posedge clk) disable iff (!rst_n) !commit && !settled ##1 settled);

endmodule

bind mdc_axi_port mdc_port_firewall_sva u_port_firewall_sva (
    .clk(clk),
    .rst_n(rst_n),
    .ar_fire(axi_arvalid && axi_arready),
    .ar_page(axi_araddr[AXI_ADDR_W-1:FW_PAGE_LSB]),
    .ar_nonsecure(axi_arprot[1]),
    .aw_fire(axi_awvalid && axi_awready),
    .aw_page(axi_awaddr[AXI_ADDR_W-1:FW_PAGE_LSB]),
    .aw_nonsecure(axi_awprot[1]),
    .r_last_fire(axi_rvalid && axi_rready && axi_rlast),
    .b_fire(axi_bvalid && axi_bready),
    .shadow(fw_shadow),
    .commit(fw_commit),
    .active(u_firewall.active_q),
    .settled(fw_commit ? fw_quiet : fw_settled),
    .reads_open(u_firewall.reads_open_q),
    .writes_open(u_firewall.writes_open_q),
    .reads_old(u_firewall.reads_old_q),
    .writes_old(u_firewall.writes_old_q),
    .take(u_read_split.take),
    .check(u_read_split.check_q),
    .check_from_queue(u_read_split.check_from_queue_q),
    .check_refuse(u_read_split.check_refuse),
    .decode_resp(u_read_split.decode_resp),
    .queued(u_read_split.queued_q),
    .verdict_empty(u_read_split.verdict_empty),
    .verdict_full(u_read_split.verdict_full),
    .read_refused(u_read_split.refused.valid),
    .aw_pending(u_write.aw_pending_q),
    .write_refuse(fw_write_refuse),
    .write_decode_resp(u_write.decode_resp),
    .write_refused(u_write.refused.valid),
    .fill(u_write.fill),
    .w_last_fire(u_write.w_fire && u_write.beat_last),
    .map_fire(map_fire),
    .map_first(u_read_split.line_first),
    .rsp_fire(rsp_fire),
    .rsp_keep(rsp_keep),
    .rsp_write(side_head.write)
);
