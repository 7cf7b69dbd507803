# =============================================================================
# wtt_timebase.sby : time base proof and covers
# =============================================================================

# Full widths. The proof is unbounded (k-induction).

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 30

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top wtt_timebase_formal wtt_pkg.sv wtt_timebase.sv wtt_timebase_props.sv wtt_timebase_formal.sv
prep -top wtt_timebase_formal

[files]
../rtl/wtt_pkg.sv
../rtl/wtt_timebase.sv
wtt_timebase_props.sv
wtt_timebase_formal.sv
