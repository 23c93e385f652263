`verilator_config

lint_off -rule UNUSEDPARAM -file "*rtl/cbd_pkg.sv"  // lint runs on the wrappers alone until cbd_top exists, and they read none of the package
lint_off -rule UNUSEDPARAM -file "*rtl/cbd_tables_pkg.sv"  // the same holds for the tables, and no unit yet reads them
