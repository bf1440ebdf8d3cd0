rtl/dof_pkg.sv
-f rtl/common.f
rtl/macros/fakeram_512x8.sv
rtl/macros/fakeram7_256x32.sv
rtl/macros/fakeram7_128x64.sv
rtl/macros/fakeram_256x64.sv
rtl/macros/fakeram_256x128.sv
rtl/macros/fakeram7_256x256.sv
rtl/macros/fakeram7_2048x39.sv
rtl/dof_axi_split.sv
rtl/dof_axi_write.sv
rtl/dof_axi_read.sv
rtl/dof_axi.sv
dv/axi/tb_axi_pkg.sv
dv/axi/tb_axi_memory.sv
dv/axi/tb_axi_writer.sv
dv/axi/tb_axi_reader.sv
dv/axi/tb_axi.sv
