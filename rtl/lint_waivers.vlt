`verilator_config

// Every module includes the whole shared definition files, so most of their localparams are unused in any one
// module. Verilator matches a file waiver against the including module, so this rule is waived for the design.
lint_off -rule UNUSEDPARAM

// Ports of the command queue, fault queue and snoop unit are held idle at the top until those units are built
lint_off -rule UNUSEDSIGNAL -file "*rtl/alb_top.v" -match "*'ax_cq_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/alb_top.v" -match "*'ax_fq_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/alb_top.v" -match "*'rg_cq_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/alb_top.v" -match "*'rg_fq_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/alb_top.v" -match "*'snp_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/alb_top.v" -match "*'cl_sd_*"

// The fault-record fields of a walk result are for the fault queue, which is not built yet
lint_off -rule UNUSEDSIGNAL -file "*rtl/alb_top.v" -match "*'we_pb_res_s2'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/alb_top.v" -match "*'we_pb_res_addr'"

// The cascade-busy flag is for the snoop unit's response timing, which is not built yet
lint_off -rule UNUSEDSIGNAL -file "*rtl/alb_top.v" -match "*'wc_busy'"
