// ============================================================================
// gw_cover.f : cover point modules and their binds
// ============================================================================
dv/cover/gw_cover.sv
dv/cover/gw_cover_bind.sv
