// Bind of the line buf checker

bind alb_line_buf alb_line_buf_chk u_chk (.*);
