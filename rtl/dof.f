rtl/dof_pkg.sv
-f rtl/common.f
