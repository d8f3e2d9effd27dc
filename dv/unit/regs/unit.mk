# -----------------------------------------------------------------------------
# unit.mk
# Register header against the shared package
# -----------------------------------------------------------------------------

TESTS += unit_regs

test-unit_regs:
	@mkdir -p $(BUILD_DIR)/unit/regs
	@log=$(BUILD_DIR)/unit/regs/run.log; built=0; status=0; \
	python3 dv/unit/regs/check_regs.py > $$log 2>&1 || status=$$?; \
	$(call RECORD_RESULT,unit_regs,$$log)
