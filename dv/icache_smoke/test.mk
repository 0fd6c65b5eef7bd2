ICACHE_SMOKE_BUILD := $(BUILD)/icache/smoke
ICACHE_SMOKE_CONFIGS := 4:4 24:16
ICACHE_SMOKE_SEEDS := 1 2 3
ICACHE_SMOKE_SOURCES := rtl/common/sav_pkg.sv rtl/common/sav_rst_sync.sv rtl/common/sav_ram_1p.sv \
  rtl/common/sav_ram_1r1w.sv rtl/common/sav_ram_2r1w.sv -f rtl/macros.f -f rtl/icache/icache.f \
  rtl/icache/sav_icache_checker.sv rtl/icache/sav_icache_bind.sv \
  dv/icache_smoke/tb_icache_smoke.sv

TESTS += test-icache-smoke
.PHONY: test-icache-smoke
test-icache-smoke:
	@for config in $(ICACHE_SMOKE_CONFIGS); do \
	  mshrs=$${config%%:*}; lines=$${config#*:}; \
	  dir=$(ICACHE_SMOKE_BUILD)/mshr$$mshrs-pb$$lines; mkdir -p $$dir; \
	  $(VERILATOR_SIM) --top-module tb_icache_smoke -GMshrCount=$$mshrs -GPbLines=$$lines \
	    -Mdir $$dir/obj -o tb_icache_smoke $(ICACHE_SMOKE_SOURCES) > $$dir/build.log 2>&1 || \
	    { tail -40 $$dir/build.log; echo "FAIL test-icache-smoke: build"; exit 1; }; \
	  for seed in $(ICACHE_SMOKE_SEEDS); do \
	    timeout 120 $$dir/obj/tb_icache_smoke +verilator+rand+reset+2 +verilator+seed+$$seed \
	      > $$dir/seed$$seed.log 2>&1; \
	    echo "MshrCount $$mshrs PbLines $$lines seed $$seed: $$(grep -E '^(PASS|FAIL)' $$dir/seed$$seed.log)"; \
	    grep -q '^PASS' $$dir/seed$$seed.log || \
	      { grep -m 20 -E 'ERROR|Assertion|Error|FAIL|fatal' $$dir/seed$$seed.log; \
	        echo "FAIL test-icache-smoke"; exit 1; }; \
	  done; \
	done
