VTARGET := $(BUILD)/vtarget
VTARGET_GEN := dv/scripts/gen_target_programs.py

# The target tests run inside a copy of the top-level testbench whose address map holds 128
# pages, because 256 KiB of code plus its data does not fit in the 64 pages of the original.
$(VTARGET)/sav_tgt_tb.sv: dv/top/sav_tb_top.sv dv/targets/test.mk
	@mkdir -p $(@D)
	sed -e 's/^module sav_tb_top$$/module sav_tgt_tb/' \
	  -e 's/MappedPages = 64;/MappedPages = 128;/' $< > $@
	grep -q '^module sav_tgt_tb$$' $@ && grep -q 'MappedPages = 128;' $@

# The cold-BTB and lookup monitors are bound into sav_btb, sav_top and sav_icache_lookup in
# this simulator only.
VTARGET_MONITORS := dv/targets/sav_tgt_btb_pkg.sv dv/targets/sav_tgt_btb_monitor.sv \
  dv/targets/sav_tgt_fetch_monitor.sv dv/targets/sav_tgt_bind.sv \
  dv/targets/sav_tgt_reach_monitor.sv dv/targets/sav_tgt_reach_bind.sv \
  dv/targets/sav_tgt_lookup_monitor.sv
VTARGET_SOURCES := $(VTOP_SOURCES) $(VTARGET)/sav_tgt_tb.sv dv/targets/sav_tgt_top.sv \
  $(VTARGET_MONITORS)

$(VTARGET)/%/sim: $(VTARGET_SOURCES) dv/targets/test.mk
	@mkdir -p $(@D)
	$(VERILATOR_SIM) --top-module sav_tgt_top $(VTOP_SIZES_$*) $(VTOP_FLISTS) \
	  dv/top/sav_tb_top_pkg.sv dv/top/sav_tb_backend.sv $(VTARGET)/sav_tgt_tb.sv \
	  $(VTARGET_MONITORS) dv/targets/sav_tgt_top.sv $(if $(call TAGE_TWIN,$*),$(VTOP_TAGE_BUILD)) \
	  --Mdir $(@D)/obj -o ../sim > $(@D)/build.log 2>&1 || { cat $(@D)/build.log; exit 1; }

$(VTARGET)/default-tage/sim $(VTARGET)/small-tage/sim: $(VTOP_TAGE_FILES_READ)

.PRECIOUS: $(VTARGET)/%/sim

# PROGRAMS
# Generated programs are written into the build folder, never committed.
$(VTARGET)/prog/loop4.S: $(VTARGET_GEN)
	@mkdir -p $(@D)
	python3 $(VTARGET_GEN) loop $@ --kib 256 --passes 4

$(VTARGET)/prog/loop2.S: $(VTARGET_GEN)
	@mkdir -p $(@D)
	python3 $(VTARGET_GEN) loop $@ --kib 256 --passes 2

$(VTARGET)/prog/calls.S: $(VTARGET_GEN)
	@mkdir -p $(@D)
	python3 $(VTARGET_GEN) calls $@ --kib 288 --tail 3000 --passes 2

$(VTARGET)/prog/branches.S: $(VTARGET_GEN)
	@mkdir -p $(@D)
	python3 $(VTARGET_GEN) branches $@ --functions 400

$(VTARGET)/prog/far_calls.S: $(VTARGET_GEN)
	@mkdir -p $(@D)
	python3 $(VTARGET_GEN) branches $@ --functions 400 --far-calls

$(VTARGET)/prog/blocks_short.S: $(VTARGET_GEN)
	@mkdir -p $(@D)
	python3 $(VTARGET_GEN) blocks $@ --blocks 80 --body-min 2 --body-max 12 --passes 70

$(VTARGET)/prog/blocks_long.S: $(VTARGET_GEN)
	@mkdir -p $(@D)
	python3 $(VTARGET_GEN) blocks $@ --blocks 80 --body-min 26 --body-max 30 --passes 70

$(VTARGET)/prog/chain.S: $(VTARGET_GEN)
	@mkdir -p $(@D)
	python3 $(VTARGET_GEN) chain $@ --blocks 150 --passes 64

$(VTARGET)/prog/target_rewrite.S: dv/tests/cases/target_rewrite.S
	@mkdir -p $(@D)
	cp $< $@

$(VTARGET)/prog/%.elf: $(VTARGET)/prog/%.S dv/tests/cases/sav_test.h dv/tests/cases/sav_test.ld
	$(RISCV_PREFIX)gcc $(RISCV_CFLAGS) $< -o $@

$(VTARGET)/prog/%.stream: $(VTARGET)/prog/%.elf $(SPIKE) dv/scripts/commit_to_stream.py
	timeout 300 $(SPIKE) --isa=rv64gc -l --log-commits $< 2> $(@D)/$*.log || true
	python3 dv/scripts/commit_to_stream.py $(@D)/$*.log $@ \
	  --tohost $$($(RISCV_PREFIX)nm $< | awk '$$3 == "tohost" {print $$1}')
	rm -f $(@D)/$*.log

$(VTARGET)/prog/%.branches: $(VTARGET)/prog/%.elf dv/scripts/objdump_branches.py
	$(RISCV_PREFIX)objdump -d -M no-aliases $< > $(@D)/$*.dis
	python3 dv/scripts/objdump_branches.py $(@D)/$*.dis $@

$(VTARGET)/prog/%.hex: $(VTARGET)/prog/%.elf dv/scripts/elf_to_hex.py
	python3 dv/scripts/elf_to_hex.py $< $@

$(VTARGET)/prog/%.sym: $(VTARGET)/prog/%.elf
	$(RISCV_PREFIX)nm $< > $@

.PRECIOUS: $(VTARGET)/prog/%.S $(VTARGET)/prog/%.elf $(VTARGET)/prog/%.stream \
  $(VTARGET)/prog/%.branches $(VTARGET)/prog/%.hex $(VTARGET)/prog/%.sym

VTARGET_PROGRAM = $(addprefix $(VTARGET)/prog/$(1),.stream .branches .hex .sym)
VTARGET_SYMBOL = $$(awk '$$3 == "$(2)" {print $$1}' ../prog/$(1).sym)

# Runs one measurement: $(1) run folder, $(2) sizes, $(3) program, $(4) plusargs, and $(5) a
# seed of its own when given. It passes when the simulator exits cleanly, the measurement line
# is there and no line says FAIL.
define vtarget_run
	@mkdir -p $(VTARGET)/$(1)
	cd $(VTARGET)/$(1) && { timeout 600 ../$(2)$(call TAGE_TWIN,$@)/sim \
	  $(if $(5),+verilator+rand+reset+2 +verilator+seed+$(5),$(SIM_ARGS)) +test=$(1) \
	  +stream=../prog/$(3).stream +branches=../prog/$(3).branches +image=../prog/$(3).hex \
	  $(4) > run.log 2>&1; status=$$?; grep -E '^(PASS|FAIL|COUNTERS|INFO) ' run.log || tail -20 run.log; \
	  if [ $$status -ne 0 ] || grep -q '^FAIL ' run.log || \
	    ! grep -q '^PASS $(1) .*tb_errors=' run.log; then echo "FAIL $(1)"; exit 1; fi; }
endef

# Fails when the counter checks of a run, $(1), failed or did not run.
define vtarget_counter_verdict
	@grep -q '^INFO $(1) counter_verdict PASS ' $(VTARGET)/$(1)/run.log || \
	  { echo "FAIL $(1) counter checks"; exit 1; }
endef

# The same run for information only: its line is printed with INFO in front.
define vtarget_info
	@mkdir -p $(VTARGET)/$(1)
	-@cd $(VTARGET)/$(1) && { timeout 600 ../$(2)$(call TAGE_TWIN,$@)/sim $(SIM_ARGS) +test=$(1) \
	  +stream=../prog/$(3).stream +branches=../prog/$(3).branches +image=../prog/$(3).hex \
	  $(4) > run.log 2>&1; grep -E '^(PASS|FAIL|COUNTERS) .*tb_errors=' run.log | sed 's/^/INFO /' \
	  || echo "INFO $(1) no measurement line"; }
endef

# TESTS
VTARGET_TESTS := test-target-sequential test-target-coverage test-target-cold-btb \
  test-target-cold-btb-far-calls test-target-calls-itlb32 \
  test-top-r8-flood test-top-s4-stall test-top-s1-rewrite test-top-csr-traffic
TESTS += $(VTARGET_TESTS) $(addsuffix -tage,$(VTARGET_TESTS))
.PHONY: $(VTARGET_TESTS) $(addsuffix -tage,$(VTARGET_TESTS))

# The MMU model answers a prefetch translation only for a page in its ITLB. The target runs
# give it 128 entries, so every program page stays in it and the figures measure the cache
# and the prefetch engine. The same runs with the model's default 32 entries are printed
# with INFO and do not gate the test.
VTARGET_ITLB := +mmu_itlb=128

# 256 KiB straight loop, LLC at a fixed 48 cycles, decode always ready. The window opens at
# the second pass, after one pass has trained the BTB.
VTARGET_SEQUENTIAL_ARGS = +target=sequential +llc_fixed=48 +max_cycles=400000 \
  +window_cycles=20000 +bytes_floor=28 +loop_head=$(call VTARGET_SYMBOL,loop4,loop_head)

test-target-sequential test-target-sequential-tage: $(VTARGET)/default$(TAGE_SUFFIX)/sim \
  $(call VTARGET_PROGRAM,loop4)
	$(call vtarget_info,$@-itlb32,default,loop4,$(VTARGET_SEQUENTIAL_ARGS))
	$(call vtarget_run,$@,default,loop4,$(VTARGET_SEQUENTIAL_ARGS) $(VTARGET_ITLB))

# The sequential loop with the MMU model's default 32 translations, so every page has left
# the ITLB when fetch comes back to it and prefetch translations of it miss. The check in
# sav_tgt_reach_monitor.sv fails when a line that fetch requests outside the grace after its
# page's demand translation is a demand miss. Delivery is printed and not gated here, since
# the requirement's figure is measured with 128 translations by test-target-sequential.
test-target-itlb-reach test-target-itlb-reach-tage: $(VTARGET)/default$(TAGE_SUFFIX)/sim \
  $(call VTARGET_PROGRAM,loop4)
	$(call vtarget_run,$@,default,loop4,+target=sequential +llc_fixed=48 +max_cycles=400000 \
	  +window_cycles=20000 +bytes_floor=0 +mmu_itlb=32 +reach_check \
	  +loop_head=$(call VTARGET_SYMBOL,loop4,loop_head))
	@grep -q '^INFO $@ reach_verdict PASS ' $(VTARGET)/$@/run.log || \
	  { echo "FAIL $@ reach check"; exit 1; }

TESTS += test-target-itlb-reach test-target-itlb-reach-tage
.PHONY: test-target-itlb-reach test-target-itlb-reach-tage

# The same 288 KiB call web with prefetch off, then on, measured over its second pass, from
# the loop head to the tail loop. The figure is the share of the correct-path accesses that
# were demand misses with prefetch off which, with prefetch on, are PB hits or join a prefetch
# MSHR (see sav_tgt_top.sv). The counter ratio (PB hits plus merges with prefetch on over
# demand misses with prefetch off) is printed beside it.
test-target-coverage test-target-coverage-tage: $(VTARGET)/default$(TAGE_SUFFIX)/sim \
  $(call VTARGET_PROGRAM,calls)
	$(call vtarget_run,$@-off,default,calls,+target=counters +llc_fixed=48 +prefetch_off=1 \
	  +max_cycles=1500000 +tail_instructions=5000 $(VTARGET_ITLB) +access_file=accesses.txt \
	  +loop_head=$(call VTARGET_SYMBOL,calls,loop_head))
	$(call vtarget_run,$@-on,default,calls,+target=counters +llc_fixed=48 \
	  +max_cycles=1500000 +tail_instructions=5000 $(VTARGET_ITLB) +access_file=accesses.txt \
	  +loop_head=$(call VTARGET_SYMBOL,calls,loop_head))
	@python3 dv/targets/coverage_figure.py $(VTARGET)/$@-off/run.log $(VTARGET)/$@-on/run.log \
	  --off-accesses $(VTARGET)/$@-off/accesses.txt --on-accesses $(VTARGET)/$@-on/accesses.txt \
	  --name $@ --floor 0.70
	$(call vtarget_counter_verdict,$@-off)
	$(call vtarget_counter_verdict,$@-on)

# A chain of 150 blocks 1 KiB apart, each 2 to 6 instructions and a jump to the next, the last
# one back to the first, from a cold BTB with THROTTLE.DEPTH at its reset value of 4, the LLC
# at a fixed 48 cycles and decode always ready. The lines fall into 16 sets, so every lap
# misses on every block. Each walk lists throttled lines that fetch never reads. Counters 5
# and 2 are read every 1,000 cycles from 2,000 to 26,000 cycles after the reset release, with
# prefetch on and, for comparison, off. The first lap, on walks, ends near cycle 11,000, so
# the later windows see the warm BTB. The test fails unless prefetches are issued in every
# window and the demand misses with prefetch on are at most 30% of those with prefetch off.
VTARGET_CHAIN_ARGS := +target=chain +llc_fixed=48 $(VTARGET_ITLB) +max_cycles=100000 \
  +chain_start=2000 +chain_window=1000 +chain_windows=24

define vtarget_chain
	$(call vtarget_run,$@-off,$(1),chain,$(VTARGET_CHAIN_ARGS) +prefetch_off=1)
	$(call vtarget_run,$@-on,$(1),chain,$(VTARGET_CHAIN_ARGS))
	@python3 dv/targets/chain_figure.py $(VTARGET)/$@-off/run.log $(VTARGET)/$@-on/run.log \
	  --name $@ --ceiling 0.30 --depth 4
endef

test-target-prefetch-chain test-target-prefetch-chain-tage: $(VTARGET)/default$(TAGE_SUFFIX)/sim \
  $(call VTARGET_PROGRAM,chain)
	$(call vtarget_chain,default)

test-target-prefetch-chain-small test-target-prefetch-chain-small-tage: \
  $(VTARGET)/small$(TAGE_SUFFIX)/sim $(call VTARGET_PROGRAM,chain)
	$(call vtarget_chain,small)

VTARGET_CHAIN_TESTS := test-target-prefetch-chain test-target-prefetch-chain-small
TESTS += $(VTARGET_CHAIN_TESTS) $(addsuffix -tage,$(VTARGET_CHAIN_TESTS))
.PHONY: $(VTARGET_CHAIN_TESTS) $(addsuffix -tage,$(VTARGET_CHAIN_TESTS))

# The same call web with prefetch on and 32 translations. Prefetch translations miss and wait
# for walks, so some are answered after a resteer of fetch (review row T1). Such an answer
# must be dropped: a used one would fetch a wrong line, which the stream check against
# Spike finds. The case is the cover point sav_top_cover.prefetch_answer_after_resteer.
test-target-calls-itlb32 test-target-calls-itlb32-tage: $(VTARGET)/default$(TAGE_SUFFIX)/sim \
  $(call VTARGET_PROGRAM,calls)
	$(call vtarget_run,$@,default,calls,+target=counters +llc_fixed=48 +mmu_itlb=32 \
	  +max_cycles=1500000 +tail_instructions=5000 +loop_head=$(call VTARGET_SYMBOL,calls,loop_head))
	$(call vtarget_counter_verdict,$@)

# The coverage and cold-BTB runs read every counter at the start of their window (at
# init-done for the cold-BTB run) and again near the end, and check each read against the
# counts seen at the ports. The checks are listed in sav_tgt_top.sv and printed in an INFO
# line per read. The cold-BTB run reads 1,000 instructions before the end, because the
# testbench reads STATUS and the bytes counter itself once the program is done.

# From reset on 400 functions full of direct branches, jumps and calls. The figure counts a
# first-seen taken direct branch when a correct entry for it (start, offset, type and target
# as objdump gives them) was live in the BTB or FIFO before fetch first requested its chunk,
# on any path. INFO lines give the same count at the request that delivered the branch and
# the older figure from pred_taken packets. Add +cold_btb_file=<name> for one line per
# branch. The INFO run goes on past assertion failures (Verilator error limit) to give the
# figure when the gating run stops.
VTARGET_COLD_ARGS := +target=cold_btb +llc_fixed=48 +share_floor=0.75 $(VTARGET_ITLB) \
  +max_cycles=1500000

test-target-cold-btb test-target-cold-btb-tage: $(VTARGET)/default$(TAGE_SUFFIX)/sim \
  $(call VTARGET_PROGRAM,branches)
	$(call vtarget_info,$@-past-assertions,default,branches,$(VTARGET_COLD_ARGS) \
	  +verilator+error+limit+10000)
	$(call vtarget_run,$@,default,branches,$(VTARGET_COLD_ARGS) +counter_tail=1000)
	$(call vtarget_counter_verdict,$@)

# The same web with its calls as auipc and jalr pairs, so only jumps and branches are
# direct and the calls go through the indirect path.
test-target-cold-btb-far-calls test-target-cold-btb-far-calls-tage: \
  $(VTARGET)/default$(TAGE_SUFFIX)/sim $(call VTARGET_PROGRAM,far_calls)
	$(call vtarget_info,$@-past-assertions,default,far_calls,$(VTARGET_COLD_ARGS) \
	  +verilator+error+limit+10000)
	$(call vtarget_run,$@,default,far_calls,$(VTARGET_COLD_ARGS))

# A snoop offered in every cycle to lines that no program uses, from reset on, and delivery
# measured as in the sequential target. The floor is half of the sequential target. Over the
# window a snoop must be offered in every cycle and ACREADY must be high in every cycle 4 or
# more cycles after the last AC handshake and after its CR handshake, so a snoop is taken
# every 4 cycles. The INFO run is the same without snoops.
VTARGET_FLOOD_ARGS = +target=flood +llc_fixed=48 +bytes_floor=14 $(VTARGET_ITLB) \
  +max_cycles=400000 +window_cycles=20000 +loop_head=$(call VTARGET_SYMBOL,loop4,loop_head)

test-top-r8-flood test-top-r8-flood-tage: $(VTARGET)/default$(TAGE_SUFFIX)/sim \
  $(call VTARGET_PROGRAM,loop4)
	$(call vtarget_info,$@-no-snoops,default,loop4,$(VTARGET_FLOOD_ARGS) +flood_permille=0)
	$(call vtarget_run,$@,default,loop4,$(VTARGET_FLOOD_ARGS))

# Decode stalls 60 cycles half way through the second pass. Two passes read each line twice.
# Reads are counted until 16 KiB before the end of the second pass, because the mispredicted
# loop exit then sends fetch and prefetch down the loop head a third time. The INFO run is
# the same with no stall.
VTARGET_STALL_ARGS = +target=stall +llc_fixed=48 $(VTARGET_ITLB) +stall_after_bytes=393216 \
  +recovery_bound=100 +max_reads_per_line=2 +count_reads_until_bytes=507904 \
  +max_cycles=1000000 \
  +loop_head=$(call VTARGET_SYMBOL,loop2,loop_head)

test-top-s4-stall test-top-s4-stall-tage: $(VTARGET)/default$(TAGE_SUFFIX)/sim \
  $(call VTARGET_PROGRAM,loop2)
	$(call vtarget_info,$@-no-stall,default,loop2,$(VTARGET_STALL_ARGS) +stall_cycles=0)
	$(call vtarget_run,$@,default,loop2,$(VTARGET_STALL_ARGS) +stall_cycles=60)

# Runs $(1) once per seed of $(5), each in a folder named after its seed, with $(2), $(3) and
# $(4) as in vtarget_run. Every seed runs, and the target fails after the last one when any
# of them failed.
define vtarget_seeds
	@failed=""; for seed in $(5); do \
	  mkdir -p $(VTARGET)/$(1)-seed$$seed; \
	  ( cd $(VTARGET)/$(1)-seed$$seed && timeout 600 ../$(2)$(call TAGE_TWIN,$@)/sim \
	    +verilator+rand+reset+2 +verilator+seed+$$seed +test=$(1)-seed$$seed \
	    +stream=../prog/$(3).stream +branches=../prog/$(3).branches +image=../prog/$(3).hex \
	    $(4) > run.log 2>&1; status=$$?; grep -E '^(PASS|FAIL|INFO) ' run.log || tail -20 run.log; \
	    [ $$status -eq 0 ] && ! grep -q '^FAIL ' run.log && \
	      grep -q "^PASS $(1)-seed$$seed .*tb_errors=" run.log ) || failed="$$failed $$seed"; \
	done; \
	if [ -n "$$failed" ]; then echo "FAIL $(1) on seeds$$failed"; exit 1; fi
endef

# Decode stalls 60 cycles early in the second pass, at a point drawn from the seed within
# 64 KiB. ARs are counted per line from 2,500 cycles before the stall to 1,500 cycles after
# it, and the run ends there. A line read more than once fails the run, and so does a walk in
# the window, because the BTB holds the whole loop by then. Each seed is a run of its own.
VTARGET_READS_SEEDS := 1 2 3 4 5 6 7 8 9 10 11 12 13 14 15 16 17 18 19 20
VTARGET_READS_ARGS = +target=reads +llc_fixed=48 $(VTARGET_ITLB) +stall_after_bytes=360448 \
  +stall_spread=65536 +stall_cycles=60 +reads_before=2500 +reads_after=1500 +require_no_walks \
  +max_cycles=1000000 +loop_head=$(call VTARGET_SYMBOL,loop2,loop_head)

test-top-s4-reads test-top-s4-reads-tage: $(VTARGET)/default$(TAGE_SUFFIX)/sim \
  $(call VTARGET_PROGRAM,loop2)
	$(call vtarget_seeds,$@,default,loop2,$(VTARGET_READS_ARGS),$(VTARGET_READS_SEEDS))

# The same loop at the smallest sizes, where the BTB cannot hold it, so most blocks are found
# by walks and each walk lists its throttled lines (THROTTLE.DEPTH 4). ARs are counted per
# line over the second pass, and a line read more than once fails the run. The count stops
# 16 KiB before the end of the pass, because prefetch then follows the predicted loop branch
# back to the loop head.
test-top-walk-reads-small test-top-walk-reads-small-tage: $(VTARGET)/small$(TAGE_SUFFIX)/sim \
  $(call VTARGET_PROGRAM,loop2)
	$(call vtarget_run,$@,small,loop2,+target=reads +llc_fixed=48 $(VTARGET_ITLB) \
	  +stall_cycles=0 +reads_before=0 +reads_until_bytes=507904 +max_cycles=1000000 \
	  +loop_head=$(call VTARGET_SYMBOL,loop2,loop_head))

VTARGET_READS_TESTS := test-top-s4-reads test-top-walk-reads-small
TESTS += $(VTARGET_READS_TESTS) $(addsuffix -tage,$(VTARGET_READS_TESTS))
.PHONY: $(VTARGET_READS_TESTS) $(addsuffix -tage,$(VTARGET_READS_TESTS))

# A trained c.j rewritten into a 32-bit addi, then fence.i.
test-top-s1-rewrite test-top-s1-rewrite-tage: $(VTARGET)/default$(TAGE_SUFFIX)/sim \
  $(call VTARGET_PROGRAM,target_rewrite)
	$(call vtarget_run,$@,default,target_rewrite,+target=rewrite \
	  +rewrite_pc=$(call VTARGET_SYMBOL,target_rewrite,smc_target))

# The rewrite run on seed 14, whose start values give the clock a falling edge at time zero
# and a low synchronized reset while the reset pin is still high. That reset reaches no flop
# before the first clock edge, so the reference model of sav_tage must not start on it. The
# run fails unless the model's monitor sampled it.
test-top-reset-start-tage: $(VTARGET)/default-tage/sim $(call VTARGET_PROGRAM,target_rewrite)
	$(call vtarget_run,$@,default,target_rewrite,+target=rewrite \
	  +rewrite_pc=$(call VTARGET_SYMBOL,target_rewrite,smc_target),14)
	@grep -Eq '^INFO tage: [1-9][0-9]* samples with the reset low before it reached the flops' \
	  $(VTARGET)/$@/run.log || \
	  { echo "FAIL $@: no sample with the reset low before it reached the flops"; exit 1; }

TESTS += test-top-reset-start-tage
.PHONY: test-top-reset-start-tage

# The branch web with CTRL.PREFETCH_EN written off and on twice, THROTTLE written to 0, 1, 8
# and 15 and the counters cleared once, at random times. Each write is read back, and the
# counters are checked before and after the clear and near the end. The LLC model keeps its
# random latency and the MMU model its 32-entry ITLB, so prefetches are also dropped.
test-top-csr-traffic test-top-csr-traffic-tage: $(VTARGET)/default$(TAGE_SUFFIX)/sim \
  $(call VTARGET_PROGRAM,branches)
	$(call vtarget_run,$@,default,branches,+target=csr_traffic +counter_tail=1000 \
	  +max_cycles=400000)

# Fall-through blocks: a loop of 80 blocks, each ending in a beq that is never taken, closed
# by a c.j back, with 2 to 12 bytes before each beq (test-target-block-rate) or 26 to 30
# (blocks of 30 to 34 bytes, test-target-block-rate-long). Decode is always ready, commits go
# out at once, and the window opens once four laps have filled the L1-I and trained the BTB.
# The ideal cycles per lap come from one lap of the reference stream (see sav_tgt_top.sv),
# and delivery over the window must reach 97% of the ideal blocks and bytes per cycle. The
# bytes counter must agree with the bytes that decode took between its reads.
VTARGET_BLOCK_ARGS = +target=block_rate +window_cycles=4000 +warmup_laps=4 +rate_share=0.97 \
  $(VTARGET_ITLB) +max_cycles=100000

define vtarget_block_run
	@mkdir -p $(VTARGET)/$(1)
	@cd $(VTARGET)/$(1) && { timeout 600 ../default$(call TAGE_TWIN,$@)/sim $(SIM_ARGS) \
	  +test=$(1) +stream=../prog/$(2).stream +branches=../prog/$(2).branches \
	  +image=../prog/$(2).hex $(VTARGET_BLOCK_ARGS) +loop_head=$(call VTARGET_SYMBOL,$(2),loop_head) \
	  > run.log 2>&1; status=$$?; grep -E '^(PASS|FAIL) ' run.log || tail -20 run.log; \
	  if [ $$status -ne 0 ] || grep -q '^FAIL ' run.log || \
	    ! grep -q '^PASS $(1) .*tb_errors=' run.log; then echo "FAIL $(1)"; exit 1; fi; }
endef

# The same loop in the smallest build, whose 8 FTQ entries limit the block rate, is printed
# with INFO and does not gate the test.
define vtarget_block_info
	@mkdir -p $(VTARGET)/$(1)
	-@cd $(VTARGET)/$(1) && { timeout 600 ../small$(call TAGE_TWIN,$@)/sim $(SIM_ARGS) \
	  +test=$(1) +stream=../prog/$(2).stream +branches=../prog/$(2).branches \
	  +image=../prog/$(2).hex $(VTARGET_BLOCK_ARGS) +loop_head=$(call VTARGET_SYMBOL,$(2),loop_head) \
	  > run.log 2>&1; grep -E '^(PASS|FAIL) .*tb_errors=' run.log | sed 's/^/INFO /' \
	  || echo "INFO $(1) no measurement line"; }
endef

test-target-block-rate test-target-block-rate-tage: $(VTARGET)/default$(TAGE_SUFFIX)/sim \
  $(VTARGET)/small$(TAGE_SUFFIX)/sim $(call VTARGET_PROGRAM,blocks_short)
	$(call vtarget_block_info,$@-small,blocks_short)
	$(call vtarget_block_run,$@,blocks_short)

test-target-block-rate-long test-target-block-rate-long-tage: \
  $(VTARGET)/default$(TAGE_SUFFIX)/sim $(call VTARGET_PROGRAM,blocks_long)
	$(call vtarget_block_run,$@,blocks_long)

VTARGET_BLOCK_TESTS := test-target-block-rate test-target-block-rate-long
TESTS += $(VTARGET_BLOCK_TESTS) $(addsuffix -tage,$(VTARGET_BLOCK_TESTS))
.PHONY: $(VTARGET_BLOCK_TESTS) $(addsuffix -tage,$(VTARGET_BLOCK_TESTS))
