PREDEC_BUILD := $(BUILD)/predec
PREDEC_CASES := dv/tests/cases/predec
PREDEC_CC := riscv64-unknown-elf-gcc -march=rv64gc -mabi=lp64d -mcmodel=medany -O2 \
  -nostdlib -nostartfiles -ffreestanding
PREDEC_DUMP := riscv64-unknown-elf-objdump -d -z -M no-aliases,numeric
PREDEC_SOURCES := rtl/common/sav_pkg.sv -f rtl/periph.f -f rtl/periph_sim.f

TESTS += test-predec
.PHONY: test-predec
test-predec:
	@mkdir -p $(PREDEC_BUILD)
	$(PREDEC_CC) -Wl,-Ttext=0x80000000 -o $(PREDEC_BUILD)/branches.elf $(PREDEC_CASES)/branches.S
	$(PREDEC_CC) -Wl,-Ttext=0x7ffffffe0000 -o $(PREDEC_BUILD)/sort.elf \
	  $(PREDEC_CASES)/start.S $(PREDEC_CASES)/sort.c
	$(PREDEC_CC) -Os -Wl,-Ttext=0x40001fc0 -o $(PREDEC_BUILD)/checksum.elf \
	  $(PREDEC_CASES)/start.S $(PREDEC_CASES)/checksum.c
	$(PREDEC_CC) -Wl,-Ttext=0x80000fc0 -Wl,--section-start=.top=0x80100fc0 \
	  -o $(PREDEC_BUILD)/pages.elf $(PREDEC_CASES)/pages.S
	for program in branches sort checksum pages; do \
	  $(PREDEC_DUMP) $(PREDEC_BUILD)/$$program.elf > $(PREDEC_BUILD)/$$program.dis || exit 1; \
	done
	python3 dv/predec/predec_expect.py $(PREDEC_BUILD)/data $(PREDEC_BUILD)/branches.dis \
	  $(PREDEC_BUILD)/sort.dis $(PREDEC_BUILD)/checksum.dis $(PREDEC_BUILD)/pages.dis
	$(VERILATOR_SIM) $(PREDEC_SOURCES) dv/predec/tb_predec.sv --top-module tb_predec \
	  -Mdir $(PREDEC_BUILD)/obj -o tb_predec > $(PREDEC_BUILD)/build.log 2>&1 || \
	  { tail -40 $(PREDEC_BUILD)/build.log; echo "FAIL test-predec: build"; exit 1; }
	$(PREDEC_BUILD)/obj/tb_predec $(SIM_ARGS) +data=$(PREDEC_BUILD)/data
