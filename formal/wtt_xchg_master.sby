# =============================================================================
# wtt_xchg_master.sby : master response queue proof and covers
# =============================================================================

# Queue depth 4 and full widths. The sync interval is free from 2^0 to 2^24
# cycles rather than from 2^14, so that SYNCs fall within the cover depth.
# The proof is unbounded (k-induction).

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 30

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top wtt_xchg_master_formal wtt_pkg.sv wtt_ram_flop.sv wtt_xchg_master.sv wtt_xchg_master_props.sv wtt_xchg_master_formal.sv
prep -top wtt_xchg_master_formal

[files]
../rtl/wtt_pkg.sv
../rtl/lib/wtt_ram_flop.sv
../rtl/wtt_xchg_master.sv
wtt_xchg_master_props.sv
wtt_xchg_master_formal.sv
