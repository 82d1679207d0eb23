// Port read reorder buffer properties

module mdc_port_rob_props
  import mdc_pkg::*;
#(
    parameter int AXI_ID_W   = 8,
    parameter int PORT_INDEX = 0,
    parameter int RD_BURSTS  = 32
) (
    input logic clk,
    input logic rst_n,
    input logic [AXI_ID_W-1:0] watch_id,
    input logic choose,

    // Slots and bursts
    input logic alloc_valid,
    input logic [SUBCH_SEL_W-1:0] alloc_bank,
    input logic [ROB_IDX_W-1:0] alloc_slot,
    input logic [NUM_SUBCH-1:0] bank_room,
    input logic burst_push,
    input logic [AXI_ID_W-1:0] burst_id,
    input logic [7:0] burst_len,
    input logic [1:0] burst_resp,
    input logic burst_room,

    // Returned lines
    input logic [NUM_SUBCH-1:0] rdret_valid,
    input logic [NUM_SUBCH-1:0][PORT_W-1:0] rdret_port,
    input logic [NUM_SUBCH-1:0][ROB_IDX_W-1:0] rdret_slot,

    // AXI read data
    input logic [AXI_ID_W-1:0] rid,
    input logic [1:0] rresp,
    input logic rlast,
    input logic rvalid,
    input logic rready,
    output logic watch_free
);

  localparam int OPEN_W = $clog2(RD_BURSTS) + 2;

  logic burst_room_q;
  logic [NUM_SUBCH-1:0][ROB_DEPTH-1:0] outstanding_q;
  logic [OPEN_W-1:0] watch_open_q;
  logic [OPEN_W-1:0] open_q;
  logic in_burst_q;
  logic [AXI_ID_W-1:0] burst_rid_q;
  logic [8:0] beats_q;

  logic tag_valid_q;
  logic [OPEN_W-1:0] tag_ahead_q;
  logic [7:0] tag_len_q;
  logic [1:0] tag_resp_q;
  logic tag_bad_resp_q;

  logic r_fire;
  logic watch_end;
  logic tag_now;
  logic tag_beat;
  logic tag_end;
  logic tag_ok;
  logic [NUM_SUBCH-1:0] mine;

  assign r_fire = rvalid && rready;
  assign watch_end = r_fire && rlast && rid == watch_id;
  assign tag_now = burst_push && burst_id == watch_id && choose && !tag_valid_q;
  assign tag_beat = tag_valid_q && tag_ahead_q == '0 && r_fire && rid == watch_id;
  assign tag_end = tag_beat && rlast;
  assign tag_ok = beats_q == {1'b0, tag_len_q} && !tag_bad_resp_q
      && (tag_resp_q == RESP_OKAY ? (rresp == RESP_OKAY || rresp == RESP_SLVERR)
      : rresp == tag_resp_q);

  assign watch_free = open_q == '0 && !tag_valid_q;

  // Follow the slots waiting for their lines
  always_comb begin
    for (int bank = 0; bank < NUM_SUBCH; bank++) begin
      mine[bank] = rdret_valid[bank] && rdret_port[bank] == PORT_W'(PORT_INDEX);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding_q <= '0;
      burst_room_q  <= 1'b0;
    end else begin
      burst_room_q <= burst_room;
      for (int bank = 0; bank < NUM_SUBCH; bank++) begin
        if (mine[bank]) begin
          outstanding_q[bank][rdret_slot[bank]] <= 1'b0;
        end
      end
      if (alloc_valid) begin
        outstanding_q[alloc_bank][alloc_slot] <= 1'b1;
      end
    end
  end

  // Count open bursts of the watched ID and the beats of the burst on R
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_open_q <= '0;
      open_q <= '0;
      in_burst_q <= 1'b0;
      burst_rid_q <= '0;
      beats_q <= '0;
    end else begin
      watch_open_q <= watch_open_q + OPEN_W'(burst_push && burst_id == watch_id)
          - OPEN_W'(watch_end);
      open_q <= open_q + OPEN_W'(burst_push) - OPEN_W'(r_fire && rlast);
      if (r_fire) begin
        in_burst_q <= !rlast;
        burst_rid_q <= rid;
        beats_q <= rlast ? '0 : beats_q + 1'b1;
      end
    end
  end

  // Follow one burst of the watched ID
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_valid_q <= 1'b0;
      tag_ahead_q <= '0;
      tag_len_q <= '0;
      tag_resp_q <= RESP_OKAY;
      tag_bad_resp_q <= 1'b0;
    end else begin
      if (tag_valid_q && watch_end && tag_ahead_q != '0) begin
        tag_ahead_q <= tag_ahead_q - 1'b1;
      end
      if (tag_beat && !(tag_resp_q == RESP_OKAY ? (rresp == RESP_OKAY || rresp == RESP_SLVERR)
          : rresp == tag_resp_q)) begin
        tag_bad_resp_q <= 1'b1;
      end
      if (tag_end) begin
        tag_valid_q <= 1'b0;
      end
      if (tag_now) begin
        tag_valid_q <= 1'b1;
        tag_ahead_q <= watch_open_q - OPEN_W'(watch_end);
        tag_len_q <= burst_len;
        tag_resp_q <= burst_resp;
        tag_bad_resp_q <= 1'b0;
      end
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

  // Keep the splitter, the mapper and the sub-channels to their rules
  always_comb begin
    if (!rst_n) begin
      assume (!burst_push && !alloc_valid && rdret_valid == '0);
    end else begin
      assume (!burst_push || burst_room_q);
      assume (!alloc_valid || bank_room[alloc_bank]);
      for (int bank = 0; bank < NUM_SUBCH; bank++) begin
        assume (!mine[bank] || outstanding_q[bank][rdret_slot[bank]]);
      end
    end
  end

  // Check the R channel and the per-ID order
  always_ff @(posedge clk) begin
    if (started_q && $past(rst_n) && rst_n && $past(rvalid && !rready)) begin
      assert (rvalid && rid == $past(rid) && rlast == $past(rlast) && rresp == $past(rresp));
    end
  end

  always_comb begin
    if (started_q && rst_n) begin
      assert (!(r_fire && in_burst_q) || rid == burst_rid_q);
      assert (!tag_end || tag_ok);
      assert (!watch_end || watch_open_q != '0);
    end
  end

  // Reach a watched burst behind another of its ID, with others between
  always_comb begin
    if (started_q && rst_n) begin
      cover (tag_end && tag_ok && tag_len_q != '0 && tag_resp_q == RESP_OKAY && watch_open_q > 1);
      cover (tag_end && tag_ok && tag_resp_q != RESP_OKAY && in_burst_q);
    end
  end
`else
  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) burst_push |-> burst_room_q)
  else $fatal(1, "%m failed");

  a_alloc_room :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> bank_room[alloc_bank])
  else $fatal(1, "%m failed");

  for (genvar bank = 0; bank < NUM_SUBCH; bank++) begin : g_bank
    a_return_outstanding :
    assert property (@(posedge clk) disable iff (!rst_n)
        mine[bank] |-> outstanding_q[bank][rdret_slot[bank]])
    else $fatal(1, "%m failed");
  end

  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid && rid == $past(
      rid
  ) && rlast == $past(
      rlast
  ) && rresp == $past(
      rresp
  ))
  else $fatal(1, "%m failed");

  a_burst_whole :
  assert property (@(posedge clk) disable iff (!rst_n) r_fire && in_burst_q |-> rid == burst_rid_q)
  else $fatal(1, "%m failed");

  a_id_order :
  assert property (@(posedge clk) disable iff (!rst_n) tag_end |-> tag_ok)
  else $fatal(1, "%m failed");

  a_no_extra_burst :
  assert property (@(posedge clk) disable iff (!rst_n) watch_end |-> watch_open_q != '0)
  else $fatal(1, "%m failed");
`endif

endmodule
