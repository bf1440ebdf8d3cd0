rtl/dof_pkg.sv
rtl/common/dof_reset_sync.sv
rtl/dof_csr.sv
dv/axi/tb_csr.sv
