`verilator_config

// The package serves every unit, so each build uses only part of it.
lint_off -rule UNUSEDPARAM -file "*rtl/hnl_pkg.sv"

// Field names such as queue match C++ words, which only matters to the
// generated model, and Verilator renames them there.
lint_off -rule SYMRSVDWORD -file "*rtl/hnl_pkg.sv"

// The shape indices name every macro, and a wrapper's last branch takes the
// one index left, so that index is never read by name.
lint_off -rule UNUSEDPARAM -file "*rtl/common/hnl_ram_pkg.sv"
