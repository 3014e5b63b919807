rtl/common/gft_pkg.sv
rtl/frer/gft_frer_pkg.sv
rtl/gate/gft_gcl_pkg.sv
rtl/mem/gft_sram_macro_stubs.sv
rtl/mem/gft_sram_macro.sv
rtl/mem/gft_sram_1p_tile.sv
rtl/mem/gft_sram_2p_tile.sv
rtl/mem/gft_ram_1p.sv
rtl/mem/gft_ram_2p.sv
rtl/mem/gft_fifo.sv
rtl/mem/gft_sync.sv
rtl/common/gft_tbl_port.sv
rtl/mac/gft_crc32.sv
rtl/mac/gft_mac_rx.sv
rtl/mms/gft_mms_rx.sv
rtl/parse/gft_parser.sv
rtl/cpu/gft_cpu_port.sv
rtl/fwd/gft_hdr_arb.sv
rtl/fwd/gft_fdb.sv
rtl/fwd/gft_vlan_table.sv
rtl/fwd/gft_classifier.sv
rtl/ct/gft_ct_permit.sv
rtl/fwd/gft_fwd_pipe.sv
rtl/psfp/gft_psfp_meter.sv
rtl/psfp/gft_psfp.sv
rtl/frer/gft_frer_update.sv
rtl/frer/gft_frer_records.sv
rtl/frer/gft_frer.sv
rtl/buf/gft_buf_arb.sv
rtl/buf/gft_ing_order.sv
rtl/buf/gft_ing_writer.sv
rtl/buf/gft_cell_refs.sv
rtl/buf/gft_cell_mgr.sv
rtl/buf/gft_queue_mgr.sv
rtl/buf/gft_pkt_mem.sv
rtl/buf/gft_egr_reader.sv
rtl/tx/gft_egr_shaper.sv
rtl/tx/gft_egr_proj.sv
rtl/tx/gft_egr_sched.sv
rtl/tx/gft_frame_editor.sv
rtl/tx/gft_tx_fcs.sv
rtl/tx/gft_egr_share.sv
rtl/tx/gft_mms_frag.sv
rtl/tx/gft_mms_tx.sv
rtl/tx/gft_mac_tx.sv
rtl/time/gft_timebase.sv
rtl/time/gft_time_reg.sv
rtl/time/gft_step_reg.sv
rtl/time/gft_ts_fifo.sv
rtl/gate/gft_seq_divider.sv
rtl/gate/gft_gcl_scan.sv
rtl/gate/gft_gcl_tracker.sv
rtl/gate/gft_gcl_guard.sv
rtl/gate/gft_gcl_step.sv
rtl/gate/gft_gate_engine.sv
rtl/gate/gft_gcl_commit.sv
rtl/regs/gft_apb_bridge.sv
rtl/regs/gft_irq_ctrl.sv
rtl/regs/gft_regs_port.sv
rtl/regs/gft_regs_gcl.sv
rtl/regs/gft_regs_table.sv
rtl/regs/gft_regs.sv
rtl/regs/gft_rmon_tap.sv
rtl/regs/gft_rmon.sv
rtl/ct/gft_ct_delay.sv
rtl/ct/gft_ct_egress.sv
rtl/ct/gft_ct_frer.sv
rtl/top/gft_port_slice.sv
rtl/top/gft_switch.sv
