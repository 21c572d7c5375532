# Proofs of the register file top at the smallest build: one lane, two banks,
# four registers, three read ports and one write port. Each task keeps the
# assertions of one group and removes the others.
#
# Tasks tagged unbounded are full proofs by PDR. PDR did not close the tasks
# tagged bounded within 25 minutes, so they are bounded checks from reset to
# a depth of 10 cycles, which covers eight issues, a full bank queue and the
# three-cycle read pipeline.

[tasks]
hazard bounded
read_order unbounded
queue bounded
buffer bounded
progress unbounded
ownership bounded

[options]
unbounded: mode prove
unbounded: timeout 1500
bounded: mode bmc
bounded: depth 10
bounded: timeout 2400

[engines]
unbounded: abc pdr
bounded: abc bmc3

[script]
read_slang -DFORMAL -I. --top dvr_formal_top dvr_map.v dvr_body.v dvr_byteen.v dvr_hazard.v dvr_ready.v dvr_tbflag.v dvr_spec.v dvr_slots.v dvr_wrport.v dvr_chain.v dvr_ram.v dvr_bank.v dvr_rdarb.v dvr_wrbuf.v dvr_undo.v dvr_lane.v dvr_xlane.v dvr_top.v dvr_formal_props.sv dvr_formal_top.sv
prep -top dvr_formal_top
flatten
hazard: select -set keep c:*a_read_raw c:*a_read_war %u c:*a_write_waw %u c:*a_write_war %u c:*a_write_open %u c:*a_slots_match %u
read_order: select -set keep c:*a_read_order c:*a_read_once %u c:*a_rd_response %u c:*a_slots_match %u
queue: select -set keep c:*a_queue_no_extra c:*a_queue_in_order %u c:*a_queue_latency %u
buffer: select -set keep c:*a_buffer_no_extra c:*a_buffer_in_order %u
progress: select -set keep c:*a_read_progress
ownership: select -set keep c:*a_bank_one_write c:*a_issue_free_slot %u c:*a_retire_done %u c:*a_slots_match %u
chformal -assert -remove t:$check @keep %d
opt_clean
techmap
opt -fast
abc -g AND
opt_clean
setundef -anyseq

[files]
rtl/dvr_defs.vh
rtl/dvr_map.v
rtl/dvr_body.v
rtl/dvr_byteen.v
rtl/dvr_hazard.v
rtl/dvr_ready.v
rtl/dvr_tbflag.v
rtl/dvr_spec.v
rtl/dvr_slots.v
rtl/dvr_wrport.v
rtl/dvr_chain.v
rtl/dvr_ram.v
rtl/dvr_bank.v
rtl/dvr_rdarb.v
rtl/dvr_wrbuf.v
rtl/dvr_undo.v
rtl/dvr_lane.v
rtl/dvr_xlane.v
rtl/dvr_top.v
dv/checkers/dvr_formal_props.sv
dv/formal/dvr_formal_top.sv
