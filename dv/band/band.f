rtl/dof_pkg.sv
rtl/macros/fakeram_512x8.sv
rtl/macros/fakeram7_256x32.sv
rtl/macros/fakeram7_128x64.sv
rtl/macros/fakeram_256x64.sv
rtl/macros/fakeram_256x128.sv
rtl/macros/fakeram7_256x256.sv
rtl/macros/fakeram7_2048x39.sv
rtl/common/dof_fifo_flop.sv
rtl/common/dof_ram.sv
rtl/common/dof_line_store.sv
rtl/dof_band_pkg.sv
rtl/dof_band_fill.sv
rtl/dof_band_written.sv
rtl/dof_band_entries.sv
rtl/dof_band_store.sv
rtl/dof_band_prior.sv
rtl/dof_band.sv
dv/band/tb_band.sv
