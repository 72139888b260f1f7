SCHED_CASES := edf_deadlines drop_deadline dr3_aligned_16_cells sr3_confirm_fill \
  sr1_invalid_grid_release sr2_late_release invalid_propagation gen_discard \
  reset_mid_traffic loop_cmd serving_extended timing_cmd
ROTATOR_CASES := rotator_phase_exact rotator_sfdr

TESTS += $(addprefix sched_,$(SCHED_CASES) $(ROTATOR_CASES))
LINT_TOPS += hoh_window_sched hoh_window_reader hoh_fft_in_mux hoh_cycle_count

test-sched_edf_deadlines:
	$(call sim_run,sched_edf_deadlines,tb_sched,dv/unit/sched/tb.f,11,+test=sched_edf_deadlines)

test-sched_drop_deadline:
	$(call sim_run,sched_drop_deadline,tb_sched,dv/unit/sched/tb.f,12,+test=sched_drop_deadline)

test-sched_dr3_aligned_16_cells:
	$(call sim_run,sched_dr3_aligned_16_cells,tb_sched,dv/unit/sched/tb.f,13,+test=sched_dr3_aligned_16_cells)

test-sched_sr3_confirm_fill:
	$(call sim_run,sched_sr3_confirm_fill,tb_sched,dv/unit/sched/tb.f,14,+test=sched_sr3_confirm_fill)

test-sched_sr1_invalid_grid_release:
	$(call sim_run,sched_sr1_invalid_grid_release,tb_sched,dv/unit/sched/tb.f,15,+test=sched_sr1_invalid_grid_release)

test-sched_sr2_late_release:
	$(call sim_run,sched_sr2_late_release,tb_sched,dv/unit/sched/tb.f,16,+test=sched_sr2_late_release)

test-sched_invalid_propagation:
	$(call sim_run,sched_invalid_propagation,tb_sched,dv/unit/sched/tb.f,17,+test=sched_invalid_propagation)

test-sched_gen_discard:
	$(call sim_run,sched_gen_discard,tb_sched,dv/unit/sched/tb.f,18,+test=sched_gen_discard)

test-sched_reset_mid_traffic:
	$(call sim_run,sched_reset_mid_traffic,tb_sched,dv/unit/sched/tb.f,19,+test=sched_reset_mid_traffic)

test-sched_loop_cmd:
	$(call sim_run,sched_loop_cmd,tb_sched,dv/unit/sched/tb.f,20,+test=sched_loop_cmd)

test-sched_rotator_phase_exact:
	$(call sim_run,sched_rotator_phase_exact,tb_rotator,dv/unit/sched/tb.f,21,+test=sched_rotator_phase_exact)

test-sched_rotator_sfdr:
	$(call sim_run,sched_rotator_sfdr,tb_rotator,dv/unit/sched/tb.f,22,+test=sched_rotator_sfdr)

test-sched_serving_extended:
	$(call sim_run,sched_serving_extended,tb_sched,dv/unit/sched/tb.f,23,+test=sched_serving_extended)

test-sched_timing_cmd:
	$(call sim_run,sched_timing_cmd,tb_sched,dv/unit/sched/tb.f,24,+test=sched_timing_cmd)

TESTS += sched_timing_frame_wrap

test-sched_timing_frame_wrap:
	$(call sim_run,sched_timing_frame_wrap,tb_sched,dv/unit/sched/tb.f,26,+test=sched_timing_frame_wrap)

TESTS += sched_replica_soft_reset

test-sched_replica_soft_reset:
	$(call sim_run,sched_replica_soft_reset,tb_sched,dv/unit/sched/tb.f,25,+test=sched_replica_soft_reset)

TESTS += sched_catch_up

test-sched_catch_up:
	$(call sim_run,sched_catch_up,tb_sched,dv/unit/sched/tb.f,27,+test=sched_catch_up)

TESTS += sched_catch_up_tdd

test-sched_catch_up_tdd:
	$(call sim_run,sched_catch_up_tdd,tb_sched,dv/unit/sched/tb.f,27,+test=sched_catch_up_tdd)

TESTS += sched_loop_cmd_early

test-sched_loop_cmd_early:
	$(call sim_run,sched_loop_cmd_early,tb_sched,dv/unit/sched/tb.f,28,+test=sched_loop_cmd_early)

TESTS += sched_lost_windows

test-sched_lost_windows:
	$(call sim_run,sched_lost_windows,tb_sched,dv/unit/sched/tb.f,29,+test=sched_lost_windows)

TESTS += sched_loop_cmd_late

test-sched_loop_cmd_late:
	$(call sim_run,sched_loop_cmd_late,tb_sched,dv/unit/sched/tb.f,30,+test=sched_loop_cmd_late)

TESTS += sched_loop_cmd_behind

test-sched_loop_cmd_behind:
	$(call sim_run,sched_loop_cmd_behind,tb_sched,dv/unit/sched/tb.f,31,+test=sched_loop_cmd_behind)

# a command in time a few samples before the index wrap, the preload 30,000 samples before it, and
# one that leaves the symbol-0 window of its slot across the wrap
TESTS += sched_loop_cmd_wrap_near sched_loop_cmd_wrap_across sched_loop_cmd_wrap_window

test-sched_loop_cmd_wrap_near:
	$(call sim_run,sched_loop_cmd_wrap_near,tb_sched,dv/unit/sched/tb.f,31,+test=sched_loop_cmd_wrap_near +index_preload=281474976680656)

test-sched_loop_cmd_wrap_across:
	$(call sim_run,sched_loop_cmd_wrap_across,tb_sched,dv/unit/sched/tb.f,32,+test=sched_loop_cmd_wrap_across +index_preload=281474976680656)

test-sched_loop_cmd_wrap_window:
	$(call sim_run,sched_loop_cmd_wrap_window,tb_sched,dv/unit/sched/tb.f,33,+test=sched_loop_cmd_wrap_window +index_preload=281474976680656)
