# This file is included before dv/top/test.mk, so names used in prerequisites are spelled
# out here rather than taken from it.
VCORNER := $(BUILD)/corner
VCORNER_PROG := $(BUILD)/vtop/prog
VCORNER_STRAIGHT := $(VCORNER_PROG)/straight
VCORNER_TB := $(filter %.sv,$(shell cat rtl/sav.f rtl/macros.f rtl/sim.f dv/common/common.f)) \
  $(wildcard dv/common/*.sv) dv/top/sav_tb_top_pkg.sv dv/top/sav_tb_backend.sv \
  dv/top/sav_tb_top.sv
VCORNER_FILES := dv/corners/sav_corner_pkg.sv dv/corners/sav_corner_btb_monitor.sv \
  dv/corners/sav_corner_bind.sv dv/corners/sav_corner_top.sv

$(VCORNER)/%/sim: $(VCORNER_TB) $(VCORNER_FILES) dv/corners/test.mk
	@mkdir -p $(@D)
	$(VERILATOR_SIM) --top-module sav_corner_top $(VTOP_SIZES_$*) $(VTOP_FLISTS) \
	  dv/top/sav_tb_top_pkg.sv dv/top/sav_tb_backend.sv dv/top/sav_tb_top.sv $(VCORNER_FILES) \
	  --Mdir $(@D)/obj -o ../sim > $(@D)/build.log 2>&1 || { cat $(@D)/build.log; exit 1; }

.PRECIOUS: $(VCORNER)/%/sim

# Runs one case: $(1) run folder, $(2) simulator, $(3) program path without suffix,
# $(4) plusargs, $(5) seed. It passes when the testbench verdict is PASS, which includes the
# reach checks of the case.
define vcorner_run
	@mkdir -p $(VCORNER)/$(1)
	cd $(VCORNER)/$(1) && { timeout 120 ../$(2)/sim +verilator+rand+reset+2 \
	  +verilator+seed+$(5) +test=$(1) +stream=$(CURDIR)/$(3).stream \
	  +branches=$(CURDIR)/$(3).branches +image=$(CURDIR)/$(3).hex \
	  $(4) > run.log 2>&1; status=$$?; grep -E '^(PASS|FAIL|CORNER) ' run.log || tail -20 run.log; \
	  if [ $$status -ne 0 ] || ! grep -q '^PASS ' run.log; then echo "FAIL $(1)"; exit 1; fi; }
endef

VCORNER_PROGRAMS = $(addprefix $(VCORNER_PROG)/$(1),.stream .branches .hex)

# TESTS
CORNER_TESTS := test-corner-snoop-triple test-corner-fence-prefetch test-corner-merge-beats \
  test-corner-redirect-full test-corner-walk-straddle test-corner-throttle
TESTS += $(CORNER_TESTS)
.PHONY: $(CORNER_TESTS)

# Code lines rewritten with their own bytes by invalidating snoops, aimed in turn at a line
# with an AR outstanding and no beat back, a prefetched line that no packet has used yet and
# the line of the packet offered to decode.
test-corner-snoop-triple: $(VCORNER)/default/sim $(call VCORNER_PROGRAMS,straight)
	$(call vcorner_run,$@,default,$(VCORNER_STRAIGHT),+corner=snoop_triple +llc_fixed=40,3)

# Self-modifying code at 60 cycles of LLC latency, so prefetches are in flight at each
# fence.i.
test-corner-fence-prefetch: $(VCORNER)/default/sim $(call VCORNER_PROGRAMS,fence_i)
	$(call vcorner_run,$@,default,$(VCORNER_PROG)/fence_i,+corner=fence_prefetch +llc_fixed=60,5)

# Beat 0 returns 40 cycles before beat 1, and decode takes half of the packets, so fetch
# reaches some prefetch MSHRs half filled rather than before their first beat.
test-corner-merge-beats: $(VCORNER)/default/sim $(call VCORNER_PROGRAMS,straight)
	$(call vcorner_run,$@,default,$(VCORNER_STRAIGHT),+corner=merge_beats +llc_fixed=48 +beat_gap=40 \
	  +ready_permille=500,7)

# The 400-function branch web from reset on the smallest sizes, in the 128-page copy of the
# testbench: walks install entries while decode takes 15 percent of the packets, so the FTQ
# fills, and the back end redirects one cycle after a wrong instruction and at injected
# exceptions. Each seed reports its count, and the sum over the seeds must reach one.
VCORNER_WIDE_TB := $(BUILD)/vtarget/sav_tgt_tb.sv
VCORNER_BRANCHES := $(BUILD)/vtarget/prog/branches

$(VCORNER)/wide/sim: $(VCORNER_TB) $(VCORNER_WIDE_TB) $(VCORNER_FILES) dv/corners/test.mk
	@mkdir -p $(@D)
	$(VERILATOR_SIM) --top-module sav_corner_top +define+CORNER_TB=sav_tgt_tb $(VTOP_SIZES_small) \
	  $(VTOP_FLISTS) dv/top/sav_tb_top_pkg.sv dv/top/sav_tb_backend.sv $(VCORNER_WIDE_TB) \
	  $(VCORNER_FILES) --Mdir $(@D)/obj -o ../sim > $(@D)/build.log 2>&1 || \
	  { cat $(@D)/build.log; exit 1; }

VCORNER_SEEDS := 21 22 23 24 25
VCORNER_FULL_ARGS := +corner=redirect_full +redirect_delay=1 +ready_permille=150 +require_hits=0 \
  +max_cycles=600000

test-corner-redirect-full: $(VCORNER)/wide/sim \
  $(addprefix $(VCORNER_BRANCHES),.stream .branches .hex)
	$(call vcorner_run,$@-21,wide,$(VCORNER_BRANCHES),$(VCORNER_FULL_ARGS) +exception_interval=11,21)
	$(call vcorner_run,$@-22,wide,$(VCORNER_BRANCHES),$(VCORNER_FULL_ARGS) +exception_interval=12,22)
	$(call vcorner_run,$@-23,wide,$(VCORNER_BRANCHES),$(VCORNER_FULL_ARGS) +exception_interval=13,23)
	$(call vcorner_run,$@-24,wide,$(VCORNER_BRANCHES),$(VCORNER_FULL_ARGS) +exception_interval=14,24)
	$(call vcorner_run,$@-25,wide,$(VCORNER_BRANCHES),$(VCORNER_FULL_ARGS) +exception_interval=15,25)
	@total=0; for d in $(VCORNER_SEEDS); do \
	  n=$$(sed -n 's/^CORNER .* all_condition_cycles=\([0-9]*\).*/\1/p' $(VCORNER)/$@-$$d/run.log); \
	  total=$$((total + $${n:-0})); done; \
	  if [ $$total -ge 1 ]; then echo "PASS $@ all_condition_cycles=$$total"; \
	  else echo "FAIL $@ no cycle held every condition"; exit 1; fi

# Cold BTB and 100 cycles of LLC latency: the first pass walks over lines whose last
# instruction straddles into the next line.
test-corner-walk-straddle: $(VCORNER)/default/sim $(call VCORNER_PROGRAMS,straight)
	$(call vcorner_run,$@,default,$(VCORNER_STRAIGHT),+corner=walk_straddle +llc_fixed=100,11)

# Throttle depth 0, 1 and 8 from init-done, then depth changes between 8 and 1 while walks
# run.
test-corner-throttle: $(VCORNER)/default/sim $(call VCORNER_PROGRAMS,straight)
	$(call vcorner_run,$@-0,default,$(VCORNER_STRAIGHT),+corner=throttle \
	  +throttle_depth=0 +llc_fixed=48,13)
	$(call vcorner_run,$@-1,default,$(VCORNER_STRAIGHT),+corner=throttle \
	  +throttle_depth=1 +llc_fixed=48,13)
	$(call vcorner_run,$@-8,default,$(VCORNER_STRAIGHT),+corner=throttle \
	  +throttle_depth=8 +llc_fixed=48,13)
	$(call vcorner_run,$@-change,default,$(VCORNER_STRAIGHT),+corner=throttle +throttle_depth=1 \
	  +throttle_change=8 +llc_fixed=48,13)
