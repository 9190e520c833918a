rtl/demap/kt_demap_lane.sv
rtl/demap/kt_demap.sv
