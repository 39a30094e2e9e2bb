// Bind of the command queue checker

// Refuse implicit nets, so that a port named after a signal the unit lacks fails to build
`default_nettype none

bind alb_cmdq alb_cmdq_chk u_chk (.*);

`default_nettype wire
