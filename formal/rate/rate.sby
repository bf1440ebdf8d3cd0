[tasks]
slots prove_task
wait prove_task
gap prove_task gap_props
gap_bmc bmc_task gap_props
reach cover_task

[options]
slots: mode prove
slots: depth 4
gap: mode prove
gap: depth 50
gap_bmc: mode bmc
gap_bmc: depth 24
wait: mode prove
wait: depth 4
cover_task: mode cover
cover_task: depth 90

[engines]
slots: smtbmc yices
gap: smtbmc yices
gap_bmc: abc bmc3
wait: smtbmc yices
cover_task: smtbmc yices

[script]
read_slang -D SYNTHESIS -D DOF_MAX_WIDTH=64 -D DOF_MAX_LEVELS=2 --top dof_formal_rate \
  dof_pkg.sv \
  dof_ram.sv \
  dof_sched_issue.sv \
  dof_sched_prior.sv \
  dof_sched_coarse.sv \
  dof_formal_rate.sv
prep -top dof_formal_rate
prove_task: chformal -remove -cover
bmc_task: chformal -remove -cover
slots: chformal -remove c:p_next_ring c:*p_queue_ring c:p_accept_ring c:p_issue_in_pass c:*p_history_in_pass c:p_context_wait c:p_group_gap c:*p_pending_answered c:p_fetch_for_head c:p_prepared_with_head c:p_guess_in_fetch c:p_window_returning c:p_build_in_range c:p_fetch_in_range
gap_props: chformal -remove c:p_next_ring c:*p_queue_ring c:p_accept_ring c:p_issue_in_pass c:*p_history_in_pass c:p_context_wait c:p_group_slots c:p_offset_held c:p_pass_in_range
wait: chformal -remove c:p_group_gap c:p_group_slots c:p_fetch_for_head c:p_prepared_with_head c:p_guess_in_fetch c:p_window_returning c:p_build_in_range c:p_fetch_in_range
flatten
opt -full
memory_map
opt -full
splitcells
splitnets
opt_clean
opt -full
setundef -anyseq

[files]
../../rtl/dof_pkg.sv
../../rtl/common/dof_ram.sv
../../rtl/dof_sched_issue.sv
../../rtl/dof_sched_prior.sv
../../rtl/dof_sched_coarse.sv
dof_formal_rate.sv
