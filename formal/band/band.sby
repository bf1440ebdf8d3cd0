[tasks]
own j_unit
wrap j_unit
prior prior_unit
prior_reach prior_unit

[options]
j_unit: mode bmc
own: depth 36
wrap: depth 48
prior: mode bmc
prior: depth 40
prior_reach: mode cover
prior_reach: depth 40
prior_reach: vcd off

[engines]
j_unit: abc bmc3
prior_unit: smtbmc yices

[script]
j_unit: read_slang -D SYNTHESIS -D DOF_MAX_WIDTH=64 -D DOF_MAX_LEVELS=2 -D DOF_V_RANGE=1 --top dof_formal_band \
prior_unit: read_slang -D SYNTHESIS -D DOF_MAX_WIDTH=64 -D DOF_MAX_LEVELS=2 -D DOF_V_RANGE=1 --top dof_formal_band_prior \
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
  dof_line_store.sv \
  dof_band_pkg.sv \
  dof_band_fill.sv \
  dof_band_written.sv \
  dof_band_entries.sv \
  dof_band_store.sv \
  dof_band_prior.sv \
  dof_band.sv \
  dof_formal_band_check.sv \
  dof_formal_band.sv \
  dof_formal_band_prior.sv
j_unit: prep -top dof_formal_band
prior_unit: prep -top dof_formal_band_prior
prior: chformal -remove -cover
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
../../rtl/common/dof_line_store.sv
../../rtl/dof_band_pkg.sv
../../rtl/dof_band_fill.sv
../../rtl/dof_band_written.sv
../../rtl/dof_band_entries.sv
../../rtl/dof_band_store.sv
../../rtl/dof_band_prior.sv
../../rtl/dof_band.sv
dof_formal_band_check.sv
dof_formal_band.sv
dof_formal_band_prior.sv
