rtl/common/dof_reset_sync.sv
rtl/common/dof_ram.sv
rtl/common/dof_skid.sv
rtl/common/dof_fifo_flop.sv
rtl/common/dof_fifo_ram.sv
rtl/common/dof_fifo.sv
rtl/common/dof_arbiter.sv
rtl/common/dof_line_store.sv
