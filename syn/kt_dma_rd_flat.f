rtl/pkg/kt_pkg.sv
rtl/pkg/kt_ctx_if.sv
rtl/pkg/kt_rd_if.sv
rtl/pkg/kt_err_if.sv
-f rtl/common/kt_common.f
rtl/dma/kt_dma_port_timeout.sv
rtl/dma/kt_dma_rd.sv
syn/kt_dma_rd_flat.sv
