`verilator_config

// abort is a member of the context interface and never reaches C++ under that name.
lint_off -rule SYMRSVDWORD -file "*rtl/pkg/kt_ctx_if.sv" -match "*abort*"

// The precoder link is not instantiated at the top yet, so its line width is unused in both builds.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/kt_pkg.sv" -match "*KtPrecLineW*"
