// ============================================================================
// slang.f : slang warning set and waivers, each with its reason
// ============================================================================
// Width and unused-signal checks are left to Verilator -Wall, which runs on
// the same builds. Every remaining warning is an error.
-Wextra
-Wpedantic
-Werror

// Width casts such as WIDTH'(1) keep parameterized code right at every size,
// and are no-ops only where the width happens to be 32.
-Wno-useless-cast
