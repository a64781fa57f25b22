# ============================================================================
# dvfs.sby : DVFS ordering and progress proofs at two clusters of two cores
# ============================================================================

[tasks]
prove
drain

[options]
# k-induction over 16 steps, with the helper invariants of the harness
mode prove
depth 16
# The clock toggles on every step, so a cycle is two steps
multiclock on
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_verilog -formal chb_formal_clock.v
prove: read_slang -D SYNTHESIS --top chb_dvfs_formal chb_pkg.sv chb_clock_gate.sv chb_dvfs_core_rails.sv chb_dvfs_seq.sv harness.sv
drain: read_slang -D SYNTHESIS -D CHECK_DRAIN --top chb_dvfs_formal chb_pkg.sv chb_clock_gate.sv chb_dvfs_core_rails.sv chb_dvfs_seq.sv harness.sv
prep -top chb_dvfs_formal

[files]
../../../rtl/chb_pkg.sv
../../../rtl/chb_clock_gate.sv
../../../rtl/chb_dvfs_core_rails.sv
../../../rtl/chb_dvfs_seq.sv
../chb_formal_clock.v
harness.sv
