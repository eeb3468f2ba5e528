bind aw_credit_expo aw_credit_limit_chk u_aw_credit_limit_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .cfg_limit    (cfg_limit),
    .ord_valid_s6 (ord_valid_s6),
    .ord_client_s6(ord_client_s6),
    .ord_commit   (ord_commit),
    .ex_bad_s12   (ex_bad_s12),
    .res_due      (res_valid_q[12]),
    .res_write    (res_write),
    .res_client   (res_client_s12),
    .res_value    (res_sum_s12),
    .res_read     (res_expo_q),
    .rel_write    (rel_write),
    .rel_value    ({rel_diff_hi[31:0], rel_diff_lo_s1}),
    .expo_at_rel  (expo_q[rel_client_s1])
);
