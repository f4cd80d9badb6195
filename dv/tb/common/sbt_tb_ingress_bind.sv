bind sbt_ingress sbt_tb_ingress_monitor u_tb_ingress_monitor (
    .clk      (clk_core),
    .rst_n    (rst_core_n),
    .present  (sbt_ing_present_s1),
    .admit    (sbt_ing_admit_s1),
    .drop     (sbt_ing_drop_s1),
    .mark_ovf (sbt_ing_mark_ovf_s1),
    .mark_stop(sbt_ing_mark_stop_s1),
    .restart  (sbt_ing_restart_s1)
);
