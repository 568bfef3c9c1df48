-F rtl/ykp.f
-F rtl/ykp_chk.f
-F dv/tb/tb_files.f
