rtl/dof_pkg.sv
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
rtl/dof_ingest_source.sv
rtl/dof_ingest.sv
dv/ingest/tb_ingest_abort_cycle.sv
