bind dof_axi dof_formal_axi_env u_formal_env (.*);
bind dof_axi dof_formal_axi_check u_formal_check (.*);
