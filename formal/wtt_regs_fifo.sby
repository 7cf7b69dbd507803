# =============================================================================
# wtt_regs_fifo.sby : event FIFO proof and covers
# =============================================================================

# Depth 8 and full widths. The proof is unbounded (k-induction).

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D FORMAL --top wtt_regs_fifo_formal -G Depth=8 wtt_pkg.sv wtt_ram_flop.sv wtt_regs_fifo.sv wtt_regs_fifo_props.sv wtt_regs_fifo_formal.sv
prep -top wtt_regs_fifo_formal

[files]
../rtl/wtt_pkg.sv
../rtl/lib/wtt_ram_flop.sv
../rtl/wtt_regs_fifo.sv
wtt_regs_fifo_props.sv
wtt_regs_fifo_formal.sv
