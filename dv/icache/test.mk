ICACHE_BUILD := $(BUILD)/icache
ICACHE_RTL_F := $(firstword $(wildcard rtl/icache/icache_sim.f) rtl/icache/icache.f)
# the bound checkers, unless a simulation list already names them
ICACHE_CHECKERS := $(if $(wildcard rtl/icache/icache_sim.f),,$(wildcard \
  rtl/icache/sav_icache_checker.sv rtl/icache/sav_icache_bind.sv))
ICACHE_TB_FILES := rtl/common/sav_pkg.sv rtl/common/sav_ram_1p.sv rtl/common/sav_ram_1r1w.sv \
  rtl/common/sav_ram_2r1w.sv \
  $(shell cat $(MACRO_F)) -f $(ICACHE_RTL_F) $(ICACHE_CHECKERS) -f dv/common/common.f \
  dv/icache/sav_icache_tb.sv

# $(1): configuration name, $(2): parameters
define ICACHE_BUILD_ONE
$(VERILATOR_SIM) --top-module sav_icache_tb $(2) -Mdir $(ICACHE_BUILD)/$(1) \
  -o sav_icache_tb $(ICACHE_TB_FILES) > $(ICACHE_BUILD)/build_$(1).log 2>&1
endef

# configuration, test, seed, cycles
ICACHE_RUNS := default:directed:1:0 default:random:1:100000 default:random:2:100000 \
  default:random:3:100000 default:beat0:4:50000 default:fixed48:5:50000 \
  default:errors:6:50000 default:reset:7:50000 default:stress:8:50000 \
  small:directed:1:0 small:beat0:9:50000 small:random:10:50000 small:stress:11:50000

TESTS += test-icache
.PHONY: test-icache test-icache-build
test-icache-build:
	@mkdir -p $(ICACHE_BUILD)
	@status=0; \
	( $(call ICACHE_BUILD_ONE,default,-GMshrCount=24 -GPbLines=16) ) & default_pid=$$!; \
	( $(call ICACHE_BUILD_ONE,small,-GMshrCount=4 -GPbLines=4 -GFtqDepth=8) ) & small_pid=$$!; \
	wait $$default_pid || { tail -30 $(ICACHE_BUILD)/build_default.log; status=1; }; \
	wait $$small_pid || { tail -30 $(ICACHE_BUILD)/build_small.log; status=1; }; \
	if [ $$status -ne 0 ]; then echo "FAIL test-icache: build"; fi; exit $$status

test-icache: test-icache-build
	@status=0; for run in $(ICACHE_RUNS); do \
	  config=$${run%%:*}; rest=$${run#*:}; name=$${rest%%:*}; rest=$${rest#*:}; \
	  seed=$${rest%%:*}; cycles=$${rest#*:}; log=$(ICACHE_BUILD)/$$config-$$name-$$seed.log; \
	  timeout 300 $(ICACHE_BUILD)/$$config/sav_icache_tb +verilator+rand+reset+2 \
	    +verilator+seed+$$seed +test=$$name +cycles=$$cycles > $$log 2>&1; \
	  if grep -q "^PASS" $$log; then echo "PASS test-icache $$config $$name seed $$seed"; \
	  else grep -E "ERROR|Assertion|%Error" $$log | head -5; \
	    echo "FAIL test-icache $$config $$name seed $$seed: see $$log"; status=1; fi; \
	done; exit $$status

# Review gap cases: retry queue scope, a probe in the redirect cycle, MSHR turnaround, a
# probe of an errored MSHR and both retry entries filled. The probe of a poisoned MSHR has
# its own target.
# $(1): target, $(2): test name, $(3): seed
define ICACHE_RUN_CASES
	@status=0; for config in default small; do \
	  log=$(ICACHE_BUILD)/$$config-$(2)-$(3).log; \
	  timeout 300 $(ICACHE_BUILD)/$$config/sav_icache_tb +verilator+rand+reset+2 \
	    +verilator+seed+$(3) +test=$(2) > $$log 2>&1; \
	  if grep -q "^PASS" $$log; then echo "PASS $(1) $$config"; \
	  else grep -E "ERROR|Assertion|%Error" $$log | head -5; \
	    echo "FAIL $(1) $$config: see $$log"; status=1; fi; \
	done; exit $$status
endef

TESTS += test-icache-gaps test-icache-poisoned-probe
.PHONY: test-icache-gaps test-icache-poisoned-probe
test-icache-gaps: test-icache-build
	$(call ICACHE_RUN_CASES,test-icache-gaps,gaps,12)

test-icache-poisoned-probe: test-icache-build
	$(call ICACHE_RUN_CASES,test-icache-poisoned-probe,poisoned,13)

# Review fault cases: prefetch MSHRs of the old path after a redirect, with the count of lines
# installed for lack of PB room, and exit-path probes while a loop reads the tags every cycle.
TESTS += test-icache-review
.PHONY: test-icache-review
test-icache-review: test-icache-build
	$(call ICACHE_RUN_CASES,test-icache-review,review,14)

# Prefetched lines of a block that fetch has left, with no redirect or fetch read: lines that
# arrive after fetch left, lines in the PB when it leaves, a renewing probe and stale probes.
TESTS += test-icache-left-block
.PHONY: test-icache-left-block
test-icache-left-block: test-icache-build
	$(call ICACHE_RUN_CASES,test-icache-left-block,left,15)
