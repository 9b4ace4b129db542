UNIT_TESTS += common_ram
test-common_ram:
	@$(call RECORD,common_ram,$(call SIM_RUN,dv/unit/common_ram/files.f,tb_ane_ram,1,))
