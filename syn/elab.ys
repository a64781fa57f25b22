# ============================================================================
# elab.ys : whole-design elaboration checks with Yosys
# ============================================================================

read_slang --keep-hierarchy --top chb_top -f rtl/chb.f
hierarchy -check -top chb_top
proc

# Only the clock-gate model may hold a latch
select -assert-none */t:$dlatch */t:$adlatch %u */t:$dlatchsr %u */t:$sr %u chb_clock_gate*/* %d

flatten
opt_clean
check -assert
