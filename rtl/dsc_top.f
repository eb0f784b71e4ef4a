dsc_tick.v
-f dsc_ctrl.f
-f dsc_frontend.f
-f dsc_cd.f
-f dsc_mimo.f
-f dsc_adapt.f
-f dsc_foe.f
-f dsc_cpr.f
-f dsc_demap.f
-f dsc_tone.f
-f dsc_timing.f
-f dsc_cd_est.f
-f dsc_ctrl_seq.f
-f dsc_monitor.f
dsc_top.v
