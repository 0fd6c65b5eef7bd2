BPU_BUILD := $(BUILD)/bpu
# The runs are short, so compile time dominates and the C++ is not optimized.
BPU_TB_CFLAGS := -CFLAGS -O0
BPU_SEEDS := 1 2
BPU_TB_FILES := rtl/common/sav_pkg.sv rtl/common/sav_ram_1p.sv rtl/common/sav_ram_1r1w.sv \
  rtl/common/sav_ram_1r1w_forward.sv \
  -f rtl/macros.f rtl/predec/sav_predec_scan.sv rtl/predec/sav_predec_decode.sv rtl/predec/sav_predec.sv \
  -f rtl/bpu/bpu.f -f rtl/bpu/bpu_sim.f rtl/predec/sav_predec_checker.sv rtl/predec/sav_predec_bind.sv dv/bpu/tb_bpu.sv

# BTB entries and FTQ depth of each build
BPU_CONFIGS := 1024:8 4096:32

TESTS += test-bpu
.PHONY: test-bpu
test-bpu:
	@mkdir -p $(BPU_BUILD)
	@for config in $(BPU_CONFIGS); do \
	  size=$${config%%:*}; depth=$${config##*:}; \
	  $(VERILATOR_SIM) $(BPU_TB_CFLAGS) --top-module tb_bpu -GBtbEntries=$$size -GFtqDepth=$$depth \
	    --Mdir $(BPU_BUILD)/obj_$$size -o tb_bpu $(BPU_TB_FILES) \
	    > $(BPU_BUILD)/build_$$size.log 2>&1 || \
	    { tail -40 $(BPU_BUILD)/build_$$size.log; echo "FAIL test-bpu size $$size: build"; exit 1; }; \
	  for seed in $(BPU_SEEDS); do \
	    log=$(BPU_BUILD)/run_$${size}_$$seed.log; \
	    timeout 120 $(BPU_BUILD)/obj_$$size/tb_bpu +verilator+rand+reset+2 +verilator+seed+$$seed \
	      > $$log 2>&1; status=$$?; \
	    grep -E "^(PASS|FAIL)|ERROR|Assertion|cycles per block" $$log | head -10; \
	    if [ $$status -ne 0 ] || ! grep -q "^PASS" $$log; then \
	      echo "FAIL test-bpu size $$size seed $$seed: see $$log"; exit 1; fi; \
	  done; \
	done

# TAGE build: BTB entries, FTQ depth and tagged-table entries of the small-tage and
# default-tage sizes, with the history checker bound to sav_tage
BPU_TAGE_CONFIGS := 1024:8:256 4096:32:1024
BPU_TAGE_TB_FILES := $(BPU_TB_FILES) dv/top/sav_tb_tage_history.sv dv/top/sav_tb_tage_history_bind.sv

TESTS += test-bpu-tage
.PHONY: test-bpu-tage
test-bpu-tage:
	@mkdir -p $(BPU_BUILD)
	@for config in $(BPU_TAGE_CONFIGS); do \
	  size=$${config%%:*}; rest=$${config#*:}; depth=$${rest%%:*}; tagged=$${rest##*:}; \
	  $(VERILATOR_SIM) $(BPU_TB_CFLAGS) --top-module tb_bpu -GBtbEntries=$$size -GFtqDepth=$$depth \
	    -GUseTage=1 -GTageTaggedEntries=$$tagged \
	    --Mdir $(BPU_BUILD)/tage_obj_$$size -o tb_bpu $(BPU_TAGE_TB_FILES) \
	    > $(BPU_BUILD)/tage_build_$$size.log 2>&1 || \
	    { tail -40 $(BPU_BUILD)/tage_build_$$size.log; echo "FAIL test-bpu-tage size $$size: build"; exit 1; }; \
	  for seed in $(BPU_SEEDS); do \
	    log=$(BPU_BUILD)/tage_run_$${size}_$$seed.log; \
	    timeout 300 $(BPU_BUILD)/tage_obj_$$size/tb_bpu +verilator+rand+reset+2 +verilator+seed+$$seed \
	      > $$log 2>&1; status=$$?; \
	    grep -E "^(PASS|FAIL|INFO)|ERROR|Assertion|cycles per block|direction checks" $$log | head -12; \
	    if [ $$status -ne 0 ] || ! grep -q "^PASS" $$log; then \
	      echo "FAIL test-bpu-tage size $$size seed $$seed: see $$log"; exit 1; fi; \
	  done; \
	done

# probe walk against an instruction image
BPU_WALK_TB_FILES := $(filter-out dv/bpu/tb_bpu.sv,$(BPU_TB_FILES)) dv/bpu/tb_bpu_walk.sv

TESTS += test-bpu-walk
.PHONY: test-bpu-walk
test-bpu-walk:
	@mkdir -p $(BPU_BUILD)
	@for config in $(BPU_CONFIGS); do \
	  size=$${config%%:*}; \
	  $(VERILATOR_SIM) $(BPU_TB_CFLAGS) --top-module tb_bpu_walk -GBtbEntries=$$size \
	    --Mdir $(BPU_BUILD)/walk_obj_$$size -o tb_bpu_walk $(BPU_WALK_TB_FILES) \
	    > $(BPU_BUILD)/walk_build_$$size.log 2>&1 || \
	    { tail -40 $(BPU_BUILD)/walk_build_$$size.log; echo "FAIL test-bpu-walk size $$size: build"; exit 1; }; \
	  for seed in $(BPU_SEEDS); do \
	    log=$(BPU_BUILD)/walk_run_$${size}_$$seed.log; \
	    timeout 120 $(BPU_BUILD)/walk_obj_$$size/tb_bpu_walk +verilator+rand+reset+2 +verilator+seed+$$seed \
	      > $$log 2>&1; status=$$?; \
	    grep -E "^(PASS|FAIL)|ERROR|Assertion|^walks" $$log | head -24; \
	    if [ $$status -ne 0 ] || ! grep -q "^PASS" $$log; then \
	      echo "FAIL test-bpu-walk size $$size seed $$seed: see $$log"; exit 1; fi; \
	  done; \
	done
