-f rtl/dof_sim.f
dv/common_blocks/tb_queue.sv
dv/common_blocks/tb_arbiter.sv
dv/common_blocks/tb_ram.sv
dv/common_blocks/tb_reset_sync.sv
