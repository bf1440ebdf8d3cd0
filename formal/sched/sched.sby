[tasks]
ready prove_task one_frame
order prove_task one_frame
reach cover_task one_frame
watch watch_unit
watch_pdr watch_unit
watch_bmc watch_unit
prior prior_unit
prior_reach prior_unit


[options]
prove_task: mode bmc
ready: depth 41
order: depth 42
cover_task: mode cover
cover_task: depth 42
cover_task: vcd off
watch: mode prove
watch: depth 24
watch: vcd off
watch_pdr: mode prove
watch_bmc: mode bmc
watch_bmc: depth 41
prior: mode bmc
prior: depth 44
prior_reach: mode cover
prior_reach: depth 44
prior_reach: vcd off

[engines]
ready: smtbmc yices
order: abc bmc3
cover_task: smtbmc yices
watch: smtbmc bitwuzla
watch_pdr: abc pdr
watch_bmc: smtbmc yices
prior_unit: smtbmc yices

[script]
one_frame: read_slang -D SYNTHESIS -D DOF_MAX_WIDTH=64 -D DOF_MAX_LEVELS=2 --top dof_formal_sched \
watch_unit: read_slang -D SYNTHESIS -D DOF_MAX_WIDTH=64 -D DOF_MAX_LEVELS=2 -G FRAMES=1 --top dof_formal_sched \
prior_unit: read_slang -D SYNTHESIS -D DOF_MAX_WIDTH=64 -D DOF_MAX_LEVELS=2 -G PRIOR=1 --top dof_formal_sched \
  dof_pkg.sv \
  dof_ram.sv \
  fakeram_512x8.sv \
  fakeram7_256x32.sv \
  fakeram7_128x64.sv \
  fakeram_256x64.sv \
  fakeram_256x128.sv \
  fakeram7_256x256.sv \
  fakeram7_2048x39.sv \
  dof_sched_ready.sv \
  dof_sched_group.sv \
  dof_sched_issue.sv \
  dof_sched_prior.sv \
  dof_sched_coarse.sv \
  dof_sched_release.sv \
  dof_sched_rate.sv \
~prior_unit: dof_sched_frame.sv \
prior_unit: dof_formal_sched_frame.sv \
  dof_sched.sv \
  dof_formal_sched_check.sv \
  dof_formal_sched_watch.sv \
  dof_formal_sched_prior.sv \
  dof_formal_sched.sv
prep -top dof_formal_sched
flatten
ready: chformal -remove c:u_check.p_* c:*p_i_present %d c:*p_j_present %d c:*p_coarse_complete %d c:*p_i_held %d c:*p_j_held %d c:*p_row_buffer %d
order: chformal -remove c:*p_i_present c:*p_j_present c:*p_coarse_complete c:*p_i_held c:*p_j_held c:*p_row_buffer
prove_task: chformal -remove -cover
watch_unit: chformal -remove -cover
watch_unit: chformal -remove c:u_check.*
prior: chformal -remove -cover
prior_unit: chformal -remove c:u_check.*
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
../../rtl/macros/fakeram_512x8.sv
../../rtl/macros/fakeram7_256x32.sv
../../rtl/macros/fakeram7_128x64.sv
../../rtl/macros/fakeram_256x64.sv
../../rtl/macros/fakeram_256x128.sv
../../rtl/macros/fakeram7_256x256.sv
../../rtl/macros/fakeram7_2048x39.sv
../../rtl/dof_sched_ready.sv
../../rtl/dof_sched_group.sv
../../rtl/dof_sched_issue.sv
../../rtl/dof_sched_prior.sv
../../rtl/dof_sched_coarse.sv
../../rtl/dof_sched_release.sv
../../rtl/dof_sched_rate.sv
../../rtl/dof_sched_frame.sv
../../rtl/dof_sched.sv
../common/dof_formal_sched_rows.svh
dof_formal_sched_check.sv
dof_formal_sched_watch.sv
dof_formal_sched.sv
dof_formal_sched_frame.sv
dof_formal_sched_prior.sv
