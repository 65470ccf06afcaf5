// Proof checker binds of jc_dc

bind jc_dc_mshr jc_dc_mshr_checker u_mshr_checker (
    .state_q (state_q),
    .line_q  (line_q),
    .st_merge(st_merge),
    .st_idx  (st_idx),
    .*
);
