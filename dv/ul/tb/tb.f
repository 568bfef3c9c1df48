-F rtl/ykp_ul.f
-F rtl/ykp_ul_chk.f
-F dv/ul/tb/tb_files.f
