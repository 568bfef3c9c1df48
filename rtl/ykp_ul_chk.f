chk/ykp_ul_ref_chk.sv
chk/ykp_ul_chest_chk.sv
