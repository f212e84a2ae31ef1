`verilator_config
// ============================================================================
// tb_public.vlt : package sizes read by the testbench
// ============================================================================

public -module "cfy_pkg" -var "NMAX"
public -module "cfy_pkg" -var "LMAX"
