TOP_TESTS += top_bpsk_80 top_mixed_80 top_mixed_160 top_mixed_320 top_backpressure top_reset \
	top_bad_crc top_registers

TOP_SIM_F := dv/top/files.f

# $(call TOP_CASE,test,case,seed,plusargs): model stimulus, then the testbench
TOP_CASE = $(call RECORD,$(1),$(PYTHON) -m dv.model.stimulus --case $(2) --out $(BUILD)/$(1) && \
	$(call SIM_RUN,$(TOP_SIM_F),tb_ane_ofdmrx,$(3),+CASE_DIR=$(BUILD)/$(1) +RUN_DIR=$(BUILD)/$(1) $(4)))

test-top_bpsk_80:
	@$(call TOP_CASE,top_bpsk_80,one_stream.bpsk_80,1,)

test-top_mixed_80:
	@$(call TOP_CASE,top_mixed_80,one_stream.mixed_80,1,)

test-top_mixed_160:
	@$(call TOP_CASE,top_mixed_160,one_stream.mixed_160,1,)

test-top_mixed_320:
	@$(call TOP_CASE,top_mixed_320,one_stream.mixed_320,1,)

# Slow decoder: LLR ready 60 % with 3000-cycle stalls, header port ready 40 %
# and answers after 1000 cycles, report reader ready 20 %
test-top_backpressure:
	@$(call TOP_CASE,top_backpressure,one_stream.qam64_cp16_80,2,+LLR_READY_PCT=60 \
	+LLR_STALL_PER_MILLE=2 +LLR_STALL_CYCLES=3000 +HDR_READY_PCT=40 +HDR_LATENCY=1000 \
	+RPT_READY_PCT=20)

# Reset during the DATA symbols of the first PPDU, then the whole case again
test-top_reset:
	@$(call TOP_CASE,top_reset,one_stream.bpsk_80,3,+RESET_AT=6000)

test-top_bad_crc:
	@$(call TOP_CASE,top_bad_crc,corner.bad_crc,4,)

test-top_registers:
	@$(call RECORD,top_registers,$(call SIM_RUN,$(TOP_SIM_F),tb_ane_ofdmrx,5,+TEST=registers \
	+RUN_DIR=$(BUILD)/top_registers))
