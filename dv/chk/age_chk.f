dv/chk/cro_age_sweep_chk.sv
dv/chk/cro_age_track_chk.sv
