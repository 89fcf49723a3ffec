`verilator_config
// A single-row macro tiling leaves the row bits of the widened address unused.
lint_off -rule UNUSEDSIGNAL -file "*/common/ftr_ram_*.sv" -match "*addr_wide*"
// The package holds every shared constant, and no single build reads all of them.
lint_off -rule UNUSEDPARAM -file "*/ftr_pkg.sv"
// Channel fields keep CHANNEL_W bits, and the reduced build decodes only log2(CHANNELS) of them.
lint_off -rule UNUSEDSIGNAL -file "*/ftr_*_if.sv" -match "*channel*[4:2]*"
// The anchored vector is part of the anchor interface for every client, and no unit reads it yet.
lint_off -rule UNUSEDSIGNAL -file "*/ftr_anchor_if.sv" -match "*'anchored'*"
