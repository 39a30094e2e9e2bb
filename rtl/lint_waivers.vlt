`verilator_config

// Every module includes the whole shared definition files, so most of their localparams are unused in any one
// module. Verilator matches a file waiver against the including module, so this rule is waived for the design.
lint_off -rule UNUSEDPARAM

// Ports of the fault queue and snoop unit are held idle at the top until those units are built
lint_off -rule UNUSEDSIGNAL -file "*rtl/alb_top.v" -match "*'ax_fq_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/alb_top.v" -match "*'rg_fq_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/alb_top.v" -match "*'snp_*"
