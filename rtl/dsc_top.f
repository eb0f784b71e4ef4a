dsc_tick.v
-f dsc_ctrl.f
-f dsc_frontend.f
-f dsc_cd.f
dsc_top.v
