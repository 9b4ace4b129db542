UNIT_TESTS += hstore
test-hstore:
	@$(call RECORD,hstore,$(call SIM_RUN,dv/unit/hstore/files.f,tb_ane_hstore,1,))
