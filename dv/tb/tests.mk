TB_BFM_SOURCES := dv/tb/kt_tb_clkrst.sv dv/tb/kt_tb_axi_mem.sv dv/tb/kt_tb_axi_rd_chk.sv \
                  dv/tb/kt_tb_axi_wr_chk.sv dv/tb/kt_tb_axi_chk.sv dv/tb/kt_tb_apb.sv \
                  dv/tb/kt_tb_apb_chk.sv

BFM_SELFTEST_DIR := $(BUILD_DIR)/bfm_selftest
BFM_SELFTEST     := $(BFM_SELFTEST_DIR)/bfm_selftest

# Each pair is a violation planted in the synthetic managers and the assertion that must stop the run.
BFM_CHECKER_FAULTS := ar_4k:a_ar_4k ar_id:a_ar_id_reuse ar_size:a_ar_size ar_hold:a_ar_hold \
                      w_last:a_w_last w_ahead:a_w_ahead

TOP_TESTS += bfm_selftest bfm_checker_faults

$(BFM_SELFTEST): $(TB_BFM_SOURCES) dv/tb/kt_tb_bfm_selftest.sv
	mkdir -p $(BFM_SELFTEST_DIR)
	$(VERILATOR) $(VERILATOR_FLAGS) --timescale 1ps/1ps --top-module kt_tb_bfm_selftest \
	  -Mdir $(BFM_SELFTEST_DIR) -o bfm_selftest $^

.PHONY: test-bfm_selftest test-bfm_checker_faults
test-bfm_selftest: $(BFM_SELFTEST)
	$(BFM_SELFTEST) $(VERILATOR_RUN) +lines=$(BFM_SELFTEST_DIR)/lines.txt

test-bfm_checker_faults: $(BFM_SELFTEST)
	@status=0; for pair in $(BFM_CHECKER_FAULTS); do \
	  fault=$${pair%%:*}; check=$${pair##*:}; log=$(BFM_SELFTEST_DIR)/fault_$$fault.log; \
	  if $(BFM_SELFTEST) $(VERILATOR_RUN) +violate=$$fault +lines=$(BFM_SELFTEST_DIR)/lines_$$fault.txt \
	       > $$log 2>&1; then \
	    echo "$$fault: run passed, $$check did not fire"; status=1; \
	  elif grep -q "Assertion failed in .*\.$$check:" $$log; then \
	    echo "$$fault: stopped by $$check"; \
	  else \
	    echo "$$fault: run failed without $$check"; tail -n 3 $$log; status=1; \
	  fi; \
	done; exit $$status
