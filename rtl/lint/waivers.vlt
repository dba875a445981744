// ============================================================================
// waivers.vlt : Lint waivers, each with its reason
// ============================================================================
`verilator_config

// Every waiver is limited to the files that need it, and its reason is the
// comment above it. Each unit keeps its waivers in its own section.

// ----------------------------------------------------------------------------
// Common
// ----------------------------------------------------------------------------
// The package holds the parameters of every unit and every build. A build, or
// a unit linted alone, uses only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/common/tg_pkg.sv"

// ----------------------------------------------------------------------------
// Registers
// ----------------------------------------------------------------------------

// ----------------------------------------------------------------------------
// Command unit
// ----------------------------------------------------------------------------

// ----------------------------------------------------------------------------
// Dispatcher
// ----------------------------------------------------------------------------

// ----------------------------------------------------------------------------
// Error unit
// ----------------------------------------------------------------------------

// ----------------------------------------------------------------------------
// Lane
// ----------------------------------------------------------------------------

// ----------------------------------------------------------------------------
// Cache
// ----------------------------------------------------------------------------

// ----------------------------------------------------------------------------
// Memory ports
// ----------------------------------------------------------------------------

// ----------------------------------------------------------------------------
// Output unit
// ----------------------------------------------------------------------------

// ----------------------------------------------------------------------------
// Top level
// ----------------------------------------------------------------------------
