// Formal environment of the safety monitor

bind mld_saf formal_reset u_formal_reset (
    .clk  (clk),
    .rst_n(rst_n)
);
