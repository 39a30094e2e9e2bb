// Reference model imports

import "DPI-C" function void alb_model_reset();
import "DPI-C" function void alb_mem_write64(input longint unsigned addr, input longint unsigned data,
                                             input longint unsigned cycle);
import "DPI-C" function longint unsigned alb_mem_read64(input longint unsigned addr);
import "DPI-C" function longint unsigned alb_mem_amo_compare64(input longint unsigned addr,
                                                               input longint unsigned cmp,
                                                               input longint unsigned swap,
                                                               input longint unsigned cycle);
import "DPI-C" function void alb_model_reg_write(input int unsigned offset, input int unsigned value,
                                                 input longint unsigned cycle);
import "DPI-C" function int alb_model_check(input int unsigned client, input int unsigned ctxid,
                                            input longint unsigned va, input int unsigned acc,
                                            input longint unsigned t_accept,
                                            input longint unsigned t_rsp, input int unsigned fault,
                                            input longint unsigned ppn, input int unsigned size,
                                            input int unsigned span, input int unsigned perm);
import "DPI-C" function string alb_model_last_error();
import "DPI-C" function int alb_model_expect(input int unsigned ctxid, input longint unsigned va,
                                             input int unsigned acc, input longint unsigned cycle,
                                             output int unsigned fault, output longint unsigned ppn,
                                             output int unsigned size, output int unsigned span,
                                             output int unsigned perm);
import "DPI-C" function void alb_model_dut_reset(input longint unsigned cycle);
import "DPI-C" function void alb_mem_error(input longint unsigned addr, input longint unsigned cycle);
import "DPI-C" function void alb_mem_amo_error(input longint unsigned addr, input longint unsigned cycle);
import "DPI-C" function longint unsigned alb_model_update_word(input int unsigned index);
import "DPI-C" function int unsigned alb_model_amo_violations();
import "DPI-C" function void alb_model_request(input int unsigned client, input int unsigned tag,
                                               input int unsigned ctxid, input longint unsigned va,
                                               input int unsigned acc, input longint unsigned cycle);
import "DPI-C" function void alb_model_request_done(input int unsigned client, input int unsigned tag);
import "DPI-C" function string alb_model_amo_error();
import "DPI-C" function void alb_model_set_error_records(input int strict);

// Commands and fault records
import "DPI-C" function int alb_model_shootdown(input int unsigned client, input int unsigned scope,
                                                input int unsigned ctxid, input int unsigned asid,
                                                input int unsigned vmid, input longint unsigned va,
                                                input longint unsigned cycle);
import "DPI-C" function void alb_model_sync(input longint unsigned cycle);
import "DPI-C" function int alb_model_in_scope(input int unsigned scope, input int unsigned cmd_ctxid,
                                               input int unsigned asid, input int unsigned vmid,
                                               input longint unsigned cmd_va, input int unsigned ctxid,
                                               input longint unsigned va, input int unsigned fault,
                                               input int unsigned span, input longint unsigned cycle);
import "DPI-C" function int alb_model_check_record(input int unsigned client, input int unsigned tag,
                                                   input int unsigned ctxid, input longint unsigned va,
                                                   input int unsigned acc, input longint unsigned t_accept,
                                                   input longint unsigned t_rsp, input longint unsigned word0,
                                                   input longint unsigned word1, input longint unsigned word2,
                                                   input longint unsigned word3);

// Page requests
import "DPI-C" function int alb_model_last_recoverable();
import "DPI-C" function int alb_model_last_stall();
import "DPI-C" function int alb_model_check_stalls();
import "DPI-C" function int alb_model_check_prq_record(input int unsigned client, input int unsigned tag,
                                                       input int unsigned ctxid, input longint unsigned va,
                                                       input int unsigned acc, input longint unsigned t_from,
                                                       input longint unsigned t_to, input longint unsigned word0,
                                                       input longint unsigned word1, input longint unsigned word2,
                                                       input longint unsigned word3);
