`verilator_config

// The marker field abort in lvt_pkg only matches a C++ library name.
lint_off -rule SYMRSVDWORD -file "*rtl/lvt_pkg.sv" -match "*abort*"
