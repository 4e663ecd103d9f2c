`verilator_config
// Unused one-hot or index outputs of the common pick and arbiter pieces are left open on purpose.
lint_off -rule PINCONNECTEMPTY
