[tasks]
prior bmc_task ready
prior_any bmc_task any
prior_data bmc_task data
prior_abort bmc_task aborts
prior_reach cover_task ready

[options]
bmc_task: mode bmc
prior: depth 24
prior_any: depth 20
prior_data: depth 20
prior_abort: depth 32
cover_task: mode cover
cover_task: depth 24
cover_task: vcd off

[engines]
smtbmc yices

[script]
ready: read_slang -D SYNTHESIS -D DOF_MAX_WIDTH=64 -D DOF_MAX_LEVELS=2 -G READY=1 --top dof_formal_post_prior \
any: read_slang -D SYNTHESIS -D DOF_MAX_WIDTH=64 -D DOF_MAX_LEVELS=2 --top dof_formal_post_prior \
data: read_slang -D SYNTHESIS -D DOF_MAX_WIDTH=64 -D DOF_MAX_LEVELS=2 -G DATA=1 --top dof_formal_post_prior \
aborts: read_slang -D SYNTHESIS -D DOF_MAX_WIDTH=64 -D DOF_MAX_LEVELS=2 -G READY=1 -G ABORTS=1 --top dof_formal_post_prior \
  dof_pkg.sv \
  dof_ram.sv \
  dof_fifo_flop.sv \
  fakeram_512x8.sv \
  fakeram7_256x32.sv \
  fakeram7_128x64.sv \
  fakeram_256x64.sv \
  fakeram_256x128.sv \
  fakeram7_256x256.sv \
  fakeram7_2048x39.sv \
  dof_post_rank.sv \
  dof_post_median.sv \
  dof_post_stats.sv \
  dof_post_prior.sv \
  dof_post.sv \
  dof_formal_post_prior.sv
prep -top dof_formal_post_prior
bmc_task: chformal -remove -cover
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
../../rtl/common/dof_fifo_flop.sv
../../rtl/macros/fakeram_512x8.sv
../../rtl/macros/fakeram7_256x32.sv
../../rtl/macros/fakeram7_128x64.sv
../../rtl/macros/fakeram_256x64.sv
../../rtl/macros/fakeram_256x128.sv
../../rtl/macros/fakeram7_256x256.sv
../../rtl/macros/fakeram7_2048x39.sv
../../rtl/dof_post_rank.sv
../../rtl/dof_post_median.sv
../../rtl/dof_post_stats.sv
../../rtl/dof_post_prior.sv
../../rtl/dof_post.sv
dof_formal_post_prior.sv
