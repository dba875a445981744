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

// "abort" is the register name of the datasheet. Verilator escapes C++ words
// in the model it generates, so the match is harmless.
lint_off -rule SYMRSVDWORD -file "*rtl/common/tg_csr_if.sv" -match "*abort*"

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
// The response queue's input ready is left open, because the response credits
// taken at issue keep the queue from filling. The bank checker asserts it.
lint_off -rule PINCONNECTEMPTY -file "*rtl/cache/tg_cache_bank.sv" -match "*in_ready*"

// ----------------------------------------------------------------------------
// Memory ports
// ----------------------------------------------------------------------------

// ----------------------------------------------------------------------------
// Output unit
// ----------------------------------------------------------------------------

// ----------------------------------------------------------------------------
// Top level
// ----------------------------------------------------------------------------
