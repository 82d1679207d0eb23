// Timing counters of one rank

module mdc_timing_rank
  import mdc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic freeze,
    input logic any_load,
    input logic [TCYC_W-1:0] any_value,
    input logic act_load,
    input logic [TCYC_W-1:0] act_value,
    input logic [TCYC_W-1:0] faw_value,
    input logic rd_load,
    input logic [TCYC_W-1:0] rd_value,
    input logic wr_load,
    input logic [TCYC_W-1:0] wr_value,
    input logic ref_row_load,
    input logic [TCYC_W-1:0] ref_row_value,
    input logic ref_col_load,
    input logic [TCYC_W-1:0] ref_col_value,
    input logic pd_row_load,
    input logic [TCYC_W-1:0] pd_row_value,
    input logic pd_col_load,
    input logic [TCYC_W-1:0] pd_col_value,
    input logic sb_load,
    input logic [TCYC_W-1:0] sb_value,
    input logic act_s_short,
    output logic any_ready_next,
    output logic act_ready_next,
    output logic rd_ready_next,
    output logic wr_ready_next,
    output logic ref_ready_next,
    output logic pd_ready_next,
    output logic refsb_ready_next,
    output logic act_spaced_ready_next
);

  localparam int FAW_ACTS = 4;

  logic act_gap_ready;
  logic rd_gap_ready;
  logic wr_gap_ready;
  logic faw_ready;
  logic faw_spaced_ready;
  logic sb_gap_ready;
  logic ref_row_ready;
  logic ref_col_ready;
  logic pd_row_ready;
  logic pd_col_ready;
  logic [FAW_ACTS-1:0][TCYC_W-1:0] window_q;
  logic [FAW_ACTS-1:0][TCYC_W-1:0] window_down;

  // Refresh, refresh management, mode-register write and exits to anything
  mdc_timing_counter u_any (
      .clk(clk),
      .rst_n(rst_n),
      .freeze(freeze),
      .load(any_load),
      .load_value(any_value),
      .ready_next(any_ready_next)
  );

  // Activate to activate of the rank
  mdc_timing_counter u_act (
      .clk(clk),
      .rst_n(rst_n),
      .freeze(freeze),
      .load(act_load),
      .load_value(act_value),
      .ready_next(act_gap_ready)
  );

  // Read after column commands and rank switch
  mdc_timing_counter u_rd (
      .clk(clk),
      .rst_n(rst_n),
      .freeze(freeze),
      .load(rd_load),
      .load_value(rd_value),
      .ready_next(rd_gap_ready)
  );

  // Write after column commands and rank switch
  mdc_timing_counter u_wr (
      .clk(clk),
      .rst_n(rst_n),
      .freeze(freeze),
      .load(wr_load),
      .load_value(wr_value),
      .ready_next(wr_gap_ready)
  );

  // Refresh after precharge
  mdc_timing_counter u_ref_row (
      .clk(clk),
      .rst_n(rst_n),
      .freeze(freeze),
      .load(ref_row_load),
      .load_value(ref_row_value),
      .ready_next(ref_row_ready)
  );

  // Refresh after auto-precharge
  mdc_timing_counter u_ref_col (
      .clk(clk),
      .rst_n(rst_n),
      .freeze(freeze),
      .load(ref_col_load),
      .load_value(ref_col_value),
      .ready_next(ref_col_ready)
  );

  // Power-state exit after entry
  mdc_timing_counter u_pd_row (
      .clk(clk),
      .rst_n(rst_n),
      .freeze(freeze),
      .load(pd_row_load),
      .load_value(pd_row_value),
      .ready_next(pd_row_ready)
  );

  // Power-down entry after read or write
  mdc_timing_counter u_pd_col (
      .clk(clk),
      .rst_n(rst_n),
      .freeze(freeze),
      .load(pd_col_load),
      .load_value(pd_col_value),
      .ready_next(pd_col_ready)
  );

  // Activate or same-bank refresh after same-bank refresh, for every bank of the rank
  mdc_timing_counter u_sb (
      .clk(clk),
      .rst_n(rst_n),
      .freeze(freeze),
      .load(sb_load),
      .load_value(sb_value),
      .ready_next(sb_gap_ready)
  );

  // Count down the last four activates
  always_comb begin
    for (int i = 0; i < FAW_ACTS; i++) begin
      window_down[i] = (window_q[i] == '0) ? '0 : window_q[i] - 1'b1;
    end
  end

  // Shift in a new activate, oldest at the top
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_q <= '0;
    end else if (!freeze) begin
      if (act_load) begin
        window_q <= {window_down[FAW_ACTS-2:0], faw_value};
      end else begin
        window_q <= window_down;
      end
    end
  end

  // Check the fourth-last activate after this cycle
  always_comb begin
    if (freeze) begin
      faw_ready = (window_q[FAW_ACTS-1] == '0);
    end else if (act_load) begin
      faw_ready = (window_q[FAW_ACTS-2] <= TCYC_W'(1));
    end else begin
      faw_ready = (window_q[FAW_ACTS-1] <= TCYC_W'(1));
    end
  end

  // Check the third-last activate, for an activate issuing now and another two cycles later
  always_comb begin
    if (freeze) begin
      faw_spaced_ready = (window_q[FAW_ACTS-2] == '0);
    end else if (act_load) begin
      faw_spaced_ready = (window_q[FAW_ACTS-3] <= TCYC_W'(1));
    end else begin
      faw_spaced_ready = (window_q[FAW_ACTS-2] <= TCYC_W'(1));
    end
  end

  assign act_ready_next = act_gap_ready && faw_ready && sb_gap_ready && any_ready_next;
  assign act_spaced_ready_next = act_s_short && act_gap_ready && faw_spaced_ready && sb_gap_ready
      && any_ready_next;
  assign refsb_ready_next = sb_gap_ready && any_ready_next;
  assign rd_ready_next  = rd_gap_ready && any_ready_next;
  assign wr_ready_next  = wr_gap_ready && any_ready_next;
  assign ref_ready_next = ref_row_ready && ref_col_ready && any_ready_next;
  assign pd_ready_next  = pd_row_ready && pd_col_ready && any_ready_next;

endmodule
