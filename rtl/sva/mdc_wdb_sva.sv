// Write data buffer checks

module mdc_wdb_sva
  import mdc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic adm_valid,
    input logic adm_ready,
    input logic egr_valid,
    input logic egr_rvalid,
    input logic mrg_valid,
    input logic skid_valid,
    input logic wb_announce,
    input logic wb_valid,
    input logic wb_parked,
    input logic ram_ce,
    input logic ram_we
);

  logic adm_fire;

  assign adm_fire = adm_valid;

  // Refuse admission in reset
  a_no_admission_in_reset :
  assert property (@(posedge clk) !rst_n |-> !adm_ready);

  // Keep controls known
  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {adm_valid, adm_ready, egr_valid, mrg_valid}
  ));

  // Hold admission off in the cycle a line parks
  a_parking_blocks_admission :
  assert property (@(posedge clk) disable iff (!rst_n) adm_fire && egr_valid |-> !adm_ready);

  // Never lose an admission: it comes only after adm_ready was seen high
  a_admission_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) adm_valid |-> !(skid_valid && egr_valid));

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

  // Write a parked admission in the next cycle
  a_parked_admission_waits_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      skid_valid |-> !egr_valid && !wb_parked && ram_ce && ram_we ##1 !skid_valid);

  // Announce every write-back a cycle ahead
  a_write_back_announced :
  assert property (@(posedge clk) disable iff (!rst_n) wb_valid |-> $past(wb_announce));

  // Never meet an admission with a write-back
  a_write_back_holds_admission :
  assert property (@(posedge clk) disable iff (!rst_n)
      wb_announce || wb_valid || wb_parked |-> !adm_ready);

  // Never overwrite a parked write-back
  a_write_back_room :
  assert property (@(posedge clk) disable iff (!rst_n) wb_valid |-> !wb_parked || !egr_valid);

  // Write a parked write-back at the first cycle free of egress
  a_write_back_drains :
  assert property (@(posedge clk) disable iff (!rst_n)
      wb_parked && !egr_valid |-> ram_ce && ram_we);

  // Return egress data after a fixed latency
  a_egress_latency :
  assert property (@(posedge clk) disable iff (!rst_n) egr_valid |-> ##WDB_READ_LATENCY egr_rvalid);

  a_no_stray_egress :
  assert property (@(posedge clk) disable iff (!rst_n)
      !egr_valid |-> ##WDB_READ_LATENCY !egr_rvalid);

  // Observe collisions
  // Egress never comes in two consecutive cycles, so the parked line has one
  // cycle to drain before the earliest next egress read.
  c_collision :
  cover property (@(posedge clk) disable iff (!rst_n) adm_fire && egr_valid ##2 egr_valid);

endmodule

bind mdc_wdb mdc_wdb_sva u_wdb_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .adm_valid  (wdb.adm_valid),
    .adm_ready  (wdb.adm_ready),
    .egr_valid  (wdb.egr_valid),
    .egr_rvalid (wdb.egr_rvalid),
    .mrg_valid  (wdb.mrg_valid),
    .skid_valid (skid_valid_q),
    .wb_announce(wdb.wb_announce),
    .wb_valid   (wdb.wb_valid),
    .wb_parked  (wb_valid_q),
    .ram_ce     (ram_ce),
    .ram_we     (ram_we)
);
