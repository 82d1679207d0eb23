// Reorder buffer history equivalence top

module mdc_port_rob_history_formal
  import mdc_pkg::*;
#(
    parameter int AXI_ID_W = 1,
    parameter int RD_BURSTS = 2,
    parameter int MAX_LEN = 3,
    parameter int EXPECT_ROB_DEPTH = 4,
    parameter int EXPECT_LINE_W = 16,
    // Compare R cycle by cycle, or only the order and content of the beats taken
    parameter bit CYCLE_COMPARE = 1'b1,
    // Compare the slot and burst rooms and busy as well as R
    parameter bit ALL_OUTPUTS = 1'b0,
    parameter int LEAD_DEPTH = 2
) (
    input logic clk,
    input logic rst_n,
    input logic alloc_valid,
    input logic [SUBCH_SEL_W-1:0] alloc_bank,
    input logic alloc_last,
    input logic burst_push,
    input logic [AXI_ID_W-1:0] burst_id,
    input logic [LINE_OFFSET_W-1:0] burst_offset,
    input logic [2:0] burst_size,
    input logic [7:0] burst_len,
    input logic [1:0] burst_resp,
    input logic [NUM_SUBCH-1:0] rdret_valid,
    input logic [NUM_SUBCH-1:0][PORT_W-1:0] rdret_port,
    input logic [NUM_SUBCH-1:0][ROB_IDX_W-1:0] rdret_slot,
    input logic [NUM_SUBCH-1:0][LINE_W-1:0] rdret_data,
    input logic [NUM_SUBCH-1:0] rdret_error,
    input logic axi_rready
);

  typedef struct packed {
    logic [ROB_IDX_W-1:0] alloc_slot;
    logic [NUM_SUBCH-1:0] bank_room;
    logic burst_room;
    logic [AXI_ID_W-1:0] rid;
    logic [AXI_DATA_W-1:0] rdata;
    logic [1:0] rresp;
    logic rlast;
    logic rvalid;
    logic busy;
  } rob_out_t;

  rob_out_t release_out;
  rob_out_t earlier_out;

  if (ROB_DEPTH != EXPECT_ROB_DEPTH || LINE_W != EXPECT_LINE_W) begin : g_size
    $error(
        "reorder buffer of %0d lines of %0d bits, expected %0d of %0d",
        ROB_DEPTH,
        LINE_W,
        EXPECT_ROB_DEPTH,
        EXPECT_LINE_W
    );
  end

  mdc_port_rob #(
      .AXI_ID_W  (AXI_ID_W),
      .PORT_INDEX(0),
      .RD_BURSTS (RD_BURSTS)
  ) u_release (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_valid(alloc_valid),
      .alloc_bank(alloc_bank),
      .alloc_last(alloc_last),
      .alloc_slot(release_out.alloc_slot),
      .bank_room(release_out.bank_room),
      .burst_push(burst_push),
      .burst_id(burst_id),
      .burst_offset(burst_offset),
      .burst_size(burst_size),
      .burst_len(burst_len),
      .burst_resp(burst_resp),
      .burst_room(release_out.burst_room),
      .rdret_valid(rdret_valid),
      .rdret_port(rdret_port),
      .rdret_slot(rdret_slot),
      .rdret_data(rdret_data),
      .rdret_error(rdret_error),
      .axi_rid(release_out.rid),
      .axi_rdata(release_out.rdata),
      .axi_rresp(release_out.rresp),
      .axi_rlast(release_out.rlast),
      .axi_rvalid(release_out.rvalid),
      .axi_rready(axi_rready),
      .busy(release_out.busy)
  );

  mdc_port_rob_old #(
      .AXI_ID_W  (AXI_ID_W),
      .PORT_INDEX(0),
      .RD_BURSTS (RD_BURSTS)
  ) u_earlier (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_valid(alloc_valid),
      .alloc_bank(alloc_bank),
      .alloc_last(alloc_last),
      .alloc_slot(earlier_out.alloc_slot),
      .bank_room(earlier_out.bank_room),
      .burst_push(burst_push),
      .burst_id(burst_id),
      .burst_offset(burst_offset),
      .burst_size(burst_size),
      .burst_len(burst_len),
      .burst_resp(burst_resp),
      .burst_room(earlier_out.burst_room),
      .rdret_valid(rdret_valid),
      .rdret_port(rdret_port),
      .rdret_slot(rdret_slot),
      .rdret_data(rdret_data),
      .rdret_error(rdret_error),
      .axi_rid(earlier_out.rid),
      .axi_rdata(earlier_out.rdata),
      .axi_rresp(earlier_out.rresp),
      .axi_rlast(earlier_out.rlast),
      .axi_rvalid(earlier_out.rvalid),
      .axi_rready(axi_rready),
      .busy(earlier_out.busy)
  );

`ifdef FORMAL
  logic started_q = 1'b0;
  logic burst_room_q;
  logic [NUM_SUBCH-1:0][ROB_DEPTH-1:0] outstanding_q;
  logic [NUM_SUBCH-1:0] mine;
  logic [NUM_SUBCH-1:0] mine_q;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  // Follow the slots waiting for their lines
  always_comb begin
    for (int bank = 0; bank < NUM_SUBCH; bank++) begin
      mine[bank] = rdret_valid[bank] && rdret_port[bank] == PORT_W'(0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding_q <= '0;
      burst_room_q <= 1'b0;
      mine_q <= '0;
    end else begin
      burst_room_q <= release_out.burst_room && earlier_out.burst_room;
      mine_q <= mine;
      for (int bank = 0; bank < NUM_SUBCH; bank++) begin
        if (mine[bank]) begin
          outstanding_q[bank][rdret_slot[bank]] <= 1'b0;
        end
      end
      if (alloc_valid) begin
        outstanding_q[alloc_bank][release_out.alloc_slot] <= 1'b1;
      end
    end
  end

  // Start in reset and keep the splitter, mapper and sub-channels to the rules of both copies
  // A sub-channel reads at most one line every two cycles, so a bank never returns lines to the
  // port in consecutive cycles.
  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
    if (!rst_n) begin
      assume (!burst_push && !alloc_valid && rdret_valid == '0);
    end else begin
      assume (!burst_push || burst_room_q);
      assume (!alloc_valid || (release_out.bank_room[alloc_bank]
          && earlier_out.bank_room[alloc_bank]));
      for (int bank = 0; bank < NUM_SUBCH; bank++) begin
        assume (!mine[bank] || outstanding_q[bank][rdret_slot[bank]]);
        assume (!(mine[bank] && mine_q[bank]));
      end
    end
    assume (burst_len <= 8'(MAX_LEN));
    assume (burst_size <= 3'd5);
  end

  // Compare the R channel in every cycle, and the other outputs when asked
  always_comb begin
    if (started_q && CYCLE_COMPARE) begin
      assert (release_out.rvalid == earlier_out.rvalid);
      if (release_out.rvalid) begin
        assert (release_out.rid == earlier_out.rid);
        assert (release_out.rdata == earlier_out.rdata);
        assert (release_out.rresp == earlier_out.rresp);
        assert (release_out.rlast == earlier_out.rlast);
      end
    end
    if (started_q) begin
      assert (release_out.alloc_slot == earlier_out.alloc_slot);
    end
    if (started_q && ALL_OUTPUTS) begin
      assert (release_out.bank_room == earlier_out.bank_room);
      assert (release_out.burst_room == earlier_out.burst_room);
      assert (release_out.busy == earlier_out.busy);
    end
  end

  // Keep the beats that the release has sent ahead of the earlier RTL
  typedef struct packed {
    logic [AXI_ID_W-1:0] rid;
    logic [AXI_DATA_W-1:0] rdata;
    logic [1:0] rresp;
    logic rlast;
  } beat_t;

  localparam int LEAD_W = $clog2(LEAD_DEPTH + 1);

  beat_t release_beat;
  beat_t earlier_beat;
  beat_t [LEAD_DEPTH-1:0] lead_q;
  logic [LEAD_W-1:0] lead_count_q;
  logic release_fire;
  logic earlier_fire;
  beat_t expected;

  assign release_beat = '{
          rid: release_out.rid,
          rdata: release_out.rdata,
          rresp: release_out.rresp,
          rlast: release_out.rlast
      };
  assign earlier_beat = '{
          rid: earlier_out.rid,
          rdata: earlier_out.rdata,
          rresp: earlier_out.rresp,
          rlast: earlier_out.rlast
      };
  assign release_fire = release_out.rvalid && axi_rready;
  assign earlier_fire = earlier_out.rvalid && axi_rready;
  assign expected = lead_count_q != '0 ? lead_q[0] : release_beat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lead_count_q <= '0;
    end else begin
      if (earlier_fire && lead_count_q != '0) begin
        for (int index = 0; index + 1 < LEAD_DEPTH; index++) begin
          lead_q[index] <= lead_q[index+1];
        end
      end
      if (release_fire && (lead_count_q != '0 || !earlier_fire)) begin
        lead_q[lead_count_q-LEAD_W'(earlier_fire)] <= release_beat;
      end
      lead_count_q <= lead_count_q + LEAD_W'(release_fire && (lead_count_q != '0 || !earlier_fire))
          - LEAD_W'(earlier_fire && lead_count_q != '0);
    end
  end

  // Check that every beat leaves the release in the same order, never later and at most
  // LEAD_DEPTH beats earlier
  always_comb begin
    if (started_q && rst_n && !CYCLE_COMPARE) begin
      assert (!earlier_fire || lead_count_q != '0 || release_fire);
      if (earlier_fire) begin
        assert (earlier_beat == expected);
      end
      assert (lead_count_q < LEAD_W'(LEAD_DEPTH) || !(release_fire && !earlier_fire));
      assert (lead_count_q <= LEAD_W'(LEAD_DEPTH));
    end
  end

  // Show a beat parked while R is held
  always_comb begin
    if (started_q && rst_n) begin
      cover (u_release.spare_valid_q && axi_rready && release_out.rlast);
    end
  end
`endif

endmodule
