+incdir+rtl/include
+incdir+dv/model
+incdir+dv/top
+incdir+dv/top/feed
-f rtl/aw_ptr.f
-f rtl/aw_ptr_models.f
-f dv/sva/aw_sva.f
dv/top/aw_axis_if.sv
dv/top/aw_apb_if.sv
dv/top/aw_commit_if.sv
dv/top/aw_hole_if.sv
dv/top/aw_ctl_if.sv
dv/top/feed/aw_feed_pkg.sv
dv/top/aw_top_pkg.sv
dv/top/aw_top_cov.sv
dv/top/tb_top.sv
