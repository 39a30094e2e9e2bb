// Bind of the axi master checker

bind alb_axi_master alb_axi_master_chk u_chk (.*);
