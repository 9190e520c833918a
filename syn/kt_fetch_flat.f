rtl/pkg/kt_pkg.sv
rtl/pkg/kt_ctx_if.sv
rtl/pkg/kt_job_if.sv
rtl/pkg/kt_tile_if.sv
rtl/pkg/kt_rd_if.sv
-f rtl/common/kt_common.f
rtl/dma/kt_rd_arb.sv
rtl/dma/kt_tile_fetch.sv
syn/kt_fetch_flat.sv
