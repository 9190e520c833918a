`verilator_config

// The IDFT is not built at the top yet, so its build parameter selects nothing.
lint_off -rule UNUSEDPARAM -file "*rtl/top/kt_mud.sv" -match "*KT_HAS_IDFT*"

// abort is a member of the context interface and never reaches C++ under that name.
lint_off -rule SYMRSVDWORD -file "*rtl/pkg/kt_ctx_if.sv" -match "*abort*"
