+define+DOF_MAX_WIDTH=320
+define+DOF_MAX_LEVELS=5
+define+DOF_WARP_ROWS=1
rtl/dof_pkg.sv
rtl/dof_grad_pkg.sv
rtl/macros/fakeram_512x8.sv
rtl/macros/fakeram7_256x32.sv
rtl/macros/fakeram7_128x64.sv
rtl/macros/fakeram_256x64.sv
rtl/macros/fakeram_256x128.sv
rtl/macros/fakeram7_256x256.sv
rtl/macros/fakeram7_2048x39.sv
rtl/common/dof_ram.sv
rtl/common/dof_fifo_flop.sv
rtl/common/dof_fifo_ram.sv
rtl/common/dof_fifo.sv
rtl/common/dof_line_store.sv
rtl/dof_grad_stream.sv
rtl/dof_grad_fetch.sv
rtl/dof_grad_column.sv
rtl/dof_grad_running.sv
rtl/dof_grad_conf.sv
rtl/dof_grad.sv
dv/grad/tb_grad.sv
