formal/wtt_handshake_props.sv
formal/wtt_regs_fifo_props.sv
formal/wtt_xchg_slave_props.sv
formal/wtt_timebase_props.sv
