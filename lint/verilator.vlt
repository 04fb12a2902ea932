`verilator_config
// Lint waivers for verilator -Wall. Every waiver names its file and its reason.

// The macro models accept the BIST port only to flag its use; its inputs are otherwise unread.
lint_off -rule UNUSEDSIGNAL -file "*tests/models/RM_IHPSG13_*" -match "*unused_bist*"
