`verilator_config

// The package serves every unit, so each build leaves most of it unused
lint_off -rule UNUSEDPARAM -file "*rtl/tbt_pkg.sv"

// Macro columns are padded up to a whole macro, and the padding is never read
lint_off -rule UNUSEDSIGNAL -file "*rtl/tbt_ram_1r*_tiles.sv" -match "*row_rdata*"

// Unit size parameters keep the name of the package default they override
lint_off -rule VARHIDDEN -file "*rtl/tbt_*.sv" -match "*NUM_*"
