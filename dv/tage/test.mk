TAGE_BUILD := $(BUILD)/tage
TAGE_TRACES := $(TAGE_BUILD)/traces
TAGE_SOURCES := $(filter %.sv,$(shell cat rtl/tage.f rtl/tage_macros.f rtl/tage_sim.f)) \
  dv/tage/tb_tage.sv dv/tage/tage_model.cpp dv/tage/sav_tage_model_dpi.svh

# The tables' XOR trees make a large model whose optimized build takes minutes, so the
# design is compiled without optimization (the reference model keeps -Os). Loops over the
# histories are unrolled, so that their modulo indices become constants, because a division
# per bit would take most of the run time.
TAGE_TB_CFLAGS := -CFLAGS -O0 --unroll-count 1024

# IdCount, TaggedEntries and AgingPeriodLog2 of each build
TAGE_PARAMS_d32 := -GIdCount=32 -GTaggedEntries=1024 -GAgingPeriodLog2=10
TAGE_PARAMS_d8 := -GIdCount=8 -GTaggedEntries=256 -GAgingPeriodLog2=10
TAGE_PARAMS_d16 := -GIdCount=16 -GTaggedEntries=512 -GAgingPeriodLog2=10
TAGE_PARAMS_default := -GIdCount=32 -GTaggedEntries=1024 -GAgingPeriodLog2=18

$(TAGE_BUILD)/%/tb_tage: $(TAGE_SOURCES) dv/tage/test.mk
	@mkdir -p $(@D)
	@$(VERILATOR_SIM) $(TAGE_TB_CFLAGS) --top-module tb_tage $(TAGE_PARAMS_$*) \
	  -f rtl/tage.f -f rtl/tage_macros.f -f rtl/tage_sim.f dv/tage/tb_tage.sv dv/tage/tage_model.cpp \
	  --Mdir $(@D)/obj -o ../tb_tage > $(@D)/build.log 2>&1 || \
	  { tail -40 $(@D)/build.log; echo "FAIL tb_tage $*: build"; exit 1; }

.PRECIOUS: $(TAGE_BUILD)/%/tb_tage

# Runs "build:test:seed:plusargs" items and fails after the last one if any failed, or at the
# first failure with STOP_ON_FAIL set. Plusargs are separated by commas.
define tage_runs
	@failed=0; \
	for item in $(2); do \
	  IFS=: read -r build test seed args <<< "$$item"; \
	  label=$$(sed -n 's/.*+label=\([a-z_0-9]*\).*/-\1/p' <<< "$$args"); \
	  log=$(TAGE_BUILD)/$$build/$$test$$label-$$seed.log; \
	  timeout 600 $(TAGE_BUILD)/$$build/tb_tage +verilator+rand+reset+2 +verilator+seed+$$seed \
	    +test=$$test +seed=$$seed $${args//,/ } > $$log 2>&1; status=$$?; \
	  grep -E '^(PASS|FAIL|MPKI) ' $$log || tail -20 $$log; \
	  if [ $$status -eq 124 ]; then echo "TIMEOUT $(1) $$test $$build seed $$seed"; fi; \
	  if [ $$status -ne 0 ] || ! grep -q '^PASS ' $$log; then \
	    echo "FAIL $(1) $$test $$build seed $$seed: see $$log"; failed=1; \
	    if [ -n "$(STOP_ON_FAIL)" ]; then exit 1; fi; fi; \
	done; \
	exit $$failed
endef

# RANDOM TRAFFIC
# Seed 3 of the two outer builds resets twice in traffic. Seed 4 runs bursts in which every
# cycle predicts and updates, and must fill the update queue.
TAGE_RANDOM_RUNS := d32:random:1:+cycles=40000 d32:random:2:+cycles=40000 \
  d32:random:3:+cycles=40000,+resets=2 d8:random:1:+cycles=40000 d8:random:2:+cycles=40000 \
  d8:random:3:+cycles=40000,+resets=2 d16:random:1:+cycles=40000 \
  d32:random:4:+cycles=40000,+bursts=1 d8:random:4:+cycles=40000,+bursts=1

TESTS += test-tage-random
.PHONY: test-tage-random
test-tage-random: $(TAGE_BUILD)/d32/tb_tage $(TAGE_BUILD)/d8/tb_tage $(TAGE_BUILD)/d16/tb_tage
	$(call tage_runs,$@,$(TAGE_RANDOM_RUNS))

# WRONG PATHS (branch count in +cycles)
TESTS += test-tage-wrong-path
.PHONY: test-tage-wrong-path
test-tage-wrong-path: $(TAGE_BUILD)/d32/tb_tage $(TAGE_BUILD)/d8/tb_tage
	$(call tage_runs,$@,d32:wrong_path:1:+cycles=3000 d8:wrong_path:1:+cycles=3000)

# DIRECTED CASES
TAGE_CASES := tr1 tr2 tr3 tr4 flip meet_predict_push meet_restore_wins meet_restore_accept \
  meet_restore_update meet_x0_predict meet_write_read meet_two_updates meet_update_aging \
  meet_accept_u0 meet_p1_held allocation_none first_predict error_update error_restore error_accept

TESTS += test-tage-directed
.PHONY: test-tage-directed
test-tage-directed: $(TAGE_BUILD)/d32/tb_tage $(TAGE_BUILD)/d8/tb_tage
	$(call tage_runs,$@,$(foreach case,$(TAGE_CASES),d32:$(case):1) d8:tr2:1 d8:tr4:1 \
	  d8:meet_update_aging:1)

# TRACES
# Program traces come from Spike's commit log through the top-level stream rule.
TAGE_PROGRAMS := branchy tight_loop fence_i tage_kernels
TAGE_SYNTHETIC := loop correlated biased random
TAGE_BETTER := loop correlated
TAGE_FLAGS_loop := +require_loop=1
TAGE_COMMA := ,

$(TAGE_TRACES)/%.trace: $(BUILD)/vtop/prog/%.stream dv/scripts/stream_to_trace.py
	@mkdir -p $(@D)
	python3 dv/scripts/stream_to_trace.py $< $@

$(TAGE_TRACES)/synthetic.stamp: dv/scripts/tage_traces.py
	python3 dv/scripts/tage_traces.py $(@D)
	touch $@

TESTS += test-tage-trace
.PHONY: test-tage-trace
test-tage-trace: $(TAGE_BUILD)/default/tb_tage $(TAGE_TRACES)/synthetic.stamp \
  $(addprefix $(TAGE_TRACES)/,$(addsuffix .trace,$(TAGE_PROGRAMS)))
	@echo "MPKI mispredictions per 1,000 branches (br) and per 1,000 instructions (ins)"
	@printf "MPKI %-14s %8s %8s %9s %9s %9s %9s %8s\n" trace branches insts "tage/br" \
	  "gshare/br" "tage/ins" "gshare/ins" "loop"
	$(call tage_runs,$@,$(foreach trace,$(TAGE_PROGRAMS) $(TAGE_SYNTHETIC),default:trace:1:+trace=$(abspath $(TAGE_TRACES))/$(trace).trace$(TAGE_COMMA)+label=$(trace)$(if $(filter $(trace),$(TAGE_BETTER)),$(TAGE_COMMA)+require_better=1)$(addprefix $(TAGE_COMMA),$(TAGE_FLAGS_$(trace)))))

# SHORT LOOP WITH UPDATES LATE
# A loop of trip count 5 between random branches, committed 6 and 40 cycles after each
# prediction. The loop part must predict at least 40% of the branches (80% of the loop
# branch) at both latencies. At 40 cycles a predicted exit is still in flight when the next
# run starts (review row TR7).
TESTS += test-tage-short-loop
.PHONY: test-tage-short-loop
test-tage-short-loop: $(TAGE_BUILD)/default/tb_tage $(TAGE_TRACES)/synthetic.stamp
	$(call tage_runs,$@,$(foreach latency,6 40,default:trace:1:+trace=$(abspath $(TAGE_TRACES))/short_loop.trace$(TAGE_COMMA)+label=short_loop_$(latency)$(TAGE_COMMA)+latency=$(latency)$(TAGE_COMMA)+loop_share_floor=400))
