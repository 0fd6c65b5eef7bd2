# GATE-LEVEL TESTS
# Both run on the netlist of the layout build, at release and outside CI. They are kept out
# of TESTS, so make test does not run them.
VGATE := $(BUILD)/vgate
GATE_NETLIST ?= $(BUILD)/flow/results/asap7/savona_ifu/sav_top-small/1_2_yosys.v
GATE_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS = $(wildcard $(GATE_CELL_DIR)/asap7sc7p5t_*_RVT_TT_*.v)
GATE_MACROS := $(shell cat rtl/macros.f)

.PHONY: gate-test gate-x gate-inputs

# Fails unless the cell models and a netlist at least as new as the RTL are there.
gate-inputs:
	@test -n "$(FLOW_HOME)" || { echo "FAIL gate: FLOW_HOME is not set"; exit 1; }
	@test $(words $(GATE_CELLS)) -eq 5 || \
	  { echo "FAIL gate: expected 5 ASAP7 cell models in $(GATE_CELL_DIR)"; exit 1; }
	@test -s $(GATE_NETLIST) || { echo "FAIL gate: no netlist $(GATE_NETLIST)," \
	  "run make synth UNIT=sav_top SIZES=small"; exit 1; }
	@newer=$$(find $(shell cat $(RTL_F)) -newer $(GATE_NETLIST) | head -1); \
	  test -z "$$newer" || { echo "FAIL gate: $$newer is newer than $(GATE_NETLIST)," \
	  "run make synth UNIT=sav_top SIZES=small"; exit 1; }

# PROGRAM TEST
# The netlist runs the program of test-top-branchy-small in the top-level testbench. The bound
# checkers of rtl/sim.f cannot bind into the netlist and are left out. The copy of the
# testbench instantiates a typed wrapper, which gives the netlist the testbench's parameters
# and the cache fetch port that the line checks read.
$(VGATE)/sav_gate_tb.sv: dv/top/sav_tb_top.sv dv/gate/test.mk
	@mkdir -p $(@D)
	sed -e 's/^  sav_top #($$/  sav_gate_top #(/' $< > $@
	test $$(grep -c '^  sav_gate_top #($$' $@) -eq 1

# Verilated unit by unit, because the netlist inlined whole did not finish in 20 minutes, and
# compiled at -O0 to keep the build of about 470 C++ files short.
VGATE_SOURCES := rtl/common/sav_pkg.sv $(GATE_MACROS) $(wildcard dv/common/*.sv) \
  dv/gate/sav_gate_top.sv dv/top/sav_tb_top_pkg.sv dv/top/sav_tb_backend.sv

# The PDK's flop models are user-defined primitives behind timing checks, which Verilator
# evaluates with races at zero delay, so the flops take the plain models of
# dv/gate/sav_gate_cells.sv. The build fails on a flop type that has no plain model.
GATE_FLOPS := DFFHQx4_ASAP7_75t_R DFFASRHQNx1_ASAP7_75t_R
GATE_VERILATOR_CELLS = $(filter-out %_SEQ_RVT_TT_220101.v,$(GATE_CELLS)) dv/gate/sav_gate_cells.sv

$(VGATE)/sim: $(GATE_NETLIST) $(VGATE_SOURCES) $(VGATE)/sav_gate_tb.sv dv/gate/sav_gate.vlt \
  dv/gate/sav_gate_cells.sv dv/gate/test.mk
	@mkdir -p $(@D)
	@others=$$(grep -oE '^ +[A-Z][A-Za-z0-9]*_ASAP7_75t_R ' $(GATE_NETLIST) | sort -u | \
	  grep -E '^ +(DFF|DHL|DLL|SDF|ICG)' | tr -d ' ' | grep -vxF -e $(word 1,$(GATE_FLOPS)) \
	  -e $(word 2,$(GATE_FLOPS))); test -z "$$others" || \
	  { echo "FAIL gate-test: no plain model of $$others"; exit 1; }
	$(VERILATOR_SIM) --top-module sav_tb_top $(VTOP_SIZES_small) -Wno-SPECIFYIGN +define+SAV_GATE_NETLIST \
	  --hierarchical dv/gate/sav_gate.vlt -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
	  rtl/common/sav_pkg.sv -f rtl/macros.f -f dv/common/common.f $(GATE_VERILATOR_CELLS) \
	  $(GATE_NETLIST) dv/gate/sav_gate_top.sv dv/top/sav_tb_top_pkg.sv \
	  dv/top/sav_tb_backend.sv $(VGATE)/sav_gate_tb.sv \
	  --Mdir $(@D)/obj -o ../sim > $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }

# The run is that of test-top-branchy-small, with its program and plusargs.
GATE_PROGRAM = $(abspath $(VTOP))/prog/branchy

gate-test: gate-inputs
	@command -v verilator > /dev/null || { echo "FAIL gate-test: verilator is not on PATH"; exit 1; }
	$(MAKE) --no-print-directory $(VGATE)/sim $(call VTOP_PROGRAM_FILES,branchy)
	@mkdir -p $(VGATE)/run
	cd $(VGATE)/run && { ../sim $(SIM_ARGS) +test=gate-test \
	  +stream=$(GATE_PROGRAM).stream +branches=$(GATE_PROGRAM).branches \
	  +image=$(GATE_PROGRAM).hex +llc_order=1 > run.log 2>&1; status=$$?; \
	  grep -E '^(PASS|FAIL) ' run.log || tail -20 run.log; \
	  if [ $$status -ne 0 ] || ! grep -q '^PASS ' run.log; then echo "FAIL gate-test"; exit 1; fi; }

# FROM X
# Icarus starts every flop and RAM of the netlist at X, with the platform's cell models.
gate-x: gate-inputs
	@command -v vvp > /dev/null && iverilog -V 2>&1 | grep -qE '^Icarus Verilog version 1[3-9]' || \
	  { echo "FAIL gate-x: Icarus Verilog 13 (iverilog and vvp) is not on PATH"; exit 1; }
	@mkdir -p $(VGATE)/x
	iverilog -g2012 -o $(VGATE)/x/sim.vvp -s sav_gate_x_tb rtl/common/sav_pkg.sv \
	  dv/gate/sav_gate_x_tb.sv $(GATE_NETLIST) $(GATE_MACROS) $(GATE_CELLS) \
	  > $(VGATE)/x/build.log 2>&1 || { grep -v -i warning $(VGATE)/x/build.log | tail -40; \
	  echo "FAIL gate-x: iverilog"; exit 1; }
	cd $(VGATE)/x && { vvp -n sim.vvp > run.log 2>&1; status=$$?; \
	  grep -E '^(PASS|FAIL) |sav_gate_x_tb' run.log | head -40 | grep . || tail -20 run.log; \
	  if [ $$status -ne 0 ] || ! grep -q '^PASS gate-x ' run.log; then echo "FAIL gate-x"; exit 1; fi; }
