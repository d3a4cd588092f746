// ============================================================================
// coverage_waivers.vlt : lint waivers for the coverage builds
// ============================================================================
`verilator_config

// ----------------------------------------------------------------------------
// Testbench, checkers and memory models
// ----------------------------------------------------------------------------
// The simulator accepts the implicit widths, real-to-integer conversions and
// static lifetimes of the testbenches and checkers. The RTL keeps every
// warning, as in make lint.
lint_off -rule WIDTHEXPAND     -file "dv/*"
lint_off -rule WIDTHTRUNC      -file "dv/*"
lint_off -rule REALCVT         -file "dv/*"
lint_off -rule IMPLICITSTATIC  -file "dv/*"

// Outputs that a unit testbench does not use are left unconnected.
lint_off -rule PINMISSING      -file "dv/unit/*"

// Long $past delays in the checkers cost run time only.
lint_off -rule TICKCOUNT -file "dv/checkers/*"

// The bank test drives its request signals from both its reset and its
// stimulus processes, which Verilator reports as mixed clocking.
lint_off -rule MULTIDRIVEN -file "dv/unit/ctx_engine/tb_ctx_bank.sv"

// ----------------------------------------------------------------------------
// RTL at reduced channel counts
// ----------------------------------------------------------------------------
// The top-level tests at 8 and 32 channels zero-extend the narrower channel
// number into the 7-bit fields of the frame synchronizer's outputs. make lint
// checks the shipped 128-channel build, where the widths match.
lint_off -rule WIDTHEXPAND -file "rtl/mtk_frame_sync.v" -match "*VARREF 'channel' generates*"
