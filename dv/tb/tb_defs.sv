// Shared definitions as packages

package alb_params_pkg;
`include "alb_params.vh"
`include "alb_regs.vh"
endpackage

package alb_fields_pkg;
`include "alb_fields.vh"
endpackage
