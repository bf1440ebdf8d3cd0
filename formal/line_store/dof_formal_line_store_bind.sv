bind dof_line_store dof_formal_line_store_check #(
    .PIX_W(PIX_W),
    .PORTS(PORTS)
) u_formal_check (
    .target_level ('0),
    .target_slot  (SLOT_W'(9)),
    .target_column(X_W'(17)),
    .target_row   ('0),
    .target_lane  ('0),
    .*
);
