[tasks]
release release_unit release_prove default_build
release_v1 release_unit release_prove narrow_build
release_reach release_unit narrow_build
slots slots_unit
slots_reach slots_unit
pyr pyr_unit
pyr_bmc pyr_unit
pyr_reach pyr_unit

[options]
release_prove: mode prove
release_prove: depth 8
release_reach: mode cover
release_reach: depth 30
slots: mode bmc
slots: depth 52
slots_reach: mode cover
slots_reach: depth 52
pyr: mode prove
pyr: depth 8
pyr_bmc: mode bmc
pyr_bmc: depth 24
pyr_reach: mode cover
pyr_reach: depth 40

[engines]
release_unit: smtbmc yices
slots: smtbmc bitwuzla
slots_reach: smtbmc yices
pyr_unit: smtbmc yices

[script]
default_build: read_slang -D SYNTHESIS -D DOF_MAX_WIDTH=64 -D DOF_MAX_LEVELS=2 --top dof_formal_ring_release \
narrow_build: read_slang -D SYNTHESIS -D DOF_MAX_WIDTH=64 -D DOF_MAX_LEVELS=2 -D DOF_V_RANGE=1 --top dof_formal_ring_release \
release_unit:   dof_pkg.sv dof_sched_ready.sv dof_sched_group.sv dof_sched_release.sv dof_formal_ring_release.sv
release_unit: prep -top dof_formal_ring_release
release_prove: chformal -remove -cover
slots_unit: read_slang -D SYNTHESIS -D DOF_MAX_WIDTH=64 -D DOF_MAX_LEVELS=2 --top dof_formal_ring_slots \
slots_unit:   dof_pkg.sv dof_ram.sv fakeram_512x8.sv fakeram7_256x32.sv fakeram7_128x64.sv fakeram_256x64.sv \
slots_unit:   fakeram_256x128.sv fakeram7_256x256.sv fakeram7_2048x39.sv dof_sched_ready.sv dof_sched_group.sv \
slots_unit:   dof_sched_issue.sv dof_sched_prior.sv dof_sched_coarse.sv dof_sched_release.sv dof_sched_rate.sv dof_sched_frame.sv \
slots_unit:   dof_sched.sv dof_formal_ring_slots.sv
slots_unit: prep -top dof_formal_ring_slots
slots_unit: cutpoint w:u_sched.frame_done w:u_sched.busy
slots: chformal -remove -cover
pyr_unit: read_slang -D SYNTHESIS -D DOF_MAX_WIDTH=64 -D DOF_MAX_LEVELS=2 --top dof_formal_ring_pyr \
pyr_unit:   dof_pkg.sv dof_ram.sv dof_skid.sv dof_fifo.sv dof_fifo_flop.sv dof_fifo_ram.sv dof_arbiter.sv fakeram_512x8.sv fakeram7_256x32.sv fakeram7_128x64.sv \
pyr_unit:   fakeram_256x64.sv fakeram_256x128.sv fakeram7_256x256.sv fakeram7_2048x39.sv dof_line_store.sv \
pyr_unit:   dof_pyr_filter.sv dof_pyr_writer.sv dof_pyr.sv dof_formal_ring_pyr.sv
pyr_unit: prep -top dof_formal_ring_pyr
pyr_unit: cutpoint w:u_pyr.u_filter.job_ready w:u_pyr.u_filter.job_done w:u_pyr.u_filter.read_valid w:u_pyr.u_filter.read_req w:u_pyr.u_filter.write_valid w:u_pyr.u_filter.write_req w:u_pyr.u_filter.write_data
pyr_unit: cutpoint w:u_pyr.u_writer.read_valid w:u_pyr.u_writer.read_req w:u_pyr.u_writer.row_write_valid w:u_pyr.u_writer.row_write w:u_pyr.u_writer.beat_valid w:u_pyr.u_writer.beat w:u_pyr.u_writer.row_done_frame w:u_pyr.u_writer.writer_seq w:u_pyr.u_writer.sent_ptr w:u_pyr.u_writer.written_ptr
pyr_unit: cutpoint w:u_pyr.u_store.window_rsp_valid w:u_pyr.u_store.window_rsp w:u_pyr.u_store.word_ready w:u_pyr.u_store.word_rsp_valid w:u_pyr.u_store.word_rdata
pyr: chformal -remove -cover
pyr_bmc: chformal -remove -cover
flatten
opt -full
opt_clean
setundef -anyseq

[files]
../../rtl/common/dof_ram.sv
../../rtl/macros/fakeram_512x8.sv
../../rtl/macros/fakeram7_256x32.sv
../../rtl/macros/fakeram7_128x64.sv
../../rtl/macros/fakeram_256x64.sv
../../rtl/macros/fakeram_256x128.sv
../../rtl/macros/fakeram7_256x256.sv
../../rtl/macros/fakeram7_2048x39.sv
../../rtl/dof_sched_issue.sv
../../rtl/dof_sched_prior.sv
../../rtl/dof_sched_coarse.sv
../../rtl/dof_sched_rate.sv
../../rtl/dof_sched_frame.sv
../../rtl/dof_sched.sv
../../rtl/dof_pkg.sv
../../rtl/dof_sched_ready.sv
../../rtl/dof_sched_group.sv
../../rtl/dof_sched_release.sv
dof_formal_ring_release.sv
../common/dof_formal_front_env.svh
dof_formal_ring_slots.sv
../../rtl/common/dof_skid.sv
../../rtl/common/dof_fifo.sv
../../rtl/common/dof_fifo_flop.sv
../../rtl/common/dof_fifo_ram.sv
../../rtl/common/dof_arbiter.sv
../../rtl/common/dof_line_store.sv
../../rtl/dof_pyr_filter.sv
../../rtl/dof_pyr_writer.sv
../../rtl/dof_pyr.sv
dof_formal_ring_pyr.sv
