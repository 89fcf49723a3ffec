`verilator_config
// A single-row macro tiling leaves the row bits of the widened address unused.
lint_off -rule UNUSEDSIGNAL -file "*/common/ftr_ram_*.sv" -match "*addr_wide*"
