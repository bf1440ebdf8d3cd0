rtl/dof_pkg.sv
-f rtl/common.f
rtl/macros/fakeram_512x8.sv
rtl/macros/fakeram7_256x32.sv
rtl/macros/fakeram7_128x64.sv
rtl/macros/fakeram_256x64.sv
rtl/macros/fakeram_256x128.sv
rtl/macros/fakeram7_256x256.sv
rtl/macros/fakeram7_2048x39.sv
rtl/dof_sched_prior.sv
rtl/dof_sched_coarse.sv
dv/sched/tb_prior.sv
