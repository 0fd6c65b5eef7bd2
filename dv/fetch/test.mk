FETCH_BUILD := $(BUILD)/fetch
FETCH_SOURCES := rtl/common/sav_pkg.sv rtl/fetch/sav_fetch_aligner.sv rtl/fetch/sav_fetch.sv \
  rtl/fetch/sav_fetch_checker.sv rtl/fetch/sav_fetch_bind.sv dv/fetch/tb_fetch.sv
FETCH_SEEDS := 1 2 3 4

TESTS += test-fetch
.PHONY: test-fetch
test-fetch:
	@mkdir -p $(FETCH_BUILD)
	@$(VERILATOR_SIM) --top-module tb_fetch --Mdir $(FETCH_BUILD)/obj -o tb_fetch \
	  $(FETCH_SOURCES) \
	  > $(FETCH_BUILD)/build.log 2>&1 || \
	  { tail -40 $(FETCH_BUILD)/build.log; echo "FAIL test-fetch: build"; exit 1; }
	@for seed in $(FETCH_SEEDS); do \
	  log=$(FETCH_BUILD)/run_$$seed.log; \
	  timeout 120 $(FETCH_BUILD)/obj/tb_fetch +verilator+rand+reset+2 +verilator+seed+$$seed \
	    > $$log 2>&1; status=$$?; \
	  grep -E "^(PASS|FAIL)|ERROR|Assertion|bytes per cycle" $$log | head -10; \
	  if [ $$status -ne 0 ] || ! grep -q "^PASS" $$log; then \
	    echo "FAIL test-fetch seed $$seed: see $$log"; exit 1; fi; \
	done
