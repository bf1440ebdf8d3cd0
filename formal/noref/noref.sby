[tasks]
rows rows_unit
rows_reach rows_unit
pace band_unit band_bmc
pace_deep band_unit band_bmc
pace_reach band_unit
flag flag_unit
flag_reach flag_unit

[options]
flag: mode prove
flag: depth 4
flag_reach: mode cover
flag_reach: depth 12

band_bmc: mode bmc
pace: depth 32
pace_deep: depth 40
pace_reach: mode cover
pace_reach: depth 30

rows: mode prove
rows: depth 8
rows_reach: mode cover
rows_reach: depth 40

[engines]
rows_unit: smtbmc yices
flag_unit: smtbmc yices
band_bmc: smtbmc yices
pace_reach: smtbmc yices

[script]
rows_unit: read_slang -D SYNTHESIS -D DOF_MAX_WIDTH=64 -D DOF_MAX_LEVELS=2 --top dof_formal_noref_rows \
rows_unit:   dof_pkg.sv dof_sched_ready.sv dof_sched_group.sv dof_formal_noref_rows.sv
rows_unit: prep -top dof_formal_noref_rows
rows: chformal -remove -cover
band_unit: read_slang -D SYNTHESIS -D DOF_MAX_WIDTH=64 -D DOF_MAX_LEVELS=2 -D DOF_V_RANGE=1 --top dof_formal_noref_band \
band_unit:   dof_pkg.sv dof_ram.sv dof_fifo_flop.sv fakeram_512x8.sv fakeram7_256x32.sv fakeram7_128x64.sv \
band_unit:   fakeram_256x64.sv fakeram_256x128.sv fakeram7_256x256.sv fakeram7_2048x39.sv dof_line_store.sv \
band_unit:   dof_band_pkg.sv dof_band_fill.sv dof_band_written.sv dof_band_entries.sv dof_band_store.sv dof_band_prior.sv \
band_unit:   dof_band.sv \
band_unit:   dof_formal_noref_band.sv
band_unit: prep -top dof_formal_noref_band
flag_unit: read_slang -D SYNTHESIS -D DOF_MAX_WIDTH=64 -D DOF_MAX_LEVELS=2 --top dof_formal_noref_flag \
flag_unit:   dof_pkg.sv dof_sched_frame.sv dof_formal_noref_flag.sv
flag_unit: prep -top dof_formal_noref_flag
flag: chformal -remove -cover
band_bmc: chformal -remove -cover
flatten
opt -full
band_unit: memory_map
band_unit: opt -full
band_unit: opt_clean
band_unit: opt -full
setundef -anyseq

[files]
../../rtl/dof_sched_ready.sv
../../rtl/dof_sched_group.sv
dof_formal_noref_rows.sv
../common/dof_formal_front_env.svh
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
dof_formal_noref_band.sv
../../rtl/dof_pkg.sv
../../rtl/dof_sched_frame.sv
dof_formal_noref_flag.sv
