PFE_BUILD := $(BUILD)/pfe
PFE_SEEDS := 1 2 3

TESTS += test-pfe
.PHONY: test-pfe
test-pfe:
	@mkdir -p $(PFE_BUILD)
	$(VERILATOR_SIM) rtl/common/sav_pkg.sv rtl/top/sav_xlate_arb.sv rtl/top/sav_xlate_arb_checker.sv \
	  rtl/top/sav_xlate_arb_bind.sv -f rtl/periph.f -f rtl/periph_sim.f dv/pfe/tb_pfe.sv \
	  --top-module tb_pfe -Mdir $(PFE_BUILD)/obj -o tb_pfe > $(PFE_BUILD)/build.log 2>&1 || \
	  { tail -40 $(PFE_BUILD)/build.log; echo "FAIL test-pfe: build"; exit 1; }
	$(PFE_BUILD)/obj/tb_pfe $(SIM_ARGS)
	@for seed in $(filter-out $(SEED),$(PFE_SEEDS)); do \
	  $(PFE_BUILD)/obj/tb_pfe +verilator+rand+reset+2 +verilator+seed+$$seed || exit 1; \
	done

TESTS += test-pfe-rules
.PHONY: test-pfe-rules
test-pfe-rules:
	@mkdir -p $(PFE_BUILD)
	$(VERILATOR_SIM) rtl/common/sav_pkg.sv rtl/top/sav_xlate_arb.sv rtl/top/sav_xlate_arb_checker.sv \
	  rtl/top/sav_xlate_arb_bind.sv -f rtl/periph.f -f rtl/periph_sim.f dv/pfe/tb_pfe_rules.sv \
	  --top-module tb_pfe_rules \
	  -Mdir $(PFE_BUILD)/rules_obj -o tb_pfe_rules > $(PFE_BUILD)/rules_build.log 2>&1 || \
	  { tail -40 $(PFE_BUILD)/rules_build.log; echo "FAIL test-pfe-rules: build"; exit 1; }
	$(PFE_BUILD)/rules_obj/tb_pfe_rules $(SIM_ARGS) | tee $(PFE_BUILD)/rules.log
	@grep -q '^PASS test-pfe-rules' $(PFE_BUILD)/rules.log
