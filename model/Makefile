BUILD_DIR ?= ../build/model
RUMUR ?= rumur
CC ?= cc
THREADS ?= 2
TIME_LIMIT ?= 300

MODELS := ace_messages lookup_pipeline

# Decisions that each give a counterexample when their constant is set to 0
ace_messages_REFUTED := HELD_COUNTS_MSHR POISON_ON_SNOOP POISON_BLOCKS_LOOKUP \
  SNOOP_WAITS_FOR_RACK
lookup_pipeline_REFUTED := COMPARE_IN_FLIGHT COMPARE_MOVING_LINE \
  SNOOP_SEES_MOVING_LINE FENCE_CLEARS_MOVING_LINE TAG_WRITE_BYPASS \
  INSTALL_YIELDS_TO_READ MERGE_SEES_LAST_BEAT MEMO_CLEAR_ON_INSTALL \
  MEMO_CLEAR_ON_SNOOP MEMO_CLEAR_WINS

REFUTE_RUNS := $(foreach m,$(MODELS),$(addprefix refute-$(m)-,$($(m)_REFUTED)))

.PHONY: all check refute extended $(addprefix check-,$(MODELS)) $(REFUTE_RUNS)
all: check refute

check: $(addprefix check-,$(MODELS))
refute: $(REFUTE_RUNS)

$(BUILD_DIR):
	mkdir -p $@

# FULL MODELS
# A run passes only on "No error found" within the time limit.
$(BUILD_DIR)/%: %.m | $(BUILD_DIR)
	$(RUMUR) --quiet --threads $(THREADS) --output $@.c $<
	$(CC) -O2 -mcx16 -o $@ $@.c -lpthread

$(addprefix check-,$(MODELS)): check-%: $(BUILD_DIR)/%
	@start=$$(date +%s); \
	timeout $(TIME_LIMIT) $< > $<.log 2>&1; rc=$$?; \
	secs=$$(( $$(date +%s) - start )); \
	summary=$$(grep -E '^[[:space:]]*[0-9]+ states, [0-9]+ rules fired' $<.log | sed 's/^[[:space:]]*//'); \
	if [ $$rc -eq 0 ] && grep -q 'No error found' $<.log && [ -n "$$summary" ]; then \
	  echo "PASS model $*: $$summary ($$secs s wall, limit $(TIME_LIMIT) s)"; \
	else \
	  echo "FAIL model $*: exit $$rc after $$secs s, see $<.log"; exit 1; \
	fi

# REFUTED ALTERNATIVES
# One thread, so the trace is a shortest one. A run passes only when the
# checker reports the error.
$(REFUTE_RUNS): refute-%:
	@model=$$(echo $* | sed -E 's/^(ace_messages|lookup_pipeline)-.*/\1/'); \
	stem=$*; switch=$${stem#$$model-}; \
	base=$(BUILD_DIR)/$$model-$$switch; \
	mkdir -p $(BUILD_DIR); \
	sed -E "s/^(  $$switch:) 1;/\1 0;/" $$model.m > $$base.m; \
	grep -qE "^  $$switch: 0;" $$base.m || { echo "FAIL refute $$model $$switch: no such constant"; exit 1; }; \
	$(RUMUR) --quiet --threads 1 --output $$base.c $$base.m && \
	$(CC) -O2 -mcx16 -o $$base $$base.c -lpthread || { echo "FAIL refute $$model $$switch: build"; exit 1; }; \
	timeout $(TIME_LIMIT) $$base > $$base.log 2>&1; rc=$$?; \
	what=$$(sed -n '/error trace for the error/{n;n;p;q}' $$base.log \
	  | sed -E 's/^[[:space:]]*//; s/^Assertion failed: [^ ]+: /assertion "/; s/^(assertion "[^"]*)$$/\1"/'); \
	steps=$$(grep -c ' fired\.$$' $$base.log); \
	if [ $$rc -ne 124 ] && grep -q 'error(s) found' $$base.log && [ -n "$$what" ]; then \
	  echo "PASS refute $$model $$switch=0: $$what, $$steps steps"; \
	else \
	  echo "FAIL refute $$model $$switch=0: no counterexample (exit $$rc), see $$base.log"; exit 1; \
	fi

# EXTENDED RUN
# The pipeline model with ReadShared snoops, outside make model because it
# runs past five minutes.
EXTENDED_LIMIT ?= 3600

extended: | $(BUILD_DIR)
	@base=$(BUILD_DIR)/lookup_pipeline-shared; \
	sed -E "s/^(  SHARED_SNOOPS:) 0;/\1 1;/" lookup_pipeline.m > $$base.m; \
	grep -qE "^  SHARED_SNOOPS: 1;" $$base.m || { echo "FAIL extended: no such constant"; exit 1; }; \
	$(RUMUR) --quiet --threads $(THREADS) --output $$base.c $$base.m && \
	$(CC) -O2 -mcx16 -o $$base $$base.c -lpthread || { echo "FAIL extended: build"; exit 1; }; \
	start=$$(date +%s); \
	timeout $(EXTENDED_LIMIT) $$base > $$base.log 2>&1; rc=$$?; \
	secs=$$(( $$(date +%s) - start )); \
	summary=$$(grep -E '^[[:space:]]*[0-9]+ states, [0-9]+ rules fired' $$base.log | sed 's/^[[:space:]]*//'); \
	if [ $$rc -eq 0 ] && grep -q 'No error found' $$base.log && [ -n "$$summary" ]; then \
	  echo "PASS model lookup_pipeline with ReadShared snoops: $$summary ($$secs s wall)"; \
	else \
	  echo "FAIL model lookup_pipeline with ReadShared snoops: exit $$rc after $$secs s, see $$base.log"; exit 1; \
	fi
