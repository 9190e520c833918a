`verilator_config

// abort is a member of the context interface and never reaches C++ under that name.
lint_off -rule SYMRSVDWORD -file "*rtl/pkg/kt_ctx_if.sv" -match "*abort*"
