// ============================================================================
// lint.vlt : Verilator lint waivers with reasons
// ============================================================================

`verilator_config

// Package constants are shared by every unit; not every unit uses every one
lint_off -rule UNUSEDPARAM -file "*/chb_pkg.sv"

// The reset synchronizer flops its own reset input as data by design
lint_off -rule SYNCASYNCNET -file "*/chb_reset_sync.sv"
lint_off -rule SYNCASYNCNET -file "*/chb_top.sv" -match "*rst_n*"

// The DVFS sequencer reads the held target ratios, so the post pulse has no consumer
lint_off -rule UNUSEDSIGNAL -file "*/chb_top.sv" -match "*target_valid*"

// Power conversion status that only the power sequencer's assertions read
lint_off -rule UNUSEDSIGNAL -file "*/chb_power_seq.sv" -match "*volt_busy*"
lint_off -rule UNUSEDSIGNAL -file "*/chb_power_conv.sv" -match "*log_rsp_tag_i*"

// The sequencer reads the trims one cluster at a time through its trim port
lint_off -rule UNUSEDSIGNAL -file "*/chb_dvfs_seq.sv" -match "*'cfg_i'*"

// The core codes of each visit have no reader at the top level yet
lint_off -rule PINCONNECTEMPTY -file "*/chb_top.sv" -match "*code_*"
