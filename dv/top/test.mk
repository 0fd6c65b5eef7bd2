VTOP := $(BUILD)/vtop
RISCV_PREFIX ?= riscv64-unknown-elf-
RISCV_CFLAGS := -march=rv64gc -mabi=lp64d -nostdlib -nostartfiles -Idv/tests/cases \
  -T dv/tests/cases/sav_test.ld

VTOP_FLISTS := -f rtl/sav.f -f rtl/macros.f -f rtl/sim.f -f dv/common/common.f
VTOP_SIZES_default := -GBtbEntries=4096 -GFtqDepth=32 -GMshrCount=24 -GPbLines=16
VTOP_SIZES_small := -GBtbEntries=1024 -GFtqDepth=8 -GMshrCount=4 -GPbLines=4
VTOP_SIZES_default-tage = $(VTOP_SIZES_default) $(VTOP_TAGE_PARAMS)
VTOP_SIZES_small-tage = $(VTOP_SIZES_small) $(VTOP_TAGE_PARAMS) -GTageTaggedEntries=256

# PROGRAMS AND REFERENCE FILES
$(VTOP)/prog/%.elf: dv/tests/cases/%.S dv/tests/cases/sav_test.h dv/tests/cases/sav_test.ld
	@mkdir -p $(@D)
	$(RISCV_PREFIX)gcc $(RISCV_CFLAGS) $< -o $@

# Spike stops once the program writes tohost; the script fails if it never did.
$(VTOP)/prog/%.stream: $(VTOP)/prog/%.elf $(SPIKE) dv/scripts/commit_to_stream.py
	timeout 300 $(SPIKE) --isa=rv64gc -l --log-commits $< 2> $(@D)/$*.log || true
	python3 dv/scripts/commit_to_stream.py $(@D)/$*.log $@ \
	  --tohost $$($(RISCV_PREFIX)nm $< | awk '$$3 == "tohost" {print $$1}')

$(VTOP)/prog/%.branches: $(VTOP)/prog/%.elf dv/scripts/objdump_branches.py
	$(RISCV_PREFIX)objdump -d -M no-aliases $< > $(@D)/$*.dis
	python3 dv/scripts/objdump_branches.py $(@D)/$*.dis $@

$(VTOP)/prog/%.hex: $(VTOP)/prog/%.elf dv/scripts/elf_to_hex.py
	python3 dv/scripts/elf_to_hex.py $< $@

$(VTOP)/prog/%.sym: $(VTOP)/prog/%.elf
	$(RISCV_PREFIX)nm $< > $@

.PRECIOUS: $(VTOP)/prog/%.elf $(VTOP)/prog/%.stream $(VTOP)/prog/%.branches \
  $(VTOP)/prog/%.hex $(VTOP)/prog/%.sym

# SIMULATORS
# The FTQ push monitor feeds the back end's count of committed BTB misses, and the flush
# monitor counts flushes of the FTQ tail at the ports of sav_tage.
VTOP_MONITORS := dv/top/sav_tb_ftq_monitor.sv dv/top/sav_tb_ftq_bind.sv
VTOP_TAGE_MONITORS := dv/top/sav_tb_tage_flush.sv dv/top/sav_tb_tage_flush_bind.sv

$(VTOP)/%/sim: $(VTOP_SOURCES) $(VTOP_MONITORS) dv/top/test.mk
	@mkdir -p $(@D)
	$(VERILATOR_SIM) --top-module sav_tb_top $(VTOP_SIZES_$*) $(VTOP_FLISTS) \
	  +define+SAV_TB_FTQ_MONITOR $(VTOP_MONITORS) \
	  dv/top/sav_tb_top_pkg.sv dv/top/sav_tb_backend.sv dv/top/sav_tb_top.sv \
	  $(if $(call TAGE_TWIN,$*),$(VTOP_TAGE_BUILD) $(VTOP_TAGE_MONITORS)) \
	  --Mdir $(@D)/obj -o ../sim > $(@D)/build.log 2>&1 || { cat $(@D)/build.log; exit 1; }

$(VTOP)/default-tage/sim $(VTOP)/small-tage/sim: $(VTOP_TAGE_FILES_READ) $(VTOP_TAGE_MONITORS)

.PRECIOUS: $(VTOP)/%/sim

# Runs one test: $(1) name, $(2) sizes, $(3) program, $(4) plusargs. A target ending in -tage
# runs the TAGE build of those sizes. VTOP_ARGS adds plusargs from the command line, for
# example +trace.
VTOP_ARGS ?=

define vtop_run
	@mkdir -p $(VTOP)/$(1)
	cd $(VTOP)/$(1) && { ../$(2)$(call TAGE_TWIN,$@)/sim $(SIM_ARGS) +test=$(1) \
	  +stream=../prog/$(3).stream +branches=../prog/$(3).branches +image=../prog/$(3).hex \
	  $(4) $(VTOP_ARGS) > run.log 2>&1; \
	  status=$$?; grep -E '^(PASS |FAIL |INFO MPKI |INFO tage|INFO committed|INFO flush|INFO xlate)' run.log || tail -20 run.log; \
	  if [ $$status -ne 0 ] || ! grep -q '^PASS ' run.log || grep -q '^FAIL ' run.log; then \
	    echo "FAIL $(1)"; exit 1; fi; }
endef

VTOP_PROGRAM_FILES = $(addprefix $(VTOP)/prog/$(1),.stream .branches .hex .sym)

# TESTS
VTOP_TESTS := test-top-branchy test-top-branchy-small test-top-straight test-top-straight-small \
  test-top-stress test-top-fence-i test-top-reset test-top-fault test-top-r3 test-top-r4 \
  test-top-r5 test-top-r9 test-top-errors test-top-return-untouched
TESTS += $(VTOP_TESTS) $(addsuffix -tage,$(VTOP_TESTS))
.PHONY: $(VTOP_TESTS) $(addsuffix -tage,$(VTOP_TESTS))

# Random LLC latency with interleaved beats (the model's default), then whole bursts out of
# order at the smallest sizes.
test-top-branchy test-top-branchy-tage: $(VTOP)/default$(TAGE_SUFFIX)/sim \
  $(call VTOP_PROGRAM_FILES,branchy)
	$(call vtop_run,$@,default,branchy,)

test-top-branchy-small test-top-branchy-small-tage: $(VTOP)/small$(TAGE_SUFFIX)/sim \
  $(call VTOP_PROGRAM_FILES,branchy)
	$(call vtop_run,$@,small,branchy,+llc_order=1)

# Beat 0 of every burst in flight before any beat 1, with 16 and with 4 prefetch-buffer lines.
test-top-straight test-top-straight-tage: $(VTOP)/default$(TAGE_SUFFIX)/sim \
  $(call VTOP_PROGRAM_FILES,straight)
	$(call vtop_run,$@,default,straight,+llc_order=3)

test-top-straight-small test-top-straight-small-tage: $(VTOP)/small$(TAGE_SUFFIX)/sim \
  $(call VTOP_PROGRAM_FILES,straight)
	$(call vtop_run,$@,small,straight,+llc_order=3)

# Decode backpressure, interleaved beats at random latency, random snoops and rewrites
# of code lines with their own bytes.
test-top-stress test-top-stress-tage: $(VTOP)/small$(TAGE_SUFFIX)/sim \
  $(call VTOP_PROGRAM_FILES,branchy)
	$(call vtop_run,$@,small,branchy,+ready_permille=600 +llc_order=2 +llc_max=60 \
	  +snoop_permille=40 +rewrite_interval=97)

# Self-modifying code: stores go to the LLC model through snooping writes before fence.i.
test-top-fence-i test-top-fence-i-tage: $(VTOP)/default$(TAGE_SUFFIX)/sim \
  $(call VTOP_PROGRAM_FILES,fence_i)
	$(call vtop_run,$@,default,fence_i,+ready_permille=800 +snoop_permille=20)

# Two resets in mid-traffic, each followed by a snoop and an APB read waiting from the
# release and by the boot redirect in the first cycle of init-done.
test-top-reset test-top-reset-tage: $(VTOP)/default$(TAGE_SUFFIX)/sim \
  $(call VTOP_PROGRAM_FILES,branchy)
	$(call vtop_run,$@,default,branchy,+reset_count=2 +reset_after=1500 +reset_length=7)

# The MMU faults the page after the first page-straddling instruction.
test-top-fault test-top-fault-tage: $(VTOP)/small$(TAGE_SUFFIX)/sim \
  $(call VTOP_PROGRAM_FILES,straight)
	$(call vtop_run,$@,small,straight,+fault_va=80002000 +require_upper_half=1)

# Both chunks of cold lines requested back to back, at 48 cycles of LLC latency: prefetch is
# off, and after each fence.i the trained BTB sends fetch ahead of any walk. The LLC model
# fails a second AR for a line in flight.
test-top-r3 test-top-r3-tage: $(VTOP)/default$(TAGE_SUFFIX)/sim $(call VTOP_PROGRAM_FILES,straight)
	$(call vtop_run,$@,default,straight,+llc_fixed=48 +prefetch_off=1 +require_cold_pairs=1)

# Long MMU walks, so that translations are still outstanding at redirects.
test-top-r4 test-top-r4-tage: $(VTOP)/small$(TAGE_SUFFIX)/sim $(call VTOP_PROGRAM_FILES,branchy)
	$(call vtop_run,$@,small,branchy,+mmu_itlb=1 +mmu_walk_min=30 +mmu_walk_max=80 \
	  +mmu_walk_permille=300 +require_redirects_over_walks=20)

# Exceptions on the first instruction of a block (dropped) and on later ones (kept).
test-top-r5 test-top-r5-tage: $(VTOP)/default$(TAGE_SUFFIX)/sim $(call VTOP_PROGRAM_FILES,branchy)
	$(call vtop_run,$@,default,branchy,+exception_interval=41 +require_exceptions=1)

# One taken loop iteration delivered every 2 cycles after warm-up, while commits train.
test-top-r9 test-top-r9-tage: $(VTOP)/default$(TAGE_SUFFIX)/sim \
  $(call VTOP_PROGRAM_FILES,tight_loop)
	$(call vtop_run,$@,default,tight_loop,+loop_limit=2.0 \
	  +loop_pc=$$(awk '$$3 == "loop_branch" {print $$1}' ../prog/tight_loop.sym))

# SLVERR, DECERR and PassDirty responses on random bursts, and SLVERR on one code line until
# fetch has taken its access fault. PassDirty sets the sticky status bit.
test-top-errors test-top-errors-tage: $(VTOP)/small$(TAGE_SUFFIX)/sim \
  $(call VTOP_PROGRAM_FILES,branchy)
	$(call vtop_run,$@,small,branchy,+error_permille=50 +error_stream_index=300 \
	  +require_access_faults=1)

# Pointer returns on demand misses after fetch has requested the last chunk of its block, at
# 100 cycles of LLC latency. Code lines are rewritten by invalidating snoops and random snoops
# invalidate prefetched lines, so fetch misses on lines that prefetch has passed. The next
# block, which fetch has not touched, must then be probed by the prefetch engine. The count
# varies with the build (3 to 10 lines in the last runs, and 1 with the block passed over),
# so 2 are required.
test-top-return-untouched test-top-return-untouched-tage: $(VTOP)/default$(TAGE_SUFFIX)/sim \
  $(call VTOP_PROGRAM_FILES,branchy)
	$(call vtop_run,$@,default,branchy,+llc_fixed=100 +snoop_permille=900 +rewrite_interval=7 \
	  +require_untouched_probes=2 +verilator+seed+4)

# Review row TR4 at FTQ depth 8: the back end sends commit updates in a third of the cycles,
# so the FTQ stays full and the block waiting in B2 takes the slot that a commit frees, with
# the same sav_tage ID, in the cycle after that commit's update. The reference-model monitor
# checks every training write against the record of the committed ID.
test-top-ftq-full-tage: $(VTOP)/small-tage/sim $(call VTOP_PROGRAM_FILES,branchy)
	$(call vtop_run,$@,small,branchy,+commit_permille=300 +require_reaccepts=100)

TESTS += test-top-ftq-full-tage
.PHONY: test-top-ftq-full-tage

# Review row TR10 at FTQ depth 8: after a redirect the back end takes an interrupt at the same
# instruction 1 to 6 cycles later, which drops the block that the redirect left at the FTQ tail
# while the BPU predicts it again. The flush monitor counts, at the ports of sav_tage and of the
# FTQ push, the flushes whose block waited in B2 with a bit pushed for it, and the history
# checker checks every committed block after them.
test-top-flush-b2-tage: $(VTOP)/small-tage/sim $(call VTOP_PROGRAM_FILES,branchy)
	$(call vtop_run,$@,small,branchy,+restart_exception_interval=5 +require_flush_b2=30)

# The same case with a full FTQ: the back end holds its updates until the FTQ is full of
# delivered blocks and the last one ends in a branch correctly predicted taken, then takes an
# interrupt before the next instruction. The block in B2 then has the ID of the oldest live
# block, and the BPU restores the block before the tail instead.
test-top-flush-b2-full-tage: $(VTOP)/small-tage/sim $(call VTOP_PROGRAM_FILES,branchy)
	$(call vtop_run,$@,small,branchy,+full_exception_interval=40 +require_flush_b2=20)

TESTS += test-top-flush-b2-tage test-top-flush-b2-full-tage
.PHONY: test-top-flush-b2-tage test-top-flush-b2-full-tage

# A slow MMU: ready low for 2 to 8 cycles at a time, and each request taken at its first
# cycle of valid and answered at the handshake. With 4 ITLB entries most prefetch
# translations miss, so a prefetch request that turns into a demand request before its
# handshake gets XLATE_MISS. Decode back-pressure, interleaved beats, snoops and demand walks
# on hits come with it. The always-on check of the MMU model fails the run on every request
# changed or withdrawn before acceptance without a redirect in its cycle.
VTOP_XLATE_HOLD_ARGS := +mmu_slow=1 +mmu_itlb=4 +mmu_walk_permille=200 +mmu_max_errors=1000 \
  +ready_permille=800 +llc_order=2 +llc_max=60 +snoop_permille=20

test-top-xlate-hold test-top-xlate-hold-tage: $(VTOP)/default$(TAGE_SUFFIX)/sim \
  $(call VTOP_PROGRAM_FILES,branchy)
	$(call vtop_run,$@,default,branchy,$(VTOP_XLATE_HOLD_ARGS))

test-top-xlate-hold-small test-top-xlate-hold-small-tage: $(VTOP)/small$(TAGE_SUFFIX)/sim \
  $(call VTOP_PROGRAM_FILES,branchy)
	$(call vtop_run,$@,small,branchy,$(VTOP_XLATE_HOLD_ARGS))

VTOP_XLATE_HOLD_TESTS := test-top-xlate-hold test-top-xlate-hold-small
TESTS += $(VTOP_XLATE_HOLD_TESTS) $(addsuffix -tage,$(VTOP_XLATE_HOLD_TESTS))
.PHONY: $(VTOP_XLATE_HOLD_TESTS) $(addsuffix -tage,$(VTOP_XLATE_HOLD_TESTS))
