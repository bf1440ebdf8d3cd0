rtl/dof_pkg.sv
rtl/common/dof_ram.sv
rtl/macros/fakeram_512x8.sv
rtl/macros/fakeram7_256x32.sv
rtl/macros/fakeram7_128x64.sv
rtl/macros/fakeram_256x64.sv
rtl/macros/fakeram_256x128.sv
rtl/macros/fakeram7_256x256.sv
rtl/macros/fakeram7_2048x39.sv
rtl/dof_sched_ready.sv
rtl/dof_sched_group.sv
rtl/dof_sched_issue.sv
rtl/dof_sched_prior.sv
rtl/dof_sched_coarse.sv
rtl/dof_sched_rate.sv
rtl/dof_sched_release.sv
rtl/dof_sched_frame.sv
rtl/dof_sched.sv
dv/sched/tb.sv
