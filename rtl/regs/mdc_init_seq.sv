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

  localparam logic [15:0] SEQ_WINDOW = ADDR_SEQ0_ENTRY;
  localparam int SEQ_WINDOW_SHIFT = SEQ_IDX_W + 2;

  typedef enum logic [2:0] {
    SEQ_IDLE,
    SEQ_EXEC,
    SEQ_WAIT,
    SEQ_MRW,
    SEQ_NEXT
  } seq_e;

  // Registers
  logic [SEQ_DEPTH-1:0][31:0] list_q;
  logic skip_q;
  logic busy_q;
  logic done_q;
  logic err_q;
  logic [SEQ_IDX_W-1:0] pointer_q;
  logic [PD_IDLE_W-1:0] pd_idle_q;
  logic [IDLE_COUNT_W-1:0] sr_idle_q;
  mrw_cmd_layout_t mrw_cmd_q;
  logic mrw_busy_q;
  logic reset_level_q;

  // Sequencer
  seq_e seq_q;
  logic [31:0] entry_q;
  logic [SEQ_WAIT_W-1:0] wait_q;
  logic [REPLAY_TAU_W-1:0] quiet_q;
  logic settled;

  // Every format holds the opcode in the same bits, so the DONE view reads it for
  // any entry. Bits that an opcode does not use are ignored.
  /* verilator lint_off UNUSEDSIGNAL */
  seq_entry_done_layout_t done_entry;
  seq_entry_mrw_layout_t mrw_entry;
  seq_entry_wait_layout_t wait_entry;
  seq_entry_reset_layout_t reset_entry;
  /* verilator lint_on UNUSEDSIGNAL */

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
  // Reserved bits of the chosen command are not used.
  /* verilator lint_off UNUSEDSIGNAL */
  mrw_cmd_layout_t issuer_word;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_SUBCH-1:0] done_in;
  logic offer_open;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] owed;

  // Register decode
  logic running;
  logic scheduling;
  logic setup_seq;
  logic access_seq;
  logic [SEQ_IDX_W-1:0] access_index;
  logic write_access;
  logic write_commit;
  // Reserved bits of a written word are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  init_ctrl_layout_t ctrl_word;
  init_ctrl_layout_t ctrl_ones;
  mrw_cmd_layout_t mrw_word;
  pd_idle_layout_t pd_idle_word;
  sr_idle_layout_t sr_idle_word;
  /* verilator lint_on UNUSEDSIGNAL */
  logic mrw_strobed;
  logic start_commit;
  logic mrw_commit;
  logic list_start;

  assign running = csr.enabled && dfi_init_complete;
  assign scheduling = running && (done_q || skip_q);

  // Decode the setup-phase address and return its word
  assign setup_seq = (csr.addr >> SEQ_WINDOW_SHIFT) == (SEQ_WINDOW >> SEQ_WINDOW_SHIFT)
      && csr.addr[1:0] == '0;

  always_comb begin
    pd_idle_layout_t pd_idle_read;
    sr_idle_layout_t sr_idle_read;
    power_status_layout_t power_read;
    init_ctrl_layout_t ctrl_read;
    init_status_layout_t status_read;
    mrw_status_layout_t mrw_status_read;

    pd_idle_read = '0;
    pd_idle_read.cycles = pd_idle_q;
    sr_idle_read = '0;
    sr_idle_read.cycles = sr_idle_q;
    power_read = '0;
    power_read.a_rank0 = rank_state[0][0];
    power_read.a_rank1 = rank_state[0][1];
    power_read.b_rank0 = rank_state[1][0];
    power_read.b_rank1 = rank_state[1][1];
    ctrl_read = '0;
    ctrl_read.skip = skip_q;
    status_read = '0;
    status_read.busy = busy_q;
    status_read.done = done_q;
    status_read.err = err_q;
    status_read.pointer = pointer_q;
    mrw_status_read = '0;
    mrw_status_read.busy = mrw_busy_q;

    csr.hit = 1'b1;
    csr.rdata = '0;
    unique case (csr.addr)
      ADDR_PD_IDLE: csr.rdata = pd_idle_read;
      ADDR_SR_IDLE: csr.rdata = sr_idle_read;
      ADDR_POWER_STATUS: csr.rdata = power_read;
      ADDR_INIT_CTRL: csr.rdata = ctrl_read;
      ADDR_INIT_STATUS: csr.rdata = status_read;
      ADDR_MRW_CMD: csr.rdata = mrw_cmd_q;
      ADDR_MRW_STATUS: csr.rdata = mrw_status_read;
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
  assign pd_idle_word = csr.wdata;
  assign sr_idle_word = csr.wdata;

  // Act on MRW_CMD only when a lane that holds its fields is strobed
  assign mrw_strobed = (csr.strobe & LANES_MRW_CMD) != '0;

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
      if (csr.access_addr == ADDR_MRW_CMD && mrw_strobed && (mrw_busy_q || busy_q
          || !scheduling || mrw_word.ranks == '0 || mrw_word.subch == '0
          || (mrw_word.ranks[1] && !two_ranks))) begin
        csr.refuse = 1'b1;
      end
    end
  end

  assign start_commit = write_commit && csr.access_addr == ADDR_INIT_CTRL && ctrl_ones.start;
  assign mrw_commit   = write_commit && csr.access_addr == ADDR_MRW_CMD && mrw_strobed;

  // Apply register writes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      list_q <= '0;
      skip_q <= RESET_INIT_CTRL_SKIP;
      pd_idle_q <= RESET_PD_IDLE_CYCLES;
      sr_idle_q <= RESET_SR_IDLE_CYCLES;
      mrw_cmd_q <= RESET_MRW_CMD;
    end else if (write_commit) begin
      if (access_seq) begin
        list_q[access_index] <= csr.wdata;
      end
      unique case (csr.access_addr)
        ADDR_PD_IDLE: pd_idle_q <= pd_idle_word.cycles;
        ADDR_SR_IDLE: sr_idle_q <= sr_idle_word.cycles;
        ADDR_INIT_CTRL: skip_q <= ctrl_word.skip;
        ADDR_MRW_CMD: begin
          mrw_cmd_q.data  <= mrw_word.data;
          mrw_cmd_q.addr  <= mrw_word.addr;
          mrw_cmd_q.ranks <= mrw_word.ranks;
          mrw_cmd_q.subch <= mrw_word.subch;
          mrw_cmd_q.rcd   <= mrw_word.rcd;
        end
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

  // Decode the current entry
  assign done_entry = entry_q;
  assign mrw_entry = entry_q;
  assign wait_entry = entry_q;
  assign reset_entry = entry_q;

  // Run the command list, stopping with the schedulers and while the block is disabled
  // A start that arrives during a freeze is still taken, because the write is not refused.
  assign list_start = seq_q == SEQ_EXEC && running && !replay_freeze
      && done_entry.opcode == OPCODE_SEQ_ENTRY_MRW;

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
    end else if (seq_q == SEQ_IDLE || (running && !replay_freeze)) begin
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
          unique case (done_entry.opcode)
            OPCODE_SEQ_ENTRY_DONE: begin
              seq_q  <= SEQ_IDLE;
              busy_q <= 1'b0;
              done_q <= 1'b1;
            end
            OPCODE_SEQ_ENTRY_MRW: seq_q <= SEQ_MRW;
            OPCODE_SEQ_ENTRY_WAIT: begin
              seq_q  <= wait_entry.cycles == '0 ? SEQ_NEXT : SEQ_WAIT;
              wait_q <= wait_entry.cycles;
            end
            OPCODE_SEQ_ENTRY_RESET: begin
              if (settled) begin
                seq_q <= SEQ_NEXT;
                reset_level_q <= reset_entry.level;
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

  // Take the write from the list entry or from MRW_CMD
  always_comb begin
    issuer_word = mrw_word;
    if (list_start) begin
      issuer_word = '0;
      issuer_word.rcd = mrw_entry.rcd;
      issuer_word.subch = mrw_entry.subch;
      issuer_word.ranks = mrw_entry.ranks;
      issuer_word.addr = mrw_entry.addr;
      issuer_word.data = mrw_entry.data;
    end
  end

  // Issue mode-register writes rank by rank, both sub-channels together
  assign issuer_start = list_start || mrw_commit;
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
  // A list write is taken back while the block is disabled and offered again from the same rank
  // when it is enabled. A run-time write still issues, ahead of the stop's SRE.
  assign offer_open  = running || mrw_busy_q;
  assign mrw_a.valid = pending_q[0] && offer_open;
  assign mrw_b.valid = pending_q[1] && offer_open;

  // Name the ranks still owed a run-time write, so that a stop keeps them out of self-refresh
  always_comb begin
    for (int s = 0; s < NUM_SUBCH; s++) begin
      owed[s] = mrw_busy_q && subch_q[s] ? ranks_left_q : '0;
      if (pending_q != '0 && !pending_q[s]) begin
        owed[s][rank_now] = 1'b0;
      end
    end
  end

  assign mrw_a.owed = owed[0];
  assign mrw_b.owed = owed[1];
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
