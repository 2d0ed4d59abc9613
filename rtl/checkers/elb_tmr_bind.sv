// Vote checker bindings
bind elb_tmr_reg elb_tmr_chk #(
    .WIDTH      (WIDTH),
    .RESET_VALUE(RESET_VALUE)
) u_tmr_chk (
    .clk   (clk),
    .rst_n (rst_n),
    .enable(enable),
    .d     (d),
    .q     (q),
    .copies({copy_c, copy_b, copy_a})
);

bind elb_tmr_word elb_tmr_chk #(
    .WIDTH      (WIDTH),
    .RESET_VALUE(RESET_VALUE)
) u_tmr_chk (
    .clk   (clk),
    .rst_n (rst_n),
    .enable(enable),
    .d     (d),
    .q     (q),
    .copies(copies)
);
