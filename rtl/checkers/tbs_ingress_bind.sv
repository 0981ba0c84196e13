// Checker bind for the ingress
bind tbs_ingress tbs_ingress_checker u_ingress_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .adc_valid             (adc_valid),
    .ingress_derotator_beat(ingress_derotator_beat),
    .ingress_control_stats (ingress_control_stats),
    .control_time          (control_time)
);
