`verilator_config
// ============================================================================
// limit_abort.vlt : forceable limit request handshake
// ============================================================================

forceable -module "chb_limit_ctrl" -var "lns_req_valid_o"
forceable -module "chb_limit_ctrl" -var "lns_req_ready_i"
