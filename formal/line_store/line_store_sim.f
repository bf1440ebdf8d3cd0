-f dv/line_store/line_store.f
formal/line_store/dof_formal_line_store_check.sv
formal/line_store/dof_formal_line_store_bind.sv
