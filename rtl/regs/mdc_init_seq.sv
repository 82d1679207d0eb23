// Initialization sequencer, run-time mode-register writes and power registers

module mdc_init_seq
  import mdc_pkg::*;
  import mdc_reg_pkg::*;
(
    input logic clk,
    input logic rst_n,
    mdc_csr_if.unit csr,
    input logic dfi_init_complete,
    input logic two_ranks,
    input power_state_e [NUM_SUBCH-1:0][NUM_RANKS-1:0] rank_state,

    // Replay freeze and acknowledgement
    input logic replay_freeze,
    input logic replay_running,
    input logic replay_failed,
    input logic [REPLAY_TAU_W-1:0] ack_cycles,
    input logic command_shown,

    // Mode-register writes to the sub-channels
    mdc_mrw_if.src mrw_a,
    mdc_mrw_if.src mrw_b,

    output logic sched_go,
    output logic dram_reset_level,
    output logic [PD_IDLE_W-1:0] pd_idle,
    output logic [IDLE_COUNT_W-1:0] sr_idle
);

  localparam int OPCODE_LSB = 29;
  localparam logic [15:0] SEQ_WINDOW = ADDR_SEQ0_ENTRY;
  localparam int SEQ_WINDOW_SHIFT = SEQ_IDX_W + 2;

  typedef enum logic [2:0] {
    OP_DONE  = 3'd0,
    OP_MRW   = 3'd1,
    OP_WAIT  = 3'd2,
    OP_RESET = 3'd3
  } opcode_e;

  typedef enum logic [2:0] {
    SEQ_IDLE,
    SEQ_EXEC,
    SEQ_WAIT,
    SEQ_MRW,
    SEQ_NEXT
  } seq_e;

  // Mode-register write, as in a list entry and in MRW_CMD
  typedef struct packed {
    logic [2:0] opcode;
    logic rcd;
    logic [NUM_SUBCH-1:0] subch;
    logic [NUM_RANKS-1:0] ranks;
    logic [7:0] reserved;
    logic [7:0] addr;
    logic [7:0] data;
  } mrw_word_t;

  typedef struct packed {
    logic [29:0] reserved;
    logic skip;
    logic start;
  } init_ctrl_t;

  // Registers
  logic [SEQ_DEPTH-1:0][31:0] list_q;
  logic skip_q;
  logic busy_q;
  logic done_q;
  logic err_q;
  logic [SEQ_IDX_W-1:0] pointer_q;
  logic [PD_IDLE_W-1:0] pd_idle_q;
  logic [IDLE_COUNT_W-1:0] sr_idle_q;
  logic [OPCODE_LSB-1:0] mrw_cmd_q;
  logic mrw_busy_q;
  logic reset_level_q;

  // Sequencer
  seq_e seq_q;
  logic [31:0] entry_q;
  logic [SEQ_WAIT_W-1:0] wait_q;
  logic [REPLAY_TAU_W-1:0] quiet_q;
  logic settled;

  // Mode-register write issuer
  logic issuer_busy_q;
  logic [NUM_RANKS-1:0] ranks_left_q;
  logic [NUM_SUBCH-1:0] subch_q;
  logic [NUM_SUBCH-1:0] pending_q;
  logic rcd_q;
  logic [7:0] addr_q;
  logic [7:0] data_q;
  logic [RANK_W-1:0] rank_now;
  logic issuer_start;
  // The opcode and the reserved byte of a write are not used.
  /* verilator lint_off UNUSEDSIGNAL */
  mrw_word_t issuer_word;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_SUBCH-1:0] done_in;

  // Register decode
  logic running;
  logic scheduling;
  logic setup_seq;
  logic access_seq;
  logic [SEQ_IDX_W-1:0] access_index;
  logic write_access;
  logic write_commit;
  // Only the control bits of a written word are used.
  /* verilator lint_off UNUSEDSIGNAL */
  init_ctrl_t ctrl_word;
  init_ctrl_t ctrl_ones;
  /* verilator lint_on UNUSEDSIGNAL */
  mrw_word_t mrw_word;
  logic start_commit;
  logic mrw_commit;
  logic list_start;

  assign running = csr.enabled && dfi_init_complete;
  assign scheduling = running && (done_q || skip_q);

  // Decode the setup-phase address and return its word
  assign setup_seq = (csr.addr >> SEQ_WINDOW_SHIFT) == (SEQ_WINDOW >> SEQ_WINDOW_SHIFT)
      && csr.addr[1:0] == '0;

  always_comb begin
    csr.hit   = 1'b1;
    csr.rdata = '0;
    unique case (csr.addr)
      ADDR_PD_IDLE: csr.rdata = 32'(pd_idle_q);
      ADDR_SR_IDLE: csr.rdata = 32'(sr_idle_q);
      ADDR_POWER_STATUS: begin
        for (int s = 0; s < NUM_SUBCH; s++) begin
          for (int r = 0; r < NUM_RANKS; r++) begin
            csr.rdata[(s*NUM_RANKS+r)*2+:2] = rank_state[s][r];
          end
        end
      end
      ADDR_INIT_CTRL: csr.rdata = {30'd0, skip_q, 1'b0};
      ADDR_INIT_STATUS: csr.rdata = {18'd0, pointer_q, 5'd0, err_q, done_q, busy_q};
      ADDR_MRW_CMD: csr.rdata = 32'(mrw_cmd_q);
      ADDR_MRW_STATUS: csr.rdata = {31'd0, mrw_busy_q};
      default: begin
        csr.hit   = setup_seq;
        csr.rdata = list_q[csr.addr[SEQ_WINDOW_SHIFT-1:2]];
      end
    endcase
  end

  // Check access-phase writes
  assign csr.hit_static = 1'b0;
  assign access_seq = (csr.access_addr >> SEQ_WINDOW_SHIFT) == (SEQ_WINDOW >> SEQ_WINDOW_SHIFT);
  assign access_index = csr.access_addr[SEQ_WINDOW_SHIFT-1:2];
  assign write_access = csr.access && csr.write;
  assign write_commit = csr.commit && csr.write;
  assign ctrl_word = csr.wdata;
  assign ctrl_ones = csr.written_ones;
  assign mrw_word = csr.wdata;

  always_comb begin
    csr.refuse = 1'b0;
    if (write_access) begin
      if (access_seq && busy_q) begin
        csr.refuse = 1'b1;
      end
      if (csr.access_addr == ADDR_INIT_CTRL && (busy_q
          || (ctrl_ones.start && (!running || done_q || ctrl_word.skip))
          || (running && skip_q && !ctrl_word.skip))) begin
        csr.refuse = 1'b1;
      end
      if (csr.access_addr == ADDR_MRW_CMD && csr.strobe != '0 && (mrw_busy_q || busy_q
          || !scheduling || mrw_word.ranks == '0 || mrw_word.subch == '0
          || (mrw_word.ranks[1] && !two_ranks))) begin
        csr.refuse = 1'b1;
      end
    end
  end

  assign start_commit = write_commit && csr.access_addr == ADDR_INIT_CTRL && ctrl_ones.start;
  assign mrw_commit   = write_commit && csr.access_addr == ADDR_MRW_CMD && csr.strobe != '0;

  // Apply register writes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      list_q <= '0;
      skip_q <= RESET_INIT_CTRL_SKIP;
      pd_idle_q <= RESET_PD_IDLE_CYCLES;
      sr_idle_q <= RESET_SR_IDLE_CYCLES;
      mrw_cmd_q <= '0;
    end else if (write_commit) begin
      if (access_seq) begin
        list_q[access_index] <= csr.wdata;
      end
      unique case (csr.access_addr)
        ADDR_PD_IDLE: pd_idle_q <= csr.wdata[PD_IDLE_W-1:0];
        ADDR_SR_IDLE: sr_idle_q <= csr.wdata[IDLE_COUNT_W-1:0];
        ADDR_INIT_CTRL: skip_q <= ctrl_word.skip;
        ADDR_MRW_CMD: mrw_cmd_q <= mrw_word[OPCODE_LSB-1:0];
        default: ;
      endcase
    end
  end

  // Count the cycles since the last command on the DFI
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      quiet_q <= '0;
    end else if (command_shown) begin
      quiet_q <= '0;
    end else if (quiet_q != '1) begin
      quiet_q <= quiet_q + 1'b1;
    end
  end

  // A failed replay never acknowledges anything, and nothing reaches the DRAM after it.
  assign settled = replay_failed || (!replay_running && quiet_q >= ack_cycles);

  // Run the command list, stopping with the schedulers
  // A start that arrives during a freeze is still taken, because the write is not refused.
  assign list_start = seq_q == SEQ_EXEC && !replay_freeze
      && opcode_e'(entry_q[31:OPCODE_LSB]) == OP_MRW;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seq_q <= SEQ_IDLE;
      busy_q <= 1'b0;
      done_q <= 1'b0;
      err_q <= 1'b0;
      pointer_q <= '0;
      entry_q <= '0;
      wait_q <= '0;
      reset_level_q <= 1'b1;
    end else if (seq_q == SEQ_IDLE || !replay_freeze) begin
      unique case (seq_q)
        SEQ_IDLE: begin
          if (start_commit) begin
            seq_q <= SEQ_EXEC;
            busy_q <= 1'b1;
            err_q <= 1'b0;
            pointer_q <= '0;
            entry_q <= list_q[0];
          end
        end
        SEQ_EXEC: begin
          unique case (opcode_e'(entry_q[31:OPCODE_LSB]))
            OP_DONE: begin
              seq_q  <= SEQ_IDLE;
              busy_q <= 1'b0;
              done_q <= 1'b1;
            end
            OP_MRW: seq_q <= SEQ_MRW;
            OP_WAIT: begin
              seq_q  <= entry_q[SEQ_WAIT_W-1:0] == '0 ? SEQ_NEXT : SEQ_WAIT;
              wait_q <= entry_q[SEQ_WAIT_W-1:0];
            end
            OP_RESET: begin
              if (settled) begin
                seq_q <= SEQ_NEXT;
                reset_level_q <= entry_q[0];
              end
            end
            default: begin
              seq_q  <= SEQ_IDLE;
              busy_q <= 1'b0;
              err_q  <= 1'b1;
            end
          endcase
        end
        SEQ_WAIT: begin
          if (wait_q <= SEQ_WAIT_W'(1)) begin
            seq_q <= SEQ_NEXT;
          end else begin
            wait_q <= wait_q - 1'b1;
          end
        end
        SEQ_MRW: begin
          if (!issuer_busy_q) begin
            seq_q <= SEQ_NEXT;
          end
        end
        default: begin
          if (pointer_q == '1) begin
            seq_q  <= SEQ_IDLE;
            busy_q <= 1'b0;
            err_q  <= 1'b1;
          end else begin
            seq_q <= SEQ_EXEC;
            pointer_q <= pointer_q + 1'b1;
            entry_q <= list_q[pointer_q+1'b1];
          end
        end
      endcase
    end
  end

  // Issue mode-register writes rank by rank, both sub-channels together
  assign issuer_start = list_start || mrw_commit;
  assign issuer_word = list_start ? mrw_word_t'(entry_q) : mrw_word;
  assign done_in = {mrw_b.done, mrw_a.done};

  always_comb begin
    rank_now = '0;
    for (int r = NUM_RANKS - 1; r >= 0; r--) begin
      if (ranks_left_q[r]) begin
        rank_now = RANK_W'(r);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issuer_busy_q <= 1'b0;
      ranks_left_q <= '0;
      subch_q <= '0;
      pending_q <= '0;
      rcd_q <= 1'b0;
      addr_q <= '0;
      data_q <= '0;
      mrw_busy_q <= 1'b0;
    end else if (issuer_start) begin
      issuer_busy_q <= 1'b1;
      ranks_left_q <= issuer_word.ranks & {two_ranks, 1'b1};
      subch_q <= issuer_word.subch;
      pending_q <= '0;
      rcd_q <= issuer_word.rcd;
      addr_q <= issuer_word.addr;
      data_q <= issuer_word.data;
      mrw_busy_q <= mrw_commit;
    end else if (issuer_busy_q) begin
      if (pending_q != '0) begin
        pending_q <= pending_q & ~done_in;
        if ((pending_q & ~done_in) == '0) begin
          ranks_left_q[rank_now] <= 1'b0;
        end
      end else if (ranks_left_q == '0 || subch_q == '0) begin
        issuer_busy_q <= 1'b0;
        mrw_busy_q <= 1'b0;
      end else begin
        pending_q <= subch_q;
      end
    end
  end

  // Offer the current write to the selected sub-channels
  assign mrw_a.valid = pending_q[0];
  assign mrw_b.valid = pending_q[1];
  assign mrw_a.rank = rank_now;
  assign mrw_b.rank = rank_now;
  assign mrw_a.rcd = rcd_q;
  assign mrw_b.rcd = rcd_q;
  assign mrw_a.addr = addr_q;
  assign mrw_b.addr = addr_q;
  assign mrw_a.data = data_q;
  assign mrw_b.data = data_q;

  assign sched_go = done_q || skip_q;
  assign dram_reset_level = reset_level_q;
  assign pd_idle = pd_idle_q;
  assign sr_idle = sr_idle_q;

endmodule
