bind sbt_ingress sbt_tb_ingress_monitor u_tb_ingress_monitor (
    .clk      (clk_core),
    .rst_n    (rst_core_n),
    .present  (sbt_ing_present_s4),
    .admit    (sbt_ing_admit_s4),
    .drop     (sbt_ing_drop_s4),
    .mark_ovf (sbt_ing_mark_ovf_s4),
    .mark_stop(sbt_ing_mark_stop_s4),
    .restart  (sbt_ing_restart_s1),
    .untraced (sbt_ing_untraced_s4)
);
