+define+DOF_V_RANGE=7
rtl/dof_pkg.sv
rtl/dof_solve_divider.sv
rtl/dof_solve_gside.sv
rtl/dof_solve_bside.sv
rtl/dof_solve.sv
dv/solve/tb_solve.sv
