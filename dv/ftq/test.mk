FTQ_BUILD := $(BUILD)/ftq
FTQ_SOURCES := rtl/common/sav_pkg.sv rtl/ftq/sav_ftq.sv rtl/ftq/sav_ftq_checker.sv \
  rtl/ftq/sav_ftq_bind.sv dv/ftq/tb_ftq.sv
FTQ_DEPTHS := 8 16 32
FTQ_SEEDS := 1 2

TESTS += test-ftq
.PHONY: test-ftq
test-ftq:
	@mkdir -p $(FTQ_BUILD)
	@for depth in $(FTQ_DEPTHS); do \
	  $(VERILATOR_SIM) --top-module tb_ftq -GFtqDepth=$$depth --Mdir $(FTQ_BUILD)/obj_$$depth \
	    -o tb_ftq $(FTQ_SOURCES) \
	    > $(FTQ_BUILD)/build_$$depth.log 2>&1 || \
	    { tail -40 $(FTQ_BUILD)/build_$$depth.log; echo "FAIL test-ftq depth $$depth: build"; exit 1; }; \
	  for seed in $(FTQ_SEEDS); do \
	    log=$(FTQ_BUILD)/run_$${depth}_$$seed.log; \
	    timeout 120 $(FTQ_BUILD)/obj_$$depth/tb_ftq +verilator+rand+reset+2 +verilator+seed+$$seed \
	      > $$log 2>&1; status=$$?; \
	    grep -E "^(PASS|FAIL)|ERROR|Assertion" $$log | head -10; \
	    if [ $$status -ne 0 ] || ! grep -q "^PASS" $$log; then \
	      echo "FAIL test-ftq depth $$depth seed $$seed: see $$log"; exit 1; fi; \
	  done; \
	done
