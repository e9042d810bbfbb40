rtl/pkg/cro_pkg.sv
rtl/pkg/cro_pkg_check.sv
rtl/pkg/cro_csr_pkg.sv
rtl/pkg/cro_if.sv
