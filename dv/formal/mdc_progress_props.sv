// Queue progress properties

module mdc_progress_props
  import mdc_pkg::*;
#(
    parameter int WAIT_W = 8
) (
    input logic clk,
    input logic rst_n,
    input logic [15:0] age_cap,
    input logic [WAIT_W-1:0] bound,
    input logic [WAIT_W-1:0] stall_bound,
    input logic hold,
    input logic [QDEPTH-1:0] pause,

    // Admission, column commands and entries held
    input logic adm_valid,
    input logic [QIDX_W-1:0] adm_idx,
    input logic col_valid,
    input logic [QIDX_W-1:0] col_idx,
    input logic row_valid,
    input logic [QDEPTH-1:0] held,
    input logic [QDEPTH-1:0] free_now
);

  localparam logic [WAIT_W-1:0] WAIT_MAX = '1;

  logic [QDEPTH-1:0] issued_q;
  logic [QDEPTH-1:0][QDEPTH-1:0] ahead_q;
  logic [QDEPTH-1:0][15:0] age_q;
  logic [QDEPTH-1:0][WAIT_W-1:0] wait_q;
  logic [QDEPTH-1:0] oldest;
  logic [QDEPTH-1:0] pressed;
  logic [QDEPTH-1:0] counted;
  logic [WAIT_W-1:0] stall_q;

  // Find the oldest held entry and whether it is past the age cap
  always_comb begin
    for (int entry = 0; entry < QDEPTH; entry++) begin
      oldest[entry]  = held[entry] && (ahead_q[entry] & held) == '0;
      pressed[entry] = oldest[entry] && !issued_q[entry] && age_q[entry] >= age_cap;
    end
    counted = pressed & ~pause;
  end

  // Age every entry and count how long the oldest one waits past the cap
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued_q <= '0;
      ahead_q <= '0;
      age_q <= '0;
      wait_q <= '0;
    end else begin
      for (int entry = 0; entry < QDEPTH; entry++) begin
        if (age_q[entry] != '1) begin
          age_q[entry] <= age_q[entry] + 1'b1;
        end
        if (hold) begin
          wait_q[entry] <= '0;
        end else if (counted[entry] && wait_q[entry] != WAIT_MAX) begin
          wait_q[entry] <= wait_q[entry] + 1'b1;
        end
        if (col_valid && col_idx == QIDX_W'(entry)) begin
          issued_q[entry] <= 1'b1;
        end

        // Forget freed entries, so that a younger entry in their index is not taken as older
        ahead_q[entry] <= ahead_q[entry] & ~free_now;

        if (adm_valid && adm_idx == QIDX_W'(entry)) begin
          issued_q[entry] <= 1'b0;
          ahead_q[entry] <= held & ~free_now;
          age_q[entry] <= '0;
          wait_q[entry] <= '0;
        end
      end
    end
  end

  // Count cycles without any command while the oldest entry waits past the cap
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stall_q <= '0;
    end else if (hold || counted == '0 || col_valid || row_valid) begin
      stall_q <= '0;
    end else if (stall_q != WAIT_MAX) begin
      stall_q <= stall_q + 1'b1;
    end
  end

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      for (int entry = 0; entry < QDEPTH; entry++) begin
        assert (wait_q[entry] <= bound);
      end
      assert (stall_q <= stall_bound);
    end
  end

  always_comb begin
    logic waited;
    waited = 1'b0;
    for (int entry = 0; entry < QDEPTH; entry++) begin
      waited = waited || wait_q[entry] >= 2;
    end
    if (rst_n) begin
      cover (waited);
      cover (stall_q >= 2);
    end
  end
`else
  for (genvar entry = 0; entry < QDEPTH; entry++) begin : g_entry
    a_oldest_issues :
    assert property (@(posedge clk) disable iff (!rst_n) wait_q[entry] <= bound)
    else $fatal(1, "%m failed");
  end

  a_oldest_served :
  assert property (@(posedge clk) disable iff (!rst_n) stall_q <= stall_bound)
  else $fatal(1, "%m failed");
`endif

endmodule
