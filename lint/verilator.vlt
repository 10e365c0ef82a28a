`verilator_config

// An output left open on purpose is written as .name(), which shows the
// choice at the instance, so an empty named connection is no fault.
lint_off -rule PINCONNECTEMPTY

// The package keeps the overhead field positions beside the structs, for the
// testbenches and for software, so a build that uses only the structs leaves
// them unread.
lint_off -rule UNUSEDPARAM -file "*rtl/bl_pkg.sv"

// Units take the whole configuration struct and read only their own fields.
lint_off -rule UNUSEDSIGNAL -file "*rtl/*" -match "*'i_cfg'*"
