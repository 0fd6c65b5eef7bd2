FORMAL_BUILD := $(BUILD)/formal
FORMAL_JOBS ?= 3
FORMAL_TASKS := icache.invalidated_bmc icache.holder_bmc icache.snoop_prove icache.retire_prove \
                icache.retire8_prove icache.retire_cover ftq.ftq16_prove ftq.ftq8_prove ftq.ftq8_cover \
                tage.hist_fold_prove tage.hist_fold8_prove tage.hist_restore_prove \
                tage.hist_full_restore_prove tage.hist_cover tage.loop_restore_prove \
                tage.loop_restore8_prove tage.loop_cover
FORMAL_RUNS := $(addprefix formal-,$(FORMAL_TASKS))

# Tasks run side by side, FORMAL_JOBS at a time and the longest first, and
# -k runs all of them before the first failure is reported.
.PHONY: formal $(FORMAL_RUNS)
formal:
	@mkdir -p $(FORMAL_BUILD)
	@$(MAKE) --no-print-directory -k -j$(FORMAL_JOBS) $(FORMAL_RUNS)

$(FORMAL_RUNS): formal-%:
	@mkdir -p $(FORMAL_BUILD); file=$(basename $*); task=$(patsubst .%,%,$(suffix $*)); \
	dir=$(abspath $(FORMAL_BUILD))/$$task; rm -rf $$dir; start=$$(date +%s); \
	( cd formal && timeout 600 sby -f $$file.sby -d $$dir $$task ) > $$dir.log 2>&1; rc=$$?; \
	secs=$$(( $$(date +%s) - start )); \
	if [ $$rc -eq 0 ] && grep -q 'DONE (PASS' $$dir.log; then \
	  echo "PASS formal $$task ($$secs s)"; \
	else \
	  echo "FAIL formal $$task: rc $$rc after $$secs s, see $$dir.log"; exit 1; \
	fi
