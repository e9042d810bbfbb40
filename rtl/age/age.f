rtl/age/cro_age.sv
rtl/age/cro_age_sweep.sv
rtl/age/cro_age_track.sv
