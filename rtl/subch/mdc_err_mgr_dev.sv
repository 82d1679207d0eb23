// Device fault counts, marks and retirement

module mdc_err_mgr_dev
  import mdc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [FAULT_COUNT_W-1:0] mark_count,
    input logic auto_retire,

    // Localized faults, one per sub-channel and cycle
    input logic [NUM_SUBCH-1:0] fault_valid,
    input logic [NUM_SUBCH-1:0][RANK_W-1:0] fault_rank,
    input logic [NUM_SUBCH-1:0][DEVICE_IDX_W-1:0] fault_device,

    // Software retirement, already checked
    input logic retire_valid,
    input logic [ERR_SLOT_W-1:0] retire_slot,
    input logic [DEVICE_IDX_W-1:0] retire_device,

    // Slot state, one slot per sub-channel and rank
    output logic [NUM_ERR_SLOTS-1:0] marked,
    output logic [NUM_ERR_SLOTS-1:0] retired,
    output logic [NUM_ERR_SLOTS-1:0][DEVICE_IDX_W-1:0] device,
    output logic [NUM_ERR_SLOTS-1:0] candidate,
    output logic [NUM_ERR_SLOTS-1:0][DEVICE_IDX_W-1:0] candidate_device,
    output logic [NUM_ERR_SLOTS-1:0][NUM_DEVICES-1:0][FAULT_COUNT_W-1:0] fault_count,

    // Events
    output logic event_marked,
    output logic event_retired,
    output logic event_candidate
);

  localparam logic [FAULT_COUNT_W-1:0] COUNT_MAX = '1;

  logic [NUM_ERR_SLOTS-1:0][NUM_DEVICES-1:0][FAULT_COUNT_W-1:0] count_q;
  logic [NUM_ERR_SLOTS-1:0][NUM_DEVICES-1:0] hit;
  logic [NUM_ERR_SLOTS-1:0] reach_valid;
  logic [NUM_ERR_SLOTS-1:0][DEVICE_IDX_W-1:0] reach_device;
  logic [FAULT_COUNT_W-1:0] mark_before;

  logic [NUM_ERR_SLOTS-1:0] marked_q;
  logic [NUM_ERR_SLOTS-1:0] retired_q;
  logic [NUM_ERR_SLOTS-1:0][DEVICE_IDX_W-1:0] device_q;
  logic [NUM_ERR_SLOTS-1:0] candidate_q;
  logic [NUM_ERR_SLOTS-1:0][DEVICE_IDX_W-1:0] candidate_device_q;
  logic [NUM_ERR_SLOTS-1:0] marked_event;
  logic [NUM_ERR_SLOTS-1:0] retired_event;
  logic [NUM_ERR_SLOTS-1:0] candidate_event;

  assign mark_before = mark_count - 1'b1;

  // Match each fault to its counter, skipping the retired device
  always_comb begin
    for (int slot = 0; slot < NUM_ERR_SLOTS; slot++) begin
      int subch;
      logic [RANK_W-1:0] rank;
      subch = slot >> RANK_W;
      rank = RANK_W'(slot);
      reach_valid[slot] = 1'b0;
      reach_device[slot] = '0;
      for (int d = 0; d < NUM_DEVICES; d++) begin
        hit[slot][d] = fault_valid[subch] && fault_rank[subch] == rank
            && fault_device[subch] == DEVICE_IDX_W'(d)
            && !(retired_q[slot] && device_q[slot] == DEVICE_IDX_W'(d));
        if (hit[slot][d] && mark_count != '0 && count_q[slot][d] == mark_before) begin
          reach_valid[slot]  = 1'b1;
          reach_device[slot] = DEVICE_IDX_W'(d);
        end
      end
    end
  end

  // Count localized faults, stopping at the top
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      for (int slot = 0; slot < NUM_ERR_SLOTS; slot++) begin
        for (int d = 0; d < NUM_DEVICES; d++) begin
          if (hit[slot][d] && count_q[slot][d] != COUNT_MAX) begin
            count_q[slot][d] <= count_q[slot][d] + 1'b1;
          end
        end
      end
    end
  end

  // Apply software retirement first, then a reached count
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      marked_q <= '0;
      retired_q <= '0;
      device_q <= '0;
      candidate_q <= '0;
      candidate_device_q <= '0;
      marked_event <= '0;
      retired_event <= '0;
      candidate_event <= '0;
    end else begin
      for (int slot = 0; slot < NUM_ERR_SLOTS; slot++) begin
        logic software;
        logic slot_marked;
        logic [DEVICE_IDX_W-1:0] slot_device;
        software = retire_valid && retire_slot == ERR_SLOT_W'(slot);
        slot_marked = marked_q[slot] || software;
        slot_device = software ? retire_device : device_q[slot];
        marked_event[slot] <= 1'b0;
        retired_event[slot] <= 1'b0;
        candidate_event[slot] <= 1'b0;
        if (software) begin
          marked_q[slot]  <= 1'b1;
          retired_q[slot] <= 1'b1;
          device_q[slot]  <= retire_device;
        end
        if (reach_valid[slot]) begin
          if (!slot_marked) begin
            marked_q[slot] <= 1'b1;
            device_q[slot] <= reach_device[slot];
            marked_event[slot] <= 1'b1;
            if (auto_retire) begin
              retired_q[slot] <= 1'b1;
              retired_event[slot] <= 1'b1;
            end
          end else if (slot_device != reach_device[slot]) begin
            candidate_q[slot] <= 1'b1;
            candidate_device_q[slot] <= reach_device[slot];
            candidate_event[slot] <= 1'b1;
          end
        end
      end
    end
  end

  assign marked = marked_q;
  assign retired = retired_q;
  assign device = device_q;
  assign candidate = candidate_q;
  assign candidate_device = candidate_device_q;
  assign fault_count = count_q;
  assign event_marked = marked_event != '0;
  // Raise a software retirement in the cycle of its write, so the next read
  // of INT_STATUS already shows it
  assign event_retired = retired_event != '0 || retire_valid;
  assign event_candidate = candidate_event != '0;

endmodule
