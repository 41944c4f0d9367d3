`verilator_config

// Package constants serve both builds and the testbench, so some are unused in one build
lint_off -rule UNUSEDPARAM -file "*etq_pkg.sv"

// The register port ignores AXI4-Lite protection on writes
lint_off -rule UNUSEDSIGNAL -file "*etq_regs.sv" -match "Signal is not used: 'i_s_axil_awprot'"
// The register port ignores AXI4-Lite protection on reads
lint_off -rule UNUSEDSIGNAL -file "*etq_regs.sv" -match "Signal is not used: 'i_s_axil_arprot'"
// WSTRB is ignored, because every write writes the whole register
lint_off -rule UNUSEDSIGNAL -file "*etq_regs.sv" -match "Signal is not used: 'i_s_axil_wstrb'"
// Live branch table entries are read-only, so a write to them needs only the mapped bit of its decode
lint_off -rule UNUSEDSIGNAL -file "*etq_regs.sv" -match "Bits of signal are not used: 'write_access'[8]"

// Decoder package constants serve both builds, every unit and the testbench
lint_off -rule UNUSEDPARAM -file "*etq_dec_pkg.sv"
// The decoder register port ignores AXI4-Lite protection and WSTRB, as the sequencer's does
lint_off -rule UNUSEDSIGNAL -file "*etq_dec_top.sv" -match "Signal is not used: 'i_s_axil_awprot'"
lint_off -rule UNUSEDSIGNAL -file "*etq_dec_top.sv" -match "Signal is not used: 'i_s_axil_arprot'"
lint_off -rule UNUSEDSIGNAL -file "*etq_dec_top.sv" -match "Signal is not used: 'i_s_axil_wstrb'"
// The engine controller's checker reads the odd flag only in its formal cover of a grow step
lint_off -rule UNUSEDSIGNAL -file "*etq_dec_ctrl_rules.sv" -match "Signal is not used: 'i_any_odd'"
