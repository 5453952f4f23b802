`verilator_config

// an output left open by name is how this design marks a port it does not use
lint_off -rule PINCONNECTEMPTY

// the package holds constants for every unit, and one build reads only some of them
lint_off -rule UNUSEDPARAM -file "*/ppl_pkg.sv"

// the package helpers take whole entries and read only some of their fields
lint_off -rule UNUSEDSIGNAL -file "*/ppl_pkg.sv"

// assertions are disabled by the same reset that the flops take asynchronously
lint_off -rule SYNCASYNCNET
