// =============================================================================
// waivers.vlt : Verilator lint waivers with reasons
// =============================================================================

`verilator_config

// Every waiver is one lint_off line with the file and lines it covers, and the
// comment above it gives the reason.

// Shared package: each build uses a subset of its constants
lint_off -rule UNUSEDPARAM -file "*rtl/common/ak_pkg.sv"
