UNIT_TESTS += common_fifo
test-common_fifo:
	@$(call RECORD,common_fifo,$(call SIM_RUN,dv/unit/common_fifo/files.f,tb_ane_fifo,1,$(call SIM_RANDOM_STATE,1,ane_fifo)))
