`verilator_config

// An output left open on purpose is written as .name(), which shows the
// choice at the instance, so an empty named connection is no fault.
lint_off -rule PINCONNECTEMPTY
