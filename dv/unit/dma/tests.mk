DMA_UNIT_DIR := dv/unit/dma
DMA_RTL      := rtl/pkg/kt_pkg.sv $(wildcard rtl/pkg/*_if.sv) -f rtl/common/kt_common.f \
                -f rtl/common/kt_common_chk.f -f rtl/dma/kt_dma.f -f rtl/dma/kt_dma_chk.f
DMA_TB       := dv/tb/kt_tb_clkrst.sv dv/tb/kt_tb_axi_mem.sv dv/tb/kt_tb_axi_rd_chk.sv \
                dv/tb/kt_tb_axi_wr_chk.sv

UNIT_TESTS += dma_rd dma_rd_rate dma_wr dma_fetch

.PHONY: test-dma_rd test-dma_rd_rate test-dma_wr test-dma_fetch

DMA_RD_SOURCES := $(DMA_RTL) $(DMA_TB) $(DMA_UNIT_DIR)/dma_rd_client.sv $(DMA_UNIT_DIR)/tb_dma_rd.sv

test-dma_rd:
	$(call tb_run,$(BUILD_DIR)/dma_rd,tb_dma_rd,$(DMA_RD_SOURCES),,,kt_dma_rd)

# The throughput phase of dma_rd alone, held to one beat per cycle less the withheld share
test-dma_rd_rate:
	$(call tb_run,$(BUILD_DIR)/dma_rd_rate,tb_dma_rd,$(DMA_RD_SOURCES),+read_rate,,kt_dma_rd)

test-dma_wr:
	$(call tb_run,$(BUILD_DIR)/dma_wr,tb_dma_wr,$(DMA_RTL) $(DMA_TB) $(DMA_UNIT_DIR)/tb_dma_wr.sv,,,kt_dma_wr)

test-dma_fetch:
	$(call tb_run,$(BUILD_DIR)/dma_fetch,tb_dma_fetch,$(DMA_RTL) dv/tb/kt_tb_clkrst.sv $(DMA_UNIT_DIR)/tb_dma_fetch.sv,,,)
