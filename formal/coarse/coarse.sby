[tasks]
store prove_task store_task
store_l1 prove_task store_task
store_l2 prove_task store_task
store_l3 prove_task store_task
prior prove_task prior_task prior_prove
prior_l2 prove_task prior_task prior_prove
prior_reach cover_task prior_task

[options]
prove_task: mode prove
store_task: depth 8
prior_prove: depth 4
cover_task: mode cover
cover_task: depth 40

[engines]
smtbmc yices

[script]
store: read_slang -D SYNTHESIS -D DOF_MAX_WIDTH=64 -D DOF_MAX_LEVELS=2 --top dof_formal_coarse \
store_l1: read_slang -D SYNTHESIS -D DOF_MAX_WIDTH=64 -D DOF_MAX_LEVELS=4 -G COARSE_LEVEL=1 -G MAX_ROWS=64 --top dof_formal_coarse \
store_l2: read_slang -D SYNTHESIS -D DOF_MAX_WIDTH=64 -D DOF_MAX_LEVELS=4 -G COARSE_LEVEL=2 -G MAX_ROWS=64 --top dof_formal_coarse \
store_l3: read_slang -D SYNTHESIS -D DOF_MAX_WIDTH=64 -D DOF_MAX_LEVELS=4 -G COARSE_LEVEL=3 -G MAX_ROWS=64 --top dof_formal_coarse \
prior: read_slang -D SYNTHESIS -D DOF_MAX_WIDTH=64 -D DOF_MAX_LEVELS=4 -G LEVELS=4 -G WIDTH=64 -G HEIGHT=64 --top dof_formal_prior \
prior_l2: read_slang -D SYNTHESIS -D DOF_MAX_WIDTH=64 -D DOF_MAX_LEVELS=2 -G LEVELS=2 -G WIDTH=64 -G HEIGHT=16 --top dof_formal_prior \
prior_reach: read_slang -D SYNTHESIS -D DOF_MAX_WIDTH=64 -D DOF_MAX_LEVELS=4 -G LEVELS=4 -G WIDTH=64 -G HEIGHT=8 --top dof_formal_prior \
  dof_pkg.sv \
  dof_ram.sv \
  fakeram7_128x64.sv \
  dof_sched_prior.sv \
  dof_sched_coarse.sv \
store_task:   dof_formal_coarse.sv
prior_task:   dof_formal_prior.sv
store_task: prep -top dof_formal_coarse
prior_task: prep -top dof_formal_prior
prove_task: chformal -remove -cover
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
../../rtl/macros/fakeram7_128x64.sv
../../rtl/dof_sched_prior.sv
../../rtl/dof_sched_coarse.sv
dof_formal_coarse.sv
dof_formal_prior.sv
