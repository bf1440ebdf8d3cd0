[options]
mode prove
depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS --top dof_solve_bside_miter dof_pkg.sv dof_solve_bside.sv dof_solve_bside_mutant.sv dof_solve_bside_miter.sv
prep -top dof_solve_bside_miter
opt_dff
splitcells
opt -full

[files]
dof_pkg.sv
dof_solve_bside.sv
dof_solve_bside_mutant.sv
dof_solve_bside_miter.sv
