// Bind of the command queue checker

bind alb_cmdq alb_cmdq_chk u_chk (.*);
