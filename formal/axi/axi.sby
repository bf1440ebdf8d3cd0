[tasks]
bmc plain
data plain
full plain
prove plain
limits_cover limit
abort plain
watch watch_unit
watch_cover watch_unit
rules rules_unit

[options]
bmc: mode bmc
bmc: depth 12
data: mode bmc
data: depth 10
full: mode prove
prove: mode prove
limits_cover: mode cover
limits_cover: depth 38
limits_cover: vcd off
abort: mode bmc
abort: depth 14
watch: mode prove
watch: depth 6
watch: vcd off
rules: mode prove
rules: depth 6
rules: vcd off
watch_cover: mode cover
watch_cover: depth 12
watch_cover: vcd off

[engines]
bmc: abc bmc3
data: abc bmc3
full: abc pdr
prove: abc pdr
limits_cover: smtbmc yices
abort: abc bmc3
watch: smtbmc bitwuzla
watch_cover: smtbmc yices
rules: smtbmc bitwuzla

[script]
plain: read_slang -D SYNTHESIS -D DOF_MAX_WIDTH=64 -D DOF_MAX_LEVELS=2 --top dof_formal_axi \
limit: read_slang -D SYNTHESIS -D DOF_FORMAL_LIMITS -D DOF_MAX_WIDTH=64 -D DOF_MAX_LEVELS=2 --top dof_formal_axi \
watch_unit: read_slang -D SYNTHESIS -D DOF_FORMAL_WATCH -D DOF_MAX_WIDTH=64 -D DOF_MAX_LEVELS=2 --top dof_formal_axi \
rules_unit: read_slang -D SYNTHESIS -D DOF_FORMAL_WATCH -D DOF_FORMAL_RULES -D DOF_MAX_WIDTH=64 -D DOF_MAX_LEVELS=2 --top dof_formal_axi \
  dof_pkg.sv \
  dof_ram.sv \
  dof_fifo_flop.sv \
  dof_fifo_ram.sv \
  dof_fifo.sv \
  dof_arbiter.sv \
  fakeram_512x8.sv \
  fakeram7_256x32.sv \
  fakeram7_128x64.sv \
  fakeram_256x64.sv \
  fakeram_256x128.sv \
  fakeram7_256x256.sv \
  fakeram7_2048x39.sv \
  dof_axi_split.sv \
  dof_axi_write.sv \
  dof_axi_read.sv \
  dof_axi.sv \
  dof_formal_axi_env.sv \
  dof_formal_axi_check.sv \
  dof_formal_axi_watch.sv \
  dof_formal_axi_split_rules.sv \
  dof_formal_axi.sv
# the reader leaves the arbiter lock undefined when LOCK is off, and later
# passes would fold it to one, so it is tied to its reset value here
setundef -zero w:*locked %ci1
prep -top dof_formal_axi
flatten
~data: chformal -remove c:*p_w_data_stable
abort: chformal -remove c:u_check.p_* c:*p_drain_complete %d c:*p_rows_done_across_aborts %d c:*p_read_beats_across_aborts %d c:*p_read_rows_across_aborts %d c:*p_b_matched %d c:*p_r_matched %d
watch: chformal -remove -cover
rules: chformal -remove -cover
rules: chformal -remove c:u_check.p_* c:*p_write_ids %d c:*p_read_ids %d c:*p_write_limit %d c:*p_band_limit %d c:*p_source_limit %d c:*p_b_matched %d c:*p_r_matched %d c:*p_aw_page %d c:*p_ar_page %d c:*p_aw_length %d c:*p_ar_length %d c:*p_aw_stable %d c:*p_w_stable %d c:*p_ar_stable %d
watch_cover: chformal -remove -assert
watch_cover: chformal -remove -cover c:u_check.*
watch: chformal -remove c:u_check.p_* c:*p_write_ids %d c:*p_read_ids %d c:*p_write_limit %d c:*p_band_limit %d c:*p_source_limit %d c:*p_b_matched %d c:*p_r_matched %d
full: chformal -remove c:u_check.p_* c:*p_aw_page %d c:*p_aw_length %d c:*p_aw_stable %d c:*p_ar_stable %d c:*p_w_stable %d c:*p_read_ids %d c:*p_write_ids %d
opt -full
memory_map
opt -full
splitcells
splitnets
opt_clean
opt -full

[files]
../../rtl/dof_pkg.sv
../../rtl/common/dof_ram.sv
../../rtl/common/dof_fifo_flop.sv
../../rtl/common/dof_fifo_ram.sv
../../rtl/common/dof_fifo.sv
../../rtl/common/dof_arbiter.sv
../../rtl/macros/fakeram_512x8.sv
../../rtl/macros/fakeram7_256x32.sv
../../rtl/macros/fakeram7_128x64.sv
../../rtl/macros/fakeram_256x64.sv
../../rtl/macros/fakeram_256x128.sv
../../rtl/macros/fakeram7_256x256.sv
../../rtl/macros/fakeram7_2048x39.sv
../../rtl/dof_axi_split.sv
../../rtl/dof_axi_write.sv
../../rtl/dof_axi_read.sv
../../rtl/dof_axi.sv
dof_formal_axi_env.sv
dof_formal_axi_check.sv
dof_formal_axi_watch.sv
dof_formal_axi_split_rules.sv
dof_formal_axi.sv
