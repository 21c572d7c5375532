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
read_slang -DFORMAL -DDVR_HARNESS=dvr_formal_top -f rtl/dvr.f --top dvr_formal_top dvr_formal_props.sv dvr_formal_top.sv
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
rtl
dv/checkers/dvr_formal_props.sv
dv/formal/dvr_formal_top.sv
