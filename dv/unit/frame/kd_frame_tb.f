rtl/kd_tl_part.v
rtl/kd_tl.v
dv/checkers/kd_tl_chk.sv
dv/unit/frame/kd_frame_tb.sv
