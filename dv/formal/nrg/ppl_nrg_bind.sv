bind ppl_nrg_estimate ppl_nrg_code_props u_code_props (
    .clk(clk),
    .rst_n(rst_n),
    .scale(scale),
    .rows_zero({row_low_even_q, row_low_odd_q, row_high_even_q, row_high_odd_q} == '0)
);
