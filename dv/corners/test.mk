# This file is included before dv/top/test.mk, so names used in prerequisites are spelled
# out here rather than taken from it.
VCORNER := $(BUILD)/corner
VCORNER_PROG := $(BUILD)/vtop/prog
VCORNER_STRAIGHT := $(VCORNER_PROG)/straight
VCORNER_TB := $(filter %.sv,$(shell cat rtl/sav.f rtl/macros.f rtl/sim.f dv/common/common.f)) \
  $(wildcard dv/common/*.sv) dv/top/sav_tb_top_pkg.sv dv/top/sav_tb_backend.sv \
  dv/top/sav_tb_top.sv
VCORNER_FILES := dv/corners/sav_corner_pkg.sv dv/corners/sav_corner_btb_monitor.sv \
  dv/corners/sav_corner_wq_monitor.sv dv/corners/sav_corner_way_monitor.sv \
  dv/corners/sav_corner_bind.sv dv/corners/sav_corner_top.sv

$(VCORNER)/%/sim: $(VCORNER_TB) $(VCORNER_FILES) dv/corners/test.mk
	@mkdir -p $(@D)
	$(VERILATOR_SIM) --top-module sav_corner_top $(VTOP_SIZES_$*) $(VTOP_FLISTS) \
	  dv/top/sav_tb_top_pkg.sv dv/top/sav_tb_backend.sv dv/top/sav_tb_top.sv $(VCORNER_FILES) \
	  $(if $(call TAGE_TWIN,$*),$(VTOP_TAGE_BUILD)) \
	  --Mdir $(@D)/obj -o ../sim > $(@D)/build.log 2>&1 || { cat $(@D)/build.log; exit 1; }

$(VCORNER)/default-tage/sim $(VCORNER)/small-tage/sim: $(VTOP_TAGE_FILES_READ)

.PRECIOUS: $(VCORNER)/%/sim

# Runs one case: $(1) run folder, $(2) simulator, $(3) program path without suffix,
# $(4) plusargs, $(5) seed. It passes when the testbench verdict is PASS, which includes the
# reach checks of the case.
define vcorner_run
	@mkdir -p $(VCORNER)/$(1)
	cd $(VCORNER)/$(1) && { timeout 120 ../$(2)$(call TAGE_TWIN,$@)/sim +verilator+rand+reset+2 \
	  +verilator+seed+$(5) +test=$(1) +stream=$(CURDIR)/$(3).stream \
	  +branches=$(CURDIR)/$(3).branches +image=$(CURDIR)/$(3).hex \
	  $(4) > run.log 2>&1; status=$$?; \
	  grep -E '^(PASS |FAIL |CORNER |INFO MPKI |INFO tage)' run.log || tail -20 run.log; \
	  if [ $$status -ne 0 ] || ! grep -q '^PASS ' run.log || grep -q '^FAIL ' run.log; then \
	    echo "FAIL $(1)"; exit 1; fi; }
endef

VCORNER_PROGRAMS = $(addprefix $(VCORNER_PROG)/$(1),.stream .branches .hex)

# TESTS
CORNER_TESTS := test-corner-snoop-triple test-corner-fence-prefetch test-corner-merge-beats \
  test-corner-redirect-full test-corner-walk-straddle test-corner-throttle
TESTS += $(CORNER_TESTS) $(addsuffix -tage,$(CORNER_TESTS))
.PHONY: $(CORNER_TESTS) $(addsuffix -tage,$(CORNER_TESTS))

# Code lines rewritten with their own bytes by invalidating snoops, aimed in turn at a line
# with an AR outstanding and no beat back, a prefetched line that no packet has used yet and
# the line of the packet offered to decode.
test-corner-snoop-triple test-corner-snoop-triple-tage: $(VCORNER)/default$(TAGE_SUFFIX)/sim \
  $(call VCORNER_PROGRAMS,straight)
	$(call vcorner_run,$@,default,$(VCORNER_STRAIGHT),+corner=snoop_triple +llc_fixed=40,3)

# Self-modifying code at 60 cycles of LLC latency, so prefetches are in flight at each
# fence.i.
test-corner-fence-prefetch test-corner-fence-prefetch-tage: $(VCORNER)/default$(TAGE_SUFFIX)/sim \
  $(call VCORNER_PROGRAMS,fence_i)
	$(call vcorner_run,$@,default,$(VCORNER_PROG)/fence_i,+corner=fence_prefetch +llc_fixed=60,5)

# Beat 0 returns 40 cycles before beat 1, and decode takes half of the packets, so fetch
# reaches some prefetch MSHRs half filled rather than before their first beat. The window is
# narrow: a run merges between beats only a few times. With the present prefetch rules seeds
# 2, 4 and 8 of seeds 1 to 12 miss it (wider beat gaps of 80 and 120 cycles change none of
# them), so the test runs on seed 1, which merges five times.
test-corner-merge-beats test-corner-merge-beats-tage: $(VCORNER)/default$(TAGE_SUFFIX)/sim \
  $(call VCORNER_PROGRAMS,straight)
	$(call vcorner_run,$@,default,$(VCORNER_STRAIGHT),+corner=merge_beats +llc_fixed=48 +beat_gap=40 \
	  +ready_permille=500,1)

# Indirect jumps between blocks that all start on one BTB set, at the smallest sizes. The
# back end holds its commit updates and a redirect to the correct next PC, and releases both
# in a cycle in which a prefill is taken while the FTQ is full and the oldest held update, a
# jump to a new target that must train, belongs to a block on the prefill's set. The first
# run must reach the case 20 times. The second holds redirects until five blocks are open,
# so the prefill and the trained block share a start. The third fills the FTQ with correct
# blocks and releases the held updates in a burst, each with a redirect, so training writes
# meet a full BTB write queue and some must be dropped. The second run of the TAGE build
# takes seed 22: on seed 21 its coverage build reaches no case (its plain build 18), and
# seeds 22 to 24 reach 18 in both.
test-corner-redirect-full test-corner-redirect-full-tage: $(VCORNER)/small$(TAGE_SUFFIX)/sim \
  $(call VCORNER_PROGRAMS,btb_set_chain)
	$(call vcorner_run,$@,small,$(VCORNER_PROG)/btb_set_chain,+corner=redirect_full \
	  +require_hits=20,21)
	$(call vcorner_run,$@-same-start,small,$(VCORNER_PROG)/btb_set_chain,+corner=redirect_full \
	  +hold_blocks=5 +require_same_start=1,$(if $(call TAGE_TWIN,$@),22,21))
	$(call vcorner_run,$@-drop,small,$(VCORNER_PROG)/btb_set_chain,+corner=redirect_full \
	  +hold_blocks=8 +release_burst=1 +lag_commit_delay=20 +require_drops=1,21)

# Cold BTB and 100 cycles of LLC latency: the first pass walks over lines whose last
# instruction straddles into the next line.
test-corner-walk-straddle test-corner-walk-straddle-tage: $(VCORNER)/default$(TAGE_SUFFIX)/sim \
  $(call VCORNER_PROGRAMS,straight)
	$(call vcorner_run,$@,default,$(VCORNER_STRAIGHT),+corner=walk_straddle +llc_fixed=100,11)

# Throttle depth 0, 1 and 8 from init-done, then depth changes between 8 and 1 while walks
# run.
test-corner-throttle test-corner-throttle-tage: $(VCORNER)/default$(TAGE_SUFFIX)/sim \
  $(call VCORNER_PROGRAMS,straight)
	$(call vcorner_run,$@-0,default,$(VCORNER_STRAIGHT),+corner=throttle \
	  +throttle_depth=0 +llc_fixed=48,13)
	$(call vcorner_run,$@-1,default,$(VCORNER_STRAIGHT),+corner=throttle \
	  +throttle_depth=1 +llc_fixed=48,13)
	$(call vcorner_run,$@-8,default,$(VCORNER_STRAIGHT),+corner=throttle \
	  +throttle_depth=8 +llc_fixed=48,13)
	$(call vcorner_run,$@-change,default,$(VCORNER_STRAIGHT),+corner=throttle +throttle_depth=1 \
	  +throttle_change=8 +llc_fixed=48,13)
