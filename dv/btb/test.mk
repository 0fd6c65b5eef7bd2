BTB_BUILD := $(BUILD)/btb
# The runs are short, so compile time dominates and the C++ is not optimized.
BTB_TB_CFLAGS := -CFLAGS -O0
BTB_SIZES := 1024 4096
BTB_SEEDS := 1 2
BTB_TB_FILES := rtl/common/sav_pkg.sv rtl/common/sav_ram_1p.sv rtl/common/sav_ram_1r1w.sv \
  rtl/common/sav_ram_1r1w_forward.sv \
  -f rtl/macros.f rtl/bpu/sav_bpu_pkg.sv rtl/btb/sav_btb_far.sv rtl/btb/sav_btb_wq.sv \
  rtl/btb/sav_btb.sv rtl/btb/sav_btb_checker.sv rtl/btb/sav_btb_bind.sv dv/btb/tb_btb.sv

TESTS += test-btb
.PHONY: test-btb
test-btb:
	@mkdir -p $(BTB_BUILD)
	@for size in $(BTB_SIZES); do \
	  $(VERILATOR_SIM) $(BTB_TB_CFLAGS) --top-module tb_btb -GBtbEntries=$$size --Mdir $(BTB_BUILD)/obj_$$size \
	    -o tb_btb $(BTB_TB_FILES) > $(BTB_BUILD)/build_$$size.log 2>&1 || \
	    { tail -40 $(BTB_BUILD)/build_$$size.log; echo "FAIL test-btb size $$size: build"; exit 1; }; \
	  for seed in $(BTB_SEEDS); do \
	    log=$(BTB_BUILD)/run_$${size}_$$seed.log; \
	    timeout 120 $(BTB_BUILD)/obj_$$size/tb_btb +verilator+rand+reset+2 +verilator+seed+$$seed \
	      > $$log 2>&1; status=$$?; \
	    grep -E "^(PASS|FAIL)|ERROR|Assertion" $$log | head -10; \
	    if [ $$status -ne 0 ] || ! grep -q "^PASS" $$log; then \
	      echo "FAIL test-btb size $$size seed $$seed: see $$log"; exit 1; fi; \
	  done; \
	done
