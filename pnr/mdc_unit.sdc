# Layout constraints of the units, the sub-channel and the block (ASAP7 times are in ps)

set clock_period 1666
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 40 [get_clocks clk]

# Block ports
# Every data port starts with the budget of a port of the whole block, a third of the cycle on
# each side. The unit ports below get the budget of the neighbour that drives or reads them.
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max 550 $data_inputs
set_input_delay -clock clk -min 30 $data_inputs
set_output_delay -clock clk -max 550 [all_outputs]
set_output_delay -clock clk -min 30 [all_outputs]

# Clock of the neighbouring units
# A neighbour's registers hang on the same clock tree as this unit's, so the budgeted port delays
# count from the clock at one of this unit's register clock pins. With ideal port clocks a
# reg-to-port path would pay the whole tree once it is built, and a port-to-reg path would gain it.
set reference_pin {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  if {[string match */CLK [get_full_name $pin]]} {
    set reference_pin $pin
    break
  }
}

# Budget one class of unit ports
# An input's maximum delay is the latest arrival from the neighbour at the slow corner plus 40 ps
# of wire, rounded up, and its minimum is the neighbour's earliest arrival at the fast corner. An
# output's maximum delay is the neighbour's logic up to its registers and their setup, plus 40 ps
# of wire, and its minimum is the neighbour's shortest path to a register less its hold time.
# Both were taken from the units synthesized with their ports kept and timed with ideal clocks.
proc budget {direction max min patterns} {
  global reference_pin
  set reference {}
  if {[llength $reference_pin] > 0} {
    set reference [list -reference_pin $reference_pin]
  }
  foreach pattern $patterns {
    set ports [get_ports -quiet -filter "direction == $direction" $pattern]
    if {[llength $ports] == 0} {
      continue
    }
    if {$direction eq "input"} {
      set_input_delay -clock clk -max $max {*}$reference $ports
      set_input_delay -clock clk -min $min {*}$reference $ports
    } else {
      set_output_delay -clock clk -max $max {*}$reference $ports
      set_output_delay -clock clk -min $min {*}$reference $ports
    }
  }
}

# Reset from the synchronizer's register, through the block's reset tree down to the unit
# The block's own reset input has no APB select beside it in a unit, and keeps the block budget.
if {[llength [get_ports -quiet psel]] == 0} {
  budget input 400 30 {rst_n}
}

# Configuration from register block flops
budget input 200 30 {cfg* tcyc* sched_cfg* map_cfg* row_bits* two_ranks run}

# Scheduler commands into the queue, timing, refresh, power and probe units
# The valid bits pass the replay freeze after the scheduler's command register.
budget input 150 35 {issue.col_cmd* issue.col_tag* issue.row_valid issue.row_cmd*}
budget input 250 65 {issue.col_valid}
budget output 1000 0 {issue.col_tag*}
budget output 1200 0 {issue.col_valid}
budget output 1300 0 {issue.col_cmd* issue.row_valid}
budget output 1470 0 {issue.row_cmd*}

# Commands from the replay unit into the data path
# The data path's issue port is fed by the replay buffer's output select, not by the scheduler.
if {[llength [get_ports -quiet dfi_rddata*]] > 0} {
  budget input 400 50 {issue.* dfi_issue.*}
}
budget output 300 0 {dfi_a.col_tag* dfi_b.col_tag*}
budget output 800 0 {dfi_a.* dfi_b.*}

# Scheduler commands into the replay unit
budget input 150 35 {sched_a.* sched_b.*}
budget output 600 0 {sched_issue.*}

# Replay control into the sub-channel
budget input 250 35 {freeze cmd_gate failed rollback_* replay.freeze replay.cmd_gate replay.failed}
budget input 250 35 {replay.rollback_* replay.started replay_start}
# The acknowledged index is read from the acknowledgement queue, and its valid bit adds the age compare.
budget input 450 40 {wr_ack_qidx* replay.wr_ack_qidx*}
budget input 550 65 {wr_ack_valid replay.wr_ack_valid}
# The scheduler's ALERT is the replay gate less a failed replay, one gate after the replay registers.
budget input 250 35 {alert}
budget output 500 10 {ctrl_a.cmd_gate ctrl_b.cmd_gate}
budget output 800 15 {ctrl_a.rollback_valid ctrl_b.rollback_valid}
budget output 1000 20 {ctrl_a.wr_ack_* ctrl_b.wr_ack_* ctrl_a.failed ctrl_b.failed}
budget output 1000 20 {ctrl_a.rollback_depth* ctrl_b.rollback_depth*}
budget output 1200 0 {ctrl_a.freeze ctrl_b.freeze}

# Queue state into the scheduler, registered in the queue but for the age and new-entry bits
budget input 150 30 {queue.row_hit* queue.bank_open* queue.urgent* queue.col queue.port*}
budget input 150 30 {queue.slot* queue.merge queue.retry* queue.bank_is_open* queue.bank_*_hits*}
budget input 150 30 {queue.bank_hit_shared* queue.bank_force_* queue.write_ready_count* queue.*_waiting}
budget input 150 30 {queue.*_pressing queue.merge_free_idx* queue.new_valid queue.new_rank* queue.new_bg*}
budget input 150 30 {queue.new_bank queue.new_row* queue.rank_idle*}
budget input 250 35 {queue.hazard_clear* queue.older* queue.rank}
budget input 250 35 {queue.bg queue.bank queue.row queue.tag_kind* queue.merge_idx*}
budget input 250 35 {queue.bank_hot* queue.group_hot* queue.rank_hot*}
budget input 400 40 {queue.col_read* queue.col_write* queue.rmw_read*}
budget input 600 30 {queue.starved*}
# The next-cycle merge state is looked up from the write indexes of the data path and the replay unit.
budget input 1100 50 {queue.merge_free_next}
budget output 150 0 {sched.starved* sched.urgent* sched.merge_free_idx* sched.new_row*}
budget output 300 -5 {sched.hazard_clear* sched.row_hit* sched.bank_open*}
budget output 500 -5 {sched.col_read* sched.col_write*}
budget output 500 -5 {sched.row sched.col sched.port* sched.slot* sched.tag_kind* sched.merge}
budget output 500 -5 {sched.merge_idx* sched.retry* sched.bank_hit_shared* sched.read_waiting}
budget output 500 -5 {sched.*_pressing sched.new_valid sched.new_rank* sched.new_bg* sched.new_bank}
budget output 800 35 {sched.bank_*_hits* sched.bank_force_* sched.write_ready_count* sched.rank_idle*}
budget output 1000 -5 {sched.older* sched.bank_is_open*}
# The scheduler reads these fields and the location masks early in its pickers.
budget output 1300 20 {sched.rmw_read* sched.rank sched.bg* sched.bank}
budget output 1300 20 {sched.bank_hot* sched.group_hot* sched.rank_hot*}
# The scheduler registers the merge state and gates its read-modify-write picks with it.
budget output 400 0 {sched.merge_free_next}

# Queue and admission, each side registered but for the grant
budget input 150 30 {queue.free_valid queue.wdb_ready queue.bg_full*}
budget input 250 40 {queue.free_idx*}
budget input 150 30 {admit.valid admit.line* admit.wdata* admit.wmask* admit.qidx*}
budget input 600 30 {admit.grant}
budget output 150 5 {admit.free_idx*}
budget output 1200 35 {admit.free_valid admit.wdb_ready admit.bg_full*}
budget output 800 10 {queue.grant}
budget output 1200 0 {queue.valid queue.qidx*}
budget output 1300 5 {queue.line*}

# Decoder results into the queue
budget input 150 35 {dpath.dec_valid dpath.dec_action*}
budget input 250 35 {dpath.dec_tag* dpath.dec_status*}
budget input 400 45 {dpath.wr_out_valid}
budget input 600 60 {dpath.wr_out_qidx*}
budget output 800 20 {dpath.wr_out_*}
budget output 1200 30 {dpath.dec_valid}
budget output 1300 35 {dpath.dec_tag* dpath.dec_action* dpath.dec_status*}

# Timing engine, refresh manager and power unit into the scheduler
# The power unit reads the timing bits through the sub-channel's replay gate.
budget input 350 35 {timing.*}
budget input 150 35 {refresh.*}
budget input 150 35 {power.*}
budget output 850 70 {ok.*}
budget output 850 20 {req.*}
budget output 950 0 {power.*}

# Staged lines from the ports into admission
# The write data and mask come from the port's staging select after its line registers.
budget input 400 40 {port?.valid port?.line* port?.age*}
budget input 950 40 {port?.wdata* port?.wmask*}
budget output 300 0 {admit?.wdata* admit?.wmask*}
budget output 800 10 {admit?.age*}
budget output 1200 5 {admit?.valid admit?.line*}

# Admission grants into the ports
# The grant is the end of the admission pick, and the group block passes the queue's flags.
budget input 150 30 {admit?.bg_block*}
budget input 1250 110 {admit?.grant}
budget output 300 15 {port?.grant}
budget output 800 35 {port?.bg_block*}

# Scrub lines into admission
budget input 350 35 {scrub.valid scrub.line* scrub.wdata* scrub.wmask* scrub.age*}
budget output 900 5 {scrub.valid}
budget output 1100 5 {scrub.line*}
budget output 600 10 {scrub.age*}
budget output 200 5 {scrub.wdata* scrub.wmask*}
budget input 1250 110 {scrub.grant}
budget input 150 30 {scrub.bg_block*}
budget output 300 30 {scrub.grant scrub.bg_block*}

# Port requests into the mapper
# The line address is built by the port's burst splitter after its address registers.
budget input 150 35 {map.req_tag*}
budget input 600 80 {map.rsp_ready}
budget input 950 70 {map.req_valid}
budget input 1250 55 {map.req_addr*}
budget output 150 0 {map.req_valid map.req_addr* map.req_tag*}
budget output 800 20 {map.rsp_ready}

# Mapper responses into the ports
budget input 150 35 {map.rsp_valid map.rsp_tag* map.rsp_loc* map.rsp_tiled map.rsp_region*}
budget input 400 100 {map.req_ready}
budget output 500 25 {map.req_ready}
budget output 1000 30 {map.rsp_valid}
budget output 1200 0 {map.rsp_loc* map.rsp_tag* map.rsp_tiled map.rsp_region*}

# Read returns into the ports
# Read data is zeroed after the data path's result register when the line is poisoned.
budget input 150 30 {rdret?.valid}
budget input 250 45 {rdret?.port* rdret?.slot* rdret?.error}
budget input 400 50 {rdret?.data*}
budget output 500 -30 {rdret.data* rdret.error}
budget output 1200 0 {rdret.valid rdret.port* rdret.slot*}

# Write buffer and its clients
# The admission ready comes from a register in the buffer, whose layout puts hold buffers on the
# port, so it leaves the buffer at 218 ps at the slow corner.
budget input 260 30 {wdb.adm_ready}
budget input 200 30 {wdb.egr_r* wdb.egr_poison}
budget input 400 30 {wdb.adm_valid wdb.adm_idx* wdb.adm_data* wdb.adm_mask* wdb.egr_valid wdb.egr_idx*}
budget input 400 30 {wdb.egr_merge* wdb.mrg_* wdb.wb_*}
budget output 900 0 {wdb.adm_ready wdb.egr_r* wdb.egr_poison}
budget output 800 -25 {wdb.adm_* wdb.egr_valid wdb.egr_idx* wdb.egr_merge* wdb.mrg_* wdb.wb_*}

# Error manager and the sub-channel
budget input 250 30 {erase_* err.erase_* interval* promote* row_last* err.scrub_*}
budget output 800 0 {err.* err_valid err_line* walk_done verdict_loc*}
# The line location is looked up in the queue from the decoder's tag.
budget input 800 30 {err_a.line_loc* err_b.line_loc*}
budget input 150 30 {err_a.adm_* err_b.adm_* err_a.line_valid err_b.line_valid err_a.line}
budget input 150 30 {err_b.line err_a.walk_done err_b.walk_done}
budget output 250 0 {err_a.erase_* err_b.erase_* err_a.scrub_* err_b.scrub_*}

# Queue state into the power unit, and unit states out to the counters
budget input 150 35 {rank_idle* bank_is_open* rank_state*}
budget input 200 35 {wrdata_en* rddata_en* scheduling started replay_failed}
budget output 500 20 {rank_idle*}
budget output 250 15 {rank_state*}

# Firewall setting from the register block into the ports
# The commit and the shadows are registers, but the routed register block drives its ports through
# buffers, so their maximum delays are taken from its layout. The commit then fans out to the
# active setting and the burst counts of the port, which take 391 ps with setup.
budget input 300 50 {fw_commit}
budget input 350 35 {fw_shadow*}
budget output 450 5 {fw_commit}
budget output 150 0 {fw_shadow*}

# Firewall refusals and status from the ports into the register block
# The refusals are registers, and the status adds the compare of the port's burst counts.
budget input 250 30 {fw_refusal*}
budget input 400 50 {fw_settled* fw_quiet*}
budget output 150 0 {fw_refusal*}
budget output 350 50 {fw_settled* fw_quiet*}

# Firewall reset access
# The block's fw_default input must be tied off or held stable around the end of reset, so it is
# not timed. Timed against the block budget, it puts a hold chain on the D pins of the default
# access bits, which the commit shares.
set reset_access [get_ports -quiet {fw_default* fw_reset_access*}]
if {[llength $reset_access] > 0} {
  set_false_path -from $reset_access
}

# Mode-register writes and idle timers from the initialization sequencer
budget input 200 30 {mrw.valid mrw.rank* mrw.rcd mrw.addr* mrw.data* pd_idle* sr_idle*}
budget output 500 20 {mrw.done}
