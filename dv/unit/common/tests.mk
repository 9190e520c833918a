COMMON_UNIT_DIR := dv/unit/common
COMMON_RTL      := -f rtl/common/kt_common.f -f rtl/common/kt_common_chk.f
COMMON_MACROS   := +define+KT_RAM_MACROS -f dv/macros/macros.f

UNIT_TESTS += common_fifo common_skid common_ram common_recip

.PHONY: test-common_fifo test-common_skid test-common_ram test-common_recip

test-common_fifo:
	$(VERILATOR) $(VERILATOR_FLAGS) --top-module tb_common_fifo -Mdir $(BUILD_DIR)/common_fifo \
	    $(COMMON_RTL) $(COMMON_UNIT_DIR)/fifo_harness.sv $(COMMON_UNIT_DIR)/tb_common_fifo.sv
	$(BUILD_DIR)/common_fifo/Vtb_common_fifo $(VERILATOR_RUN)
	$(VERILATOR) $(VERILATOR_FLAGS) --top-module tb_common_fifo -Mdir $(BUILD_DIR)/common_fifo_macros \
	    $(COMMON_MACROS) $(COMMON_RTL) $(COMMON_UNIT_DIR)/fifo_harness.sv $(COMMON_UNIT_DIR)/tb_common_fifo.sv
	$(BUILD_DIR)/common_fifo_macros/Vtb_common_fifo $(VERILATOR_RUN)

test-common_skid:
	$(VERILATOR) $(VERILATOR_FLAGS) --top-module tb_common_skid -Mdir $(BUILD_DIR)/common_skid \
	    $(COMMON_RTL) $(COMMON_UNIT_DIR)/fifo_harness.sv $(COMMON_UNIT_DIR)/tb_common_skid.sv
	$(BUILD_DIR)/common_skid/Vtb_common_skid $(VERILATOR_RUN)

test-common_ram:
	$(VERILATOR) $(VERILATOR_FLAGS) --top-module tb_common_ram -Mdir $(BUILD_DIR)/common_ram \
	    $(COMMON_RTL) $(COMMON_UNIT_DIR)/ram_harness.sv $(COMMON_UNIT_DIR)/tb_common_ram.sv
	$(BUILD_DIR)/common_ram/Vtb_common_ram $(VERILATOR_RUN)
	$(VERILATOR) $(VERILATOR_FLAGS) --top-module tb_common_ram -Mdir $(BUILD_DIR)/common_ram_macros \
	    $(COMMON_MACROS) $(COMMON_RTL) $(COMMON_UNIT_DIR)/ram_harness.sv $(COMMON_UNIT_DIR)/tb_common_ram.sv
	$(BUILD_DIR)/common_ram_macros/Vtb_common_ram $(VERILATOR_RUN)

test-common_recip:
	$(VERILATOR) $(VERILATOR_FLAGS) --top-module tb_common_recip -Mdir $(BUILD_DIR)/common_recip \
	    $(COMMON_RTL) $(COMMON_UNIT_DIR)/tb_common_recip.sv
	$(BUILD_DIR)/common_recip/Vtb_common_recip $(VERILATOR_RUN)
