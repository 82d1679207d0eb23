// Sub-channel timing engine

module mdc_timing
  import mdc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input timing_cyc_t tcyc,
    input logic freeze,
    mdc_issue_if.dst issue,
    mdc_timing_if.engine ok
);

  // A counter loaded in cycle a holds n - LEAD in cycle a + 1, so it reads 0
  // in cycle t exactly when a command in cycle t + TIMING_LOOKAHEAD is n after a.
  localparam int LEAD = TIMING_LOOKAHEAD + 1;

  typedef struct packed {
    logic [TCYC_W-1:0] act_to_col;
    logic [TCYC_W-1:0] act_to_pre;
    logic [TCYC_W-1:0] act_to_act_bank;
    logic [TCYC_W-1:0] pre_to_act;
    logic [TCYC_W-1:0] act_to_act_s;
    logic [TCYC_W-1:0] act_to_act_l;
    logic [TCYC_W-1:0] faw;
    logic [TCYC_W-1:0] rd_to_rd_s;
    logic [TCYC_W-1:0] rd_to_rd_l;
    logic [TCYC_W-1:0] wr_to_wr_s;
    logic [TCYC_W-1:0] wr_to_wr_l;
    logic [TCYC_W-1:0] rd_to_wr;
    logic [TCYC_W-1:0] wr_to_rd_s;
    logic [TCYC_W-1:0] wr_to_rd_l;
    logic [TCYC_W-1:0] rd_to_rd_rank;
    logic [TCYC_W-1:0] wr_to_wr_rank;
    logic [TCYC_W-1:0] wr_to_rd_rank;
    logic [TCYC_W-1:0] rd_to_pre;
    logic [TCYC_W-1:0] wr_to_pre;
    logic [TCYC_W-1:0] rda_to_act;
    logic [TCYC_W-1:0] wra_to_act;
    logic [TCYC_W-1:0] refab_to_any;
    logic [TCYC_W-1:0] refsb_to_any;
    logic [TCYC_W-1:0] rfmab_to_any;
    logic [TCYC_W-1:0] rfmsb_to_any;
    logic [TCYC_W-1:0] refsb_to_other;
    logic [TCYC_W-1:0] mrw_to_any;
    logic [TCYC_W-1:0] pd_exit;
    logic [TCYC_W-1:0] sr_exit;
    logic [TCYC_W-1:0] pd_min;
    logic [TCYC_W-1:0] sr_min;
  } start_t;

  function automatic logic [TCYC_W-1:0] start_of(logic [TCYC_W-1:0] cycles);
    return (cycles > TCYC_W'(LEAD)) ? cycles - TCYC_W'(LEAD) : '0;
  endfunction

  start_t start_q;
  logic act_s_short;

  logic col_rd;
  logic col_wr;
  logic col_ap;
  logic row_act;
  logic row_pre;
  logic row_presb;
  logic row_preab;
  logic row_any;
  logic row_refsb_like;
  logic row_pd_entry;
  logic [NUM_RANKS-1:0] col_rank_hit;
  logic [NUM_BG-1:0] col_bg_hit;
  logic [NUM_BANK-1:0] col_bank_hit;
  logic [NUM_RANKS-1:0] row_rank_hit;
  logic [NUM_BG-1:0] row_bg_hit;
  logic [NUM_BANK-1:0] row_bank_hit;

  logic [TCYC_W-1:0] act_row_value;
  logic [TCYC_W-1:0] ap_value;
  logic [TCYC_W-1:0] col_pre_value;
  logic [TCYC_W-1:0] any_value;
  logic [TCYC_W-1:0] pd_row_value;
  logic [TCYC_W-1:0] bg_rd_value;
  logic [NUM_RANKS-1:0][TCYC_W-1:0] rank_rd_value;
  logic [NUM_RANKS-1:0][TCYC_W-1:0] rank_wr_value;

  logic [NUM_RANKS-1:0][BANKS_PER_RANK-1:0] bank_act_ready;
  logic [NUM_RANKS-1:0][BANKS_PER_RANK-1:0] bank_pre_ready;
  logic [NUM_RANKS-1:0][BANKS_PER_RANK-1:0] bank_col_ready;
  logic [NUM_RANKS-1:0][NUM_BG-1:0] bg_act_ready;
  logic [NUM_RANKS-1:0][NUM_BG-1:0] bg_rd_ready;
  logic [NUM_RANKS-1:0][NUM_BG-1:0] bg_wr_ready;
  logic [NUM_RANKS-1:0] rank_any_ready;
  logic [NUM_RANKS-1:0] rank_act_ready;
  logic [NUM_RANKS-1:0] rank_rd_ready;
  logic [NUM_RANKS-1:0] rank_wr_ready;
  logic [NUM_RANKS-1:0] rank_ref_ready;
  logic [NUM_RANKS-1:0] rank_pd_ready;
  logic [NUM_RANKS-1:0] rank_refsb_ready;
  logic [NUM_RANKS-1:0] rank_act_spaced_ready;

  // Register the counter start values
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_q <= '0;
    end else begin
      start_q.act_to_col <= start_of(tcyc.act_to_col);
      start_q.act_to_pre <= start_of(tcyc.act_to_pre);
      start_q.act_to_act_bank <= start_of(tcyc.act_to_act_bank);
      start_q.pre_to_act <= start_of(tcyc.pre_to_act);
      start_q.act_to_act_s <= start_of(tcyc.act_to_act_s);
      start_q.act_to_act_l <= start_of(tcyc.act_to_act_l);
      start_q.faw <= start_of(tcyc.faw);
      start_q.rd_to_rd_s <= start_of(tcyc.rd_to_rd_s);
      start_q.rd_to_rd_l <= start_of(tcyc.rd_to_rd_l);
      start_q.wr_to_wr_s <= start_of(tcyc.wr_to_wr_s);
      start_q.wr_to_wr_l <= start_of(tcyc.wr_to_wr_l);
      start_q.rd_to_wr <= start_of(tcyc.rd_to_wr);
      start_q.wr_to_rd_s <= start_of(tcyc.wr_to_rd_s);
      start_q.wr_to_rd_l <= start_of(tcyc.wr_to_rd_l);
      start_q.rd_to_rd_rank <= start_of(tcyc.rd_to_rd_rank);
      start_q.wr_to_wr_rank <= start_of(tcyc.wr_to_wr_rank);
      start_q.wr_to_rd_rank <= start_of(tcyc.wr_to_rd_rank);
      start_q.rd_to_pre <= start_of(tcyc.rd_to_pre);
      start_q.wr_to_pre <= start_of(tcyc.wr_to_pre);
      start_q.rda_to_act <= start_of(tcyc.rda_to_act);
      start_q.wra_to_act <= start_of(tcyc.wra_to_act);
      start_q.refab_to_any <= start_of(tcyc.refab_to_any);
      start_q.refsb_to_any <= start_of(tcyc.refsb_to_any);
      start_q.rfmab_to_any <= start_of(tcyc.rfmab_to_any);
      start_q.rfmsb_to_any <= start_of(tcyc.rfmsb_to_any);
      start_q.refsb_to_other <= start_of(tcyc.refsb_to_other);
      start_q.mrw_to_any <= start_of(tcyc.mrw_to_any);
      start_q.pd_exit <= start_of(tcyc.pd_exit);
      start_q.sr_exit <= start_of(tcyc.sr_exit);
      start_q.pd_min <= start_of(tcyc.pd_min);
      start_q.sr_min <= start_of(tcyc.sr_min);
    end
  end

  // Note whether tRRD_S fits in the lookahead, so an activate may follow another in two cycles
  assign act_s_short = tcyc.act_to_act_s <= TCYC_W'(TIMING_LOOKAHEAD);

  // Decode the column command; nothing loads while frozen
  assign col_rd = issue.col_valid && !freeze && (issue.col_cmd.kind == CMD_RD);
  assign col_wr = issue.col_valid && !freeze && (issue.col_cmd.kind == CMD_WR);
  assign col_ap = (col_rd || col_wr) && issue.col_cmd.ap;

  // Decode the row command
  always_comb begin
    row_act = 1'b0;
    row_pre = 1'b0;
    row_presb = 1'b0;
    row_preab = 1'b0;
    row_any = 1'b0;
    row_refsb_like = 1'b0;
    row_pd_entry = 1'b0;
    if (issue.row_valid && !freeze) begin
      unique case (issue.row_cmd.kind)
        CMD_ACT: row_act = 1'b1;
        CMD_PRE: row_pre = 1'b1;
        CMD_PRESB: row_presb = 1'b1;
        CMD_PREAB: row_preab = 1'b1;
        CMD_REFSB, CMD_RFMSB: row_refsb_like = 1'b1;
        CMD_REFAB, CMD_RFMAB, CMD_MRW, CMD_PDX, CMD_SRX: row_any = 1'b1;
        CMD_PDE, CMD_SRE: row_pd_entry = 1'b1;
        default: ;
      endcase
    end
  end

  // Decode the addresses one-hot
  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      col_rank_hit[r] = (issue.col_cmd.rank == RANK_W'(r));
      row_rank_hit[r] = (issue.row_cmd.rank == RANK_W'(r));
    end
    for (int g = 0; g < NUM_BG; g++) begin
      col_bg_hit[g] = (issue.col_cmd.bg == BG_W'(g));
      row_bg_hit[g] = (issue.row_cmd.bg == BG_W'(g));
    end
    for (int b = 0; b < NUM_BANK; b++) begin
      col_bank_hit[b] = (issue.col_cmd.bank == BANK_W'(b));
      row_bank_hit[b] = (issue.row_cmd.bank == BANK_W'(b));
    end
  end

  // Select start values by command kind
  always_comb begin
    unique case (issue.row_cmd.kind)
      CMD_ACT:   act_row_value = start_q.act_to_act_bank;
      CMD_REFSB: act_row_value = start_q.refsb_to_any;
      CMD_RFMSB: act_row_value = start_q.rfmsb_to_any;
      default:   act_row_value = start_q.pre_to_act;
    endcase
    unique case (issue.row_cmd.kind)
      CMD_REFAB: any_value = start_q.refab_to_any;
      CMD_RFMAB: any_value = start_q.rfmab_to_any;
      CMD_PDX:   any_value = start_q.pd_exit;
      CMD_SRX:   any_value = start_q.sr_exit;
      default:   any_value = start_q.mrw_to_any;
    endcase
    pd_row_value = (issue.row_cmd.kind == CMD_SRE) ? start_q.sr_min : start_q.pd_min;
    ap_value = col_rd ? start_q.rda_to_act : start_q.wra_to_act;
    col_pre_value = col_rd ? start_q.rd_to_pre : start_q.wr_to_pre;
    bg_rd_value = col_rd ? start_q.rd_to_rd_l : start_q.wr_to_rd_l;
  end

  // Select rank start values by rank switch
  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      if (col_rank_hit[r]) begin
        rank_rd_value[r] = col_rd ? start_q.rd_to_rd_s : start_q.wr_to_rd_s;
        rank_wr_value[r] = col_rd ? start_q.rd_to_wr : start_q.wr_to_wr_s;
      end else begin
        rank_rd_value[r] = col_rd ? start_q.rd_to_rd_rank : start_q.wr_to_rd_rank;
        rank_wr_value[r] = col_rd ? start_q.rd_to_wr : start_q.wr_to_wr_rank;
      end
    end
  end

  // Build the bank counters
  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_rank_banks
    for (genvar g = 0; g < NUM_BG; g++) begin : g_bg_banks
      for (genvar b = 0; b < NUM_BANK; b++) begin : g_bank
        logic row_hit;
        logic col_hit;
        logic act_row_load;

        assign row_hit = row_rank_hit[r] && row_bg_hit[g] && row_bank_hit[b];
        assign col_hit = col_rank_hit[r] && col_bg_hit[g] && col_bank_hit[b];
        assign act_row_load = ((row_act || row_pre) && row_hit)
            || ((row_presb || row_refsb_like) && row_rank_hit[r] && row_bank_hit[b])
            || (row_preab && row_rank_hit[r]);

        mdc_timing_bank u_bank (
            .clk(clk),
            .rst_n(rst_n),
            .freeze(freeze),
            .act_row_load(act_row_load),
            .act_row_value(act_row_value),
            .act_col_load(col_ap && col_hit),
            .act_col_value(ap_value),
            .pre_row_load(row_act && row_hit),
            .pre_row_value(start_q.act_to_pre),
            .pre_col_load((col_rd || col_wr) && col_hit),
            .pre_col_value(col_pre_value),
            .col_load(row_act && row_hit),
            .col_value(start_q.act_to_col),
            .act_ready_next(bank_act_ready[r][g*NUM_BANK+b]),
            .pre_ready_next(bank_pre_ready[r][g*NUM_BANK+b]),
            .col_ready_next(bank_col_ready[r][g*NUM_BANK+b])
        );
      end
    end
  end

  // Build the bank-group counters
  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_rank_bgs
    for (genvar g = 0; g < NUM_BG; g++) begin : g_bg
      logic row_hit;
      logic col_hit;

      assign row_hit = row_rank_hit[r] && row_bg_hit[g];
      assign col_hit = col_rank_hit[r] && col_bg_hit[g];

      mdc_timing_counter u_act (
          .clk(clk),
          .rst_n(rst_n),
          .freeze(freeze),
          .load(row_act && row_hit),
          .load_value(start_q.act_to_act_l),
          .ready_next(bg_act_ready[r][g])
      );

      mdc_timing_counter u_rd (
          .clk(clk),
          .rst_n(rst_n),
          .freeze(freeze),
          .load((col_rd || col_wr) && col_hit),
          .load_value(bg_rd_value),
          .ready_next(bg_rd_ready[r][g])
      );

      mdc_timing_counter u_wr (
          .clk(clk),
          .rst_n(rst_n),
          .freeze(freeze),
          .load(col_wr && col_hit),
          .load_value(start_q.wr_to_wr_l),
          .ready_next(bg_wr_ready[r][g])
      );
    end
  end

  // Build the rank counters
  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_rank
    mdc_timing_rank u_rank (
        .clk(clk),
        .rst_n(rst_n),
        .freeze(freeze),
        .any_load(row_any && row_rank_hit[r]),
        .any_value(any_value),
        .act_load(row_act && row_rank_hit[r]),
        .act_value(start_q.act_to_act_s),
        .faw_value(start_q.faw),
        .rd_load(col_rd || col_wr),
        .rd_value(rank_rd_value[r]),
        .wr_load(col_rd || col_wr),
        .wr_value(rank_wr_value[r]),
        .ref_row_load((row_pre || row_presb || row_preab || row_refsb_like) && row_rank_hit[r]),
        .ref_row_value(act_row_value),
        .sb_load(row_refsb_like && row_rank_hit[r]),
        .sb_value(start_q.refsb_to_other),
        .act_s_short(act_s_short),
        .ref_col_load(col_ap && col_rank_hit[r]),
        .ref_col_value(ap_value),
        .pd_row_load(row_pd_entry && row_rank_hit[r]),
        .pd_row_value(pd_row_value),
        .pd_col_load((col_rd || col_wr) && col_rank_hit[r]),
        .pd_col_value(col_pre_value),
        .any_ready_next(rank_any_ready[r]),
        .act_ready_next(rank_act_ready[r]),
        .rd_ready_next(rank_rd_ready[r]),
        .wr_ready_next(rank_wr_ready[r]),
        .ref_ready_next(rank_ref_ready[r]),
        .pd_ready_next(rank_pd_ready[r]),
        .refsb_ready_next(rank_refsb_ready[r]),
        .act_spaced_ready_next(rank_act_spaced_ready[r])
    );
  end

  // Register every readiness bit
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ok.bank_act_ok <= '0;
      ok.bank_pre_ok <= '0;
      ok.bank_rd_ok <= '0;
      ok.bank_wr_ok <= '0;
      ok.bg_act_ok <= '0;
      ok.bg_rd_ok <= '0;
      ok.bg_wr_ok <= '0;
      ok.rank_act_ok <= '0;
      ok.rank_rd_ok <= '0;
      ok.rank_wr_ok <= '0;
      ok.rank_ref_ok <= '0;
      ok.rank_mrw_ok <= '0;
      ok.rank_pd_ok <= '0;
      ok.rank_refsb_ok <= '0;
      ok.rank_act_spaced_ok <= '0;
    end else begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        ok.bank_act_ok[r] <= bank_act_ready[r];
        ok.bank_pre_ok[r] <= bank_pre_ready[r] & {BANKS_PER_RANK{rank_any_ready[r]}};
        ok.bank_rd_ok[r]  <= bank_col_ready[r];
        ok.bank_wr_ok[r]  <= bank_col_ready[r];
      end
      ok.bg_act_ok <= bg_act_ready;
      ok.bg_rd_ok <= bg_rd_ready;
      ok.bg_wr_ok <= bg_wr_ready;
      ok.rank_act_ok <= rank_act_ready;
      ok.rank_rd_ok <= rank_rd_ready;
      ok.rank_wr_ok <= rank_wr_ready;
      ok.rank_ref_ok <= rank_ref_ready;
      ok.rank_mrw_ok <= rank_any_ready;
      ok.rank_pd_ok <= rank_pd_ready;
      ok.rank_refsb_ok <= rank_refsb_ready;
      ok.rank_act_spaced_ok <= rank_act_spaced_ready;
    end
  end

endmodule
