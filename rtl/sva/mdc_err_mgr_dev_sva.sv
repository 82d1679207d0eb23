// Device mark and retirement checks

module mdc_err_mgr_dev_sva
  import mdc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic retire_valid,
    input logic [ERR_SLOT_W-1:0] retire_slot,
    input logic [DEVICE_IDX_W-1:0] retire_device,
    input logic [NUM_ERR_SLOTS-1:0] marked,
    input logic [NUM_ERR_SLOTS-1:0] retired,
    input logic [NUM_ERR_SLOTS-1:0][DEVICE_IDX_W-1:0] device,
    input logic [NUM_ERR_SLOTS-1:0] candidate,
    input logic [NUM_ERR_SLOTS-1:0][DEVICE_IDX_W-1:0] candidate_device
);

  // Take only checked software retirements
  a_retire_checked :
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_valid |-> retire_device < DEVICE_IDX_W'(NUM_DEVICES) && !retired[retire_slot]);

  for (genvar slot = 0; slot < NUM_ERR_SLOTS; slot++) begin : g_slot
    // Retire only a marked device that exists
    a_retired_is_marked :
    assert property (@(posedge clk) disable iff (!rst_n) retired[slot] |-> marked[slot]);

    a_device_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        marked[slot] |-> device[slot] < DEVICE_IDX_W'(NUM_DEVICES));

    // Keep one retired device per slot until reset
    a_retirement_holds :
    assert property (@(posedge clk) disable iff (!rst_n)
        retired[slot] |=> retired[slot] && device[slot] == $past(
        device[slot]
    ));

    // Name a candidate other than the marked device
    a_candidate_differs :
    assert property (@(posedge clk) disable iff (!rst_n) candidate[slot] && $rose(
        candidate[slot]
    ) |-> candidate_device[slot] != device[slot]);
  end

endmodule

bind mdc_err_mgr_dev mdc_err_mgr_dev_sva u_err_mgr_dev_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .retire_valid    (retire_valid),
    .retire_slot     (retire_slot),
    .retire_device   (retire_device),
    .marked          (marked),
    .retired         (retired),
    .device          (device),
    .candidate       (candidate),
    .candidate_device(candidate_device)
);
