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

// The synchronizer test fills the tag bits above 85 under TAG_W > 86 only,
// but Verilator checks the slice at the 86-bit default too.
lint_off -rule SELRANGE        -file "dv/unit/frame_sync/tb_frame_sync.sv"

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

// The Mintaka-DS tests at 8 and 16 channels index the tracking unit's
// per-channel flags with the 7-bit channel field of the tag, and give the
// register unit's 8-bit channel count a 32-bit parameter.
lint_off -rule WIDTHTRUNC -file "rtl/mtk_ds_track.v" -match "*bit index, not 7 bits*"
lint_off -rule WIDTHTRUNC -file "rtl/mtk_regs.v" -match "*PARAM_CHANNELS*"

// The search checker bounds the look count of a detection by 7, the largest
// value of its 3-bit field, which Verilator reports as constant.
lint_off -rule CMPCONST -file "dv/checkers/mtk_ds_search_checker.sv"
