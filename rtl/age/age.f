rtl/age/cro_age.sv
