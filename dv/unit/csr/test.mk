UNIT_TESTS += csr
test-csr:
	@$(call RECORD,csr,$(call SIM_RUN,dv/unit/csr/files.f,tb_ane_csr,1,))
