FORMAL_BUILD := $(BUILD)/formal
FORMAL_TASKS := snoop_prove holder_bmc invalidated_bmc retire_bmc retire_tight_bmc

.PHONY: formal
formal:
	@mkdir -p $(FORMAL_BUILD); status=0; \
	for task in $(FORMAL_TASKS); do \
	  dir=$(abspath $(FORMAL_BUILD))/$$task; rm -rf $$dir; start=$$(date +%s); \
	  ( cd formal && timeout 600 sby -f icache.sby -d $$dir $$task ) > $$dir.log 2>&1; rc=$$?; \
	  secs=$$(( $$(date +%s) - start )); \
	  if [ $$rc -eq 0 ] && grep -q 'DONE (PASS' $$dir.log; then \
	    echo "PASS formal $$task ($$secs s)"; \
	  else \
	    echo "FAIL formal $$task: rc $$rc after $$secs s, see $$dir.log"; status=1; \
	  fi; \
	done; exit $$status
