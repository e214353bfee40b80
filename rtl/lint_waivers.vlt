`verilator_config

// every unit includes the full set of derived widths, and each uses only some
lint_off -rule UNUSEDPARAM -file "*rtl/chv_params.vh"
