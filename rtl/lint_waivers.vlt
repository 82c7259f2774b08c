`verilator_config

// Each waiver names its rule, its file and the reason it is safe.

// The package carries constants for every unit, the register header test and the testbench, so a
// build need not use each of them.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/dof_pkg.sv"

// The C++ model renames the member; the RTL keeps the specification's name.
lint_off -rule SYMRSVDWORD -file "*rtl/if/dof_job_if.sv" -match "*abort*"

// The job and pass interfaces carry a member named like the port that carries them, for example
// job.job and pass.pass; both names are always used fully qualified.
lint_off -rule VARHIDDEN -file "*rtl/if/dof_job_if.sv" -match "*'job'*"
lint_off -rule VARHIDDEN -file "*rtl/if/dof_pass_if.sv" -match "*'pass'*"

// Interfaces take the clock and reset for the checkers bound to them, and carry whole records of
// which a given unit reads a subset.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*.sv"

// The specified truncations drop the low product bits and the unused member of the propagation
// flow.
lint_off -rule UNUSEDSIGNAL -file "*rtl/grad/dof_grad_pe.sv" -match "*mantissa_product*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/grad/dof_grad_pe.sv" -match "*s14_product*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/grad/dof_grad_pe.sv" -match "*prop_s4*"

// The line entry is built from the lanes of the beat; its position fields are checked elsewhere.
lint_off -rule UNUSEDSIGNAL -file "*rtl/grad/dof_grad.sv" -match "*'beat'*"
