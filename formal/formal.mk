FORMAL_BUILD := $(BUILD)/formal
FORMAL_TASKS := icache:snoop_prove icache:holder_bmc icache:invalidated_bmc icache:retire_bmc \
                icache:retire_tight_bmc ftq:ftq8_prove ftq:ftq16_prove ftq:ftq8_cover

.PHONY: formal
formal:
	@mkdir -p $(FORMAL_BUILD); status=0; \
	for entry in $(FORMAL_TASKS); do \
	  file=$${entry%%:*}; task=$${entry#*:}; \
	  dir=$(abspath $(FORMAL_BUILD))/$$task; rm -rf $$dir; start=$$(date +%s); \
	  ( cd formal && timeout 600 sby -f $$file.sby -d $$dir $$task ) > $$dir.log 2>&1; rc=$$?; \
	  secs=$$(( $$(date +%s) - start )); \
	  if [ $$rc -eq 0 ] && grep -q 'DONE (PASS' $$dir.log; then \
	    echo "PASS formal $$task ($$secs s)"; \
	  else \
	    echo "FAIL formal $$task: rc $$rc after $$secs s, see $$dir.log"; status=1; \
	  fi; \
	done; exit $$status
