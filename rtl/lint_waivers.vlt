`verilator_config

// Every module includes the whole shared definition files, so most of their localparams are unused in any one
// module. Verilator matches a file waiver against the including module, so this rule is waived for the design.
lint_off -rule UNUSEDPARAM
