[tasks]
store prove_task
store_l1 prove_task deep
store_l2 prove_task deep
store_l3 prove_task deep

[options]
prove_task: mode prove
prove_task: depth 8

[engines]
prove_task: smtbmc yices

[script]
~deep: read_slang -D SYNTHESIS -D DOF_MAX_WIDTH=64 -D DOF_MAX_LEVELS=2 --top dof_formal_coarse \
store_l1: read_slang -D SYNTHESIS -D DOF_MAX_WIDTH=64 -D DOF_MAX_LEVELS=4 -G COARSE_LEVEL=1 -G MAX_ROWS=64 --top dof_formal_coarse \
store_l2: read_slang -D SYNTHESIS -D DOF_MAX_WIDTH=64 -D DOF_MAX_LEVELS=4 -G COARSE_LEVEL=2 -G MAX_ROWS=64 --top dof_formal_coarse \
store_l3: read_slang -D SYNTHESIS -D DOF_MAX_WIDTH=64 -D DOF_MAX_LEVELS=4 -G COARSE_LEVEL=3 -G MAX_ROWS=64 --top dof_formal_coarse \
  dof_pkg.sv \
  dof_ram.sv \
  fakeram7_128x64.sv \
  dof_sched_prior.sv \
  dof_sched_coarse.sv \
  dof_formal_coarse.sv
prep -top dof_formal_coarse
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
