# =============================================================================
# wtt_apb_slave.sby : APB slave and bridge proofs and covers
# =============================================================================

# The script turns every clk flop into a flop of the global clock, so clk
# has a rising edge at every step and pclk, which needs two steps per edge,
# at most one per two clk edges (533.33 MHz against at most 200 MHz). Flops
# without a reset start at zero, which nothing observes, because each is
# loaded before it is read. The storage answers one clk cycle after it takes
# an access, and five in the late task, which also holds pclk at half the clk
# rate. There the answer to an access that presetn dropped can arrive after
# clk has seen presetn rise again, so only the discard keeps it from a later
# access. Both proofs are unbounded (abc pdr). The waits counted in rounds are
# checked to a bounded depth only.

[tasks]
prove
late
bounds
cover

[options]
prove: mode prove
late: mode prove
bounds: mode bmc
bounds: depth 60
cover: mode cover
cover: depth 60
multiclock on

[engines]
prove: abc scorr; dc2; pdr
late: abc pdr
bounds: abc bmc3
cover: smtbmc yices

[script]
prove: read_slang -D FORMAL --top wtt_apb_slave --top wtt_sync_reset wtt_pkg.sv wtt_sync_bit.sv wtt_sync_reset.sv wtt_handshake.sv wtt_apb_slave.sv wtt_apb_slave_props.sv
prove: read_verilog -formal -sv wtt_apb_slave_formal.sv
late: read_slang -D FORMAL --top wtt_apb_slave --top wtt_sync_reset wtt_pkg.sv wtt_sync_bit.sv wtt_sync_reset.sv wtt_handshake.sv wtt_apb_slave.sv wtt_apb_slave_props.sv
late: read_verilog -formal -sv -DAPB_SLAVE_LATE wtt_apb_slave_formal.sv
late: chparam -set ResponseLatency 5 wtt_apb_slave_formal
bounds: read_slang -D FORMAL -D APB_SLAVE_BOUNDS --top wtt_apb_slave --top wtt_sync_reset wtt_pkg.sv wtt_sync_bit.sv wtt_sync_reset.sv wtt_handshake.sv wtt_apb_slave.sv wtt_apb_slave_props.sv
bounds: read_verilog -formal -sv -DAPB_SLAVE_BOUNDS wtt_apb_slave_formal.sv
cover: read_slang -D FORMAL --top wtt_apb_slave --top wtt_sync_reset wtt_pkg.sv wtt_sync_bit.sv wtt_sync_reset.sv wtt_handshake.sv wtt_apb_slave.sv wtt_apb_slave_props.sv
cover: read_verilog -formal -sv wtt_apb_slave_formal.sv
prep -top wtt_apb_slave_formal
flatten
opt_clean

# clk flops on the global clock
select -set clk_ff w:clk %co1:+[CLK] w:clk %d
async2sync @clk_ff
formalff -clk2ff @clk_ff
select -clear

# constant and unused flop bits dropped
setundef -zero -init
splitcells
opt -full -sat
opt_clean

[files]
../rtl/wtt_pkg.sv
../rtl/lib/wtt_sync_bit.sv
../rtl/lib/wtt_sync_reset.sv
../rtl/lib/wtt_handshake.sv
../rtl/wtt_apb_slave.sv
wtt_apb_slave_props.sv
wtt_apb_slave_formal.sv
