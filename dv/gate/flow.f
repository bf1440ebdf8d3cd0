+define+DOF_GATE_LEVEL
-f dv/gate/macros.f
+incdir+dv/tb
dv/common/dof_axi_dram_pkg.sv
dv/common/dof_axi_dram.sv
dv/tb/dof_regs_pkg.sv
dv/tb/dof_tb_pkg.sv
dv/tb/dof_tb_apb.sv
dv/tb/dof_tb_stream.sv
dv/tb/tb_top.sv
