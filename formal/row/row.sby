[tasks]
lemmas prove_task one_frame
lemmas4 prove_task
frames prove_task several_frames
reach cover_task one_frame
frames_reach cover_task several_frames
prior prove_task prior_one
prior_frames prove_task prior_several
prior_reach cover_task prior_several

[options]
prove_task: mode prove
prove_task: depth 8
cover_task: mode cover
cover_task: depth 40

[engines]
prove_task: smtbmc yices
cover_task: smtbmc yices

[script]
one_frame: read_slang -D SYNTHESIS -D DOF_MAX_WIDTH=64 -D DOF_MAX_LEVELS=2 --top dof_formal_row \
lemmas4: read_slang -D SYNTHESIS -D DOF_MAX_WIDTH=64 -D DOF_MAX_LEVELS=4 --top dof_formal_row \
prior_one: read_slang -D SYNTHESIS -D DOF_MAX_WIDTH=64 -D DOF_MAX_LEVELS=2 -D DOF_FORMAL_PRIOR --top dof_formal_row \
prior_several: read_slang -D SYNTHESIS -D DOF_MAX_WIDTH=64 -D DOF_MAX_LEVELS=2 -D DOF_FORMAL_PRIOR -G FRAMES=1 -G GRANT_WAIT=4 -G FRONT_WAIT=10 --top dof_formal_row \
several_frames: read_slang -D SYNTHESIS -D DOF_MAX_WIDTH=64 -D DOF_MAX_LEVELS=2 -G FRAMES=1 -G GRANT_WAIT=4 -G FRONT_WAIT=10 --top dof_formal_row \
  dof_pkg.sv \
  dof_sched_ready.sv \
  dof_sched_group.sv \
  dof_formal_row.sv
prep -top dof_formal_row
prove_task: chformal -remove -cover
flatten
opt -full
splitcells
splitnets
opt_clean
opt -full
setundef -anyseq

[files]
../../rtl/dof_pkg.sv
../../rtl/dof_sched_ready.sv
../../rtl/dof_sched_group.sv
dof_formal_row.sv
../common/dof_formal_front_env.svh
