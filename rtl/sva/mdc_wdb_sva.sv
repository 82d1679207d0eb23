// Write data buffer checks

module mdc_wdb_sva
  import mdc_pkg::*;
#(
    parameter int WB_SLOTS = 2
) (
    input logic clk,
    input logic rst_n,
    input logic adm_valid,
    input logic adm_ready,
    input logic adm_turn,
    input logic egr_valid,
    input logic egr_rvalid,
    input logic mrg_valid,
    input logic skid_valid,
    input logic [QIDX_W-1:0] skid_idx,
    input logic wb_announce,
    input logic wb_valid,
    input logic [WB_SLOTS-1:0] wb_stored,
    input logic [WB_SLOTS-1:0] wb_kept,
    input logic ram_ce,
    input logic ram_we,
    input logic [QIDX_W-1:0] ram_addr
);

  localparam int RUN_W = $clog2(WDB_ADMIT_BOUND + 1);
  localparam int LOAD_W = $clog2(WDB_LOAD_MAX + 4);

  logic adm_fire;
  logic wb_waiting;

  assign adm_fire   = adm_valid;
  assign wb_waiting = wb_stored != '0;

  // Keep admission closed from the second cycle of reset
  // The ready register sees the reset one edge late, and the admission
  // arbiter refuses every offer in reset, so nothing is admitted meanwhile.
  a_no_admission_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !adm_ready);

  // Keep controls known
  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {adm_valid, adm_ready, egr_valid, mrg_valid}
  ));

  // Open admission at most every other cycle
  a_admission_every_other_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) adm_ready |=> !adm_ready);

  // Hold admission off in the cycle a line parks
  a_parking_blocks_admission :
  assert property (@(posedge clk) disable iff (!rst_n) adm_fire && egr_valid |-> !adm_ready);

  // Never lose an admission: it comes only after adm_ready was seen high
  a_admission_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) adm_valid |-> !skid_valid);

  a_admission_after_ready :
  assert property (@(posedge clk) disable iff (!rst_n) adm_valid |-> $past(adm_ready));

  // Egress reads are at least two cycles apart
  a_egress_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) egr_valid |=> !egr_valid);

  // Park an admission that meets an egress read
  a_collision_parks :
  assert property (@(posedge clk) disable iff (!rst_n) adm_fire && egr_valid |=> skid_valid);

  // Write an uncontested admission at once
  a_admission_written :
  assert property (@(posedge clk) disable iff (!rst_n) adm_fire && !egr_valid |-> ram_ce && ram_we);

  // Write a parked admission in the next cycle, ahead of any write-back
  a_parked_admission_waits_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      skid_valid |-> !egr_valid && ram_ce && ram_we && ram_addr == skid_idx ##1 !skid_valid);

  // Announce every write-back a cycle ahead
  a_write_back_announced :
  assert property (@(posedge clk) disable iff (!rst_n) wb_valid |-> $past(wb_announce));

  // Decoded lines are at least two cycles apart
  a_announce_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) wb_announce |=> !wb_announce);

  // Meet a waiting write-back only in a turn
  a_write_back_holds_admission :
  assert property (@(posedge clk) disable iff (!rst_n) adm_fire && wb_waiting |-> $past(
      adm_turn, 2
  ));

  // Never overwrite a stored write-back
  a_write_back_room :
  assert property (@(posedge clk) disable iff (!rst_n) wb_valid |-> wb_kept != '1);

  // Write a waiting write-back at the first cycle free of egress and admission
  a_write_back_drains :
  assert property (@(posedge clk) disable iff (!rst_n)
      wb_waiting && !egr_valid |-> ram_ce && ram_we);

  // Return egress data after a fixed latency
  a_egress_latency :
  assert property (@(posedge clk) disable iff (!rst_n) egr_valid |-> ##WDB_READ_LATENCY egr_rvalid);

  a_no_stray_egress :
  assert property (@(posedge clk) disable iff (!rst_n)
      !egr_valid |-> ##WDB_READ_LATENCY !egr_rvalid);

  // Count the cycles that admission has been closed
  logic [RUN_W-1:0] closed_run_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      closed_run_q <= '0;
    end else if (adm_ready) begin
      closed_run_q <= '0;
    end else if (closed_run_q != RUN_W'(WDB_ADMIT_BOUND)) begin
      closed_run_q <= closed_run_q + 1'b1;
    end
  end

  // Reopen admission within the bound
  a_admission_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      !adm_ready |-> closed_run_q < RUN_W'(WDB_ADMIT_BOUND));

  // Track the data-bus load that egress reads and decoded lines stand for
  // Each stands for one burst of two cycles, so the load rises by two for each
  // and falls by one every cycle. The proof of the bound assumes this limit.
  logic [LOAD_W-1:0] load_q;
  logic [LOAD_W-1:0] load_next;

  always_comb begin
    load_next = load_q + LOAD_W'(2 * egr_valid) + LOAD_W'(2 * wb_announce);
    if (load_next != '0) begin
      load_next = load_next - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_q <= '0;
    end else begin
      load_q <= load_next;
    end
  end

  a_bus_load_limit :
  assert property (@(posedge clk) disable iff (!rst_n) load_next <= LOAD_W'(WDB_LOAD_MAX));

  // Observe collisions
  // Egress never comes in two consecutive cycles, so the parked line has one
  // cycle to drain before the earliest next egress read.
  c_collision :
  cover property (@(posedge clk) disable iff (!rst_n) adm_fire && egr_valid ##2 egr_valid);

  // Observe a write admitted in a turn while a write-back waits
  c_turn_beside_write_back :
  cover property (@(posedge clk) disable iff (!rst_n) adm_fire && wb_waiting);

endmodule

bind mdc_wdb mdc_wdb_sva #(
    .WB_SLOTS(WB_SLOTS)
) u_wdb_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .adm_valid  (wdb.adm_valid),
    .adm_ready  (wdb.adm_ready),
    .adm_turn   (adm_turn),
    .egr_valid  (wdb.egr_valid),
    .egr_rvalid (wdb.egr_rvalid),
    .mrg_valid  (wdb.mrg_valid),
    .skid_valid (skid_valid_q),
    .skid_idx   (skid_idx_q),
    .wb_announce(wdb.wb_announce),
    .wb_valid   (wdb.wb_valid),
    .wb_stored  (wb_valid_q),
    .wb_kept    (wb_kept),
    .ram_ce     (ram_ce),
    .ram_we     (ram_we),
    .ram_addr   (ram_addr)
);
