rtl/dof_pkg.sv
rtl/macros/fakeram_512x8.sv
rtl/macros/fakeram7_256x32.sv
rtl/macros/fakeram7_128x64.sv
rtl/macros/fakeram_256x64.sv
rtl/macros/fakeram_256x128.sv
rtl/macros/fakeram7_256x256.sv
rtl/macros/fakeram7_2048x39.sv
rtl/common/dof_ram.sv
rtl/common/dof_line_store.sv
rtl/dof_warp_bilinear.sv
rtl/dof_warp_tree.sv
rtl/dof_warp.sv
dv/warp/tb_warp.sv
