rtl/pkg/kt_pkg.sv
rtl/demap/kt_demap_lane.sv
