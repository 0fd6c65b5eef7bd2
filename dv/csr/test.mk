CSR_BUILD := $(BUILD)/csr

TESTS += test-csr
.PHONY: test-csr
test-csr:
	@mkdir -p $(CSR_BUILD)
	$(VERILATOR_SIM) rtl/common/sav_pkg.sv rtl/common/sav_rst_sync.sv -f rtl/periph.f \
	  -f rtl/periph_sim.f dv/csr/tb_csr.sv --top-module tb_csr -Mdir $(CSR_BUILD)/obj \
	  -o tb_csr > $(CSR_BUILD)/build.log 2>&1 || \
	  { tail -40 $(CSR_BUILD)/build.log; echo "FAIL test-csr: build"; exit 1; }
	$(CSR_BUILD)/obj/tb_csr $(SIM_ARGS)
