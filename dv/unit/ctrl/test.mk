CTRL_CASES := regs shadow irq cmd_meet drop_meet \
  pending_timeout confirm_flow dr6_pending_match dr8_confirm_room \
  record_20m record_1m4 record_15m record_borrow record_first drop_group ring_backpressure \
  ring_full ring_error ring_settle snapshot reset_traffic load_frame load_frame_tdd confirm_pair \
  confirm_expiry confirm_carriers cp_symbols confirm_owed confirm_order \
  confirm_sectors confirm_alias seed_during_walk reseed_walk
CTRL_CASES += cover_states

TESTS += $(addprefix ctrl_,$(CTRL_CASES))
LINT_TOPS += hoh_regs hoh_cell_ctrl hoh_report_dma hoh_irq hoh_scheduler_link hoh_measure_link

test-ctrl_regs:
	$(call sim_run,ctrl_regs,tb_ctrl,dv/unit/ctrl/tb.f,1,+test=ctrl_regs)

test-ctrl_shadow:
	$(call sim_run,ctrl_shadow,tb_ctrl,dv/unit/ctrl/tb.f,2,+test=ctrl_shadow)

test-ctrl_irq:
	$(call sim_run,ctrl_irq,tb_ctrl,dv/unit/ctrl/tb.f,3,+test=ctrl_irq)

test-ctrl_cmd_meet:
	$(call sim_run,ctrl_cmd_meet,tb_ctrl,dv/unit/ctrl/tb.f,4,+test=ctrl_cmd_meet)

test-ctrl_drop_meet:
	$(call sim_run,ctrl_drop_meet,tb_ctrl,dv/unit/ctrl/tb.f,25,+test=ctrl_drop_meet)

test-ctrl_pending_timeout:
	$(call sim_run,ctrl_pending_timeout,tb_ctrl,dv/unit/ctrl/tb.f,5,+test=ctrl_pending_timeout)

test-ctrl_confirm_flow:
	$(call sim_run,ctrl_confirm_flow,tb_ctrl,dv/unit/ctrl/tb.f,6,+test=ctrl_confirm_flow +watchdog=16000000)

test-ctrl_dr6_pending_match:
	$(call sim_run,ctrl_dr6_pending_match,tb_ctrl,dv/unit/ctrl/tb.f,7,+test=ctrl_dr6_pending_match +watchdog=10000000)

test-ctrl_dr8_confirm_room:
	$(call sim_run,ctrl_dr8_confirm_room,tb_ctrl,dv/unit/ctrl/tb.f,8,+test=ctrl_dr8_confirm_room)

test-ctrl_record_20m:
	$(call sim_run,ctrl_record_20m,tb_ctrl,dv/unit/ctrl/tb.f,9,+test=ctrl_record_20m)

test-ctrl_record_1m4:
	$(call sim_run,ctrl_record_1m4,tb_ctrl,dv/unit/ctrl/tb.f,10,+test=ctrl_record_1m4)

test-ctrl_record_15m:
	$(call sim_run,ctrl_record_15m,tb_ctrl,dv/unit/ctrl/tb.f,11,+test=ctrl_record_15m)

test-ctrl_record_borrow:
	$(call sim_run,ctrl_record_borrow,tb_ctrl,dv/unit/ctrl/tb.f,17,+test=ctrl_record_borrow)

test-ctrl_record_first:
	$(call sim_run,ctrl_record_first,tb_ctrl,dv/unit/ctrl/tb.f,29,+test=ctrl_record_first)

test-ctrl_drop_group:
	$(call sim_run,ctrl_drop_group,tb_ctrl,dv/unit/ctrl/tb.f,30,+test=ctrl_drop_group)

test-ctrl_ring_backpressure:
	$(call sim_run,ctrl_ring_backpressure,tb_ctrl,dv/unit/ctrl/tb.f,12,+test=ctrl_ring_backpressure)

test-ctrl_ring_full:
	$(call sim_run,ctrl_ring_full,tb_ctrl,dv/unit/ctrl/tb.f,13,+test=ctrl_ring_full)

test-ctrl_ring_error:
	$(call sim_run,ctrl_ring_error,tb_ctrl,dv/unit/ctrl/tb.f,14,+test=ctrl_ring_error)

test-ctrl_ring_settle:
	$(call sim_run,ctrl_ring_settle,tb_ctrl,dv/unit/ctrl/tb.f,18,+test=ctrl_ring_settle)

test-ctrl_snapshot:
	$(call sim_run,ctrl_snapshot,tb_ctrl,dv/unit/ctrl/tb.f,15,+test=ctrl_snapshot)

test-ctrl_reset_traffic:
	$(call sim_run,ctrl_reset_traffic,tb_ctrl,dv/unit/ctrl/tb.f,16,+test=ctrl_reset_traffic)

test-ctrl_load_frame:
	$(call sim_run,ctrl_load_frame,tb_ctrl,dv/unit/ctrl/tb.f,18,+test=ctrl_load_frame)

test-ctrl_load_frame_tdd:
	$(call sim_run,ctrl_load_frame_tdd,tb_ctrl,dv/unit/ctrl/tb.f,24,+test=ctrl_load_frame_tdd)

test-ctrl_confirm_pair:
	$(call sim_run,ctrl_confirm_pair,tb_ctrl,dv/unit/ctrl/tb.f,19,+test=ctrl_confirm_pair)

test-ctrl_confirm_expiry:
	$(call sim_run,ctrl_confirm_expiry,tb_ctrl,dv/unit/ctrl/tb.f,20,+test=ctrl_confirm_expiry +watchdog=6000000)

test-ctrl_confirm_carriers:
	$(call sim_run,ctrl_confirm_carriers,tb_ctrl,dv/unit/ctrl/tb.f,21,+test=ctrl_confirm_carriers +watchdog=9000000)

test-ctrl_cp_symbols:
	$(call sim_run,ctrl_cp_symbols,tb_ctrl,dv/unit/ctrl/tb.f,22,+test=ctrl_cp_symbols)

test-ctrl_confirm_owed:
	$(call sim_run,ctrl_confirm_owed,tb_ctrl,dv/unit/ctrl/tb.f,23,+test=ctrl_confirm_owed +watchdog=11000000)

test-ctrl_confirm_order:
	$(call sim_run,ctrl_confirm_order,tb_ctrl,dv/unit/ctrl/tb.f,25,+test=ctrl_confirm_order)

test-ctrl_confirm_sectors:
	$(call sim_run,ctrl_confirm_sectors,tb_ctrl,dv/unit/ctrl/tb.f,27,+test=ctrl_confirm_sectors)

test-ctrl_confirm_alias:
	$(call sim_run,ctrl_confirm_alias,tb_ctrl,dv/unit/ctrl/tb.f,28,+test=ctrl_confirm_alias)

test-ctrl_seed_during_walk:
	$(call sim_run,ctrl_seed_during_walk,tb_ctrl,dv/unit/ctrl/tb.f,26,+test=ctrl_seed_during_walk)

test-ctrl_reseed_walk:
	$(call sim_run,ctrl_reseed_walk,tb_ctrl,dv/unit/ctrl/tb.f,31,+test=ctrl_reseed_walk)

test-ctrl_cover_states:
	$(call sim_run,ctrl_cover_states,tb_ctrl,dv/unit/ctrl/tb.f,27,+test=ctrl_cover_states)
