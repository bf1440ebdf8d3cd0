[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS --top dof_sched_group_miter dof_pkg.sv dof_sched_group.sv dof_sched_group_mutant.sv dof_sched_group_miter.sv
prep -top dof_sched_group_miter
opt_dff
splitcells
opt -full

[files]
dof_pkg.sv
dof_sched_group.sv
dof_sched_group_mutant.sv
dof_sched_group_miter.sv
