// Queue progress properties

module mdc_progress_props
  import mdc_pkg::*;
#(
    parameter int WAIT_W = 8,
    parameter bit SCALE_BY_HELD = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic [15:0] age_cap,
    input logic [WAIT_W-1:0] bound,
    input logic hold,

    // Admission, column commands and frees
    input logic adm_valid,
    input logic [QIDX_W-1:0] adm_idx,
    input logic col_valid,
    input logic [QIDX_W-1:0] col_idx,
    input logic [QDEPTH-1:0] free_now
);

  localparam logic [WAIT_W-1:0] WAIT_MAX = '1;

  logic [QDEPTH-1:0] held_q;
  logic [QDEPTH-1:0] issued_q;
  logic [QDEPTH-1:0][QDEPTH-1:0] ahead_q;
  logic [QDEPTH-1:0][15:0] age_q;
  logic [QDEPTH-1:0][WAIT_W-1:0] wait_q;
  logic [QDEPTH-1:0] oldest;
  logic [QDEPTH-1:0] pressed;
  logic [WAIT_W-1:0] limit;

  // Find the oldest held entry and whether it is past the age cap
  always_comb begin
    for (int entry = 0; entry < QDEPTH; entry++) begin
      oldest[entry]  = held_q[entry] && (ahead_q[entry] & held_q) == '0;
      pressed[entry] = oldest[entry] && !issued_q[entry] && age_q[entry] >= age_cap;
    end
  end

  // Allow the bound once for every held entry when asked
  always_comb begin
    limit = bound;
    if (SCALE_BY_HELD) begin
      limit = '0;
      for (int entry = 0; entry < QDEPTH; entry++) begin
        limit = limit + (held_q[entry] ? bound : '0);
      end
    end
  end

  // Follow every entry and count how long the oldest one waits past the cap
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q <= '0;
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
        end else if (pressed[entry] && wait_q[entry] != WAIT_MAX) begin
          wait_q[entry] <= wait_q[entry] + 1'b1;
        end
        if (col_valid && col_idx == QIDX_W'(entry)) begin
          issued_q[entry] <= 1'b1;
        end
        if (free_now[entry]) begin
          held_q[entry] <= 1'b0;
        end
        if (adm_valid && adm_idx == QIDX_W'(entry)) begin
          held_q[entry] <= 1'b1;
          issued_q[entry] <= 1'b0;
          ahead_q[entry] <= held_q & ~free_now;
          age_q[entry] <= '0;
          wait_q[entry] <= '0;
        end
      end
    end
  end

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      for (int entry = 0; entry < QDEPTH; entry++) begin
        assert (wait_q[entry] <= limit);
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (wait_q[0] >= 4 || wait_q[1] >= 4);
    end
  end
`else
  for (genvar entry = 0; entry < QDEPTH; entry++) begin : g_entry
    a_oldest_issues :
    assert property (@(posedge clk) disable iff (!rst_n) wait_q[entry] <= limit)
    else $fatal(1, "%m failed");
  end
`endif

endmodule
