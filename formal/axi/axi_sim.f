-f dv/axi/axi.f
formal/axi/dof_formal_axi_env.sv
formal/axi/dof_formal_axi_check.sv
formal/axi/dof_formal_axi_bind.sv
