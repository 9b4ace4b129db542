`verilator_config
// Testbench code counts no lines or branches, which shortens the runs. Its
// covergroups still count.
coverage_off -file "*dv/*"
