rtl/wtt_pkg.sv
rtl/lib/wtt_div_serial.sv
rtl/lib/wtt_handshake.sv
rtl/lib/wtt_mul_serial.sv
rtl/lib/wtt_ram_flop.sv
rtl/lib/wtt_sync_bit.sv
rtl/lib/wtt_sync_reset.sv
rtl/wtt_apb_slave.sv
rtl/wtt_crc16.sv
rtl/wtt_ddmtd.sv
rtl/wtt_ddmtd_channel.sv
rtl/wtt_ddmtd_local.sv
rtl/wtt_ddmtd_port.sv
rtl/wtt_ddmtd_result.sv
rtl/wtt_exchange.sv
rtl/wtt_framer.sv
rtl/wtt_framer_rx.sv
rtl/wtt_framer_tx.sv
rtl/wtt_merger.sv
rtl/wtt_merger_arith.sv
rtl/wtt_pps_event.sv
rtl/wtt_regs.sv
rtl/wtt_regs_count.sv
rtl/wtt_regs_fifo.sv
rtl/wtt_regs_irq.sv
rtl/wtt_regs_rec.sv
rtl/wtt_regs_store.sv
rtl/wtt_servo.sv
rtl/wtt_servo_calc.sv
rtl/wtt_servo_input.sv
rtl/wtt_servo_miss.sv
rtl/wtt_servo_step.sv
rtl/wtt_timebase.sv
rtl/wtt_xchg_arith.sv
rtl/wtt_xchg_count.sv
rtl/wtt_xchg_master.sv
rtl/wtt_xchg_slave.sv
rtl/wtt_core.sv
