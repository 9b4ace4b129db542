UNIT_TESTS += refresh_loop

test-refresh_loop:
	@$(call RECORD,refresh_loop,$(call SIM_RUN,dv/unit/refresh_loop/files.f,tb_ane_refresh_loop,1, \
	  $(call SIM_RANDOM_STATE,1,ane_refresh_loop)))
