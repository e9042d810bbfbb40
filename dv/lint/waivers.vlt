`verilator_config

// interface file
// cro_if.sv holds every unit-boundary interface in one file, so the file name
// cannot match each declaration
lint_off -rule DECLFILENAME -file "*rtl/pkg/cro_if.sv"

// open far side of unit interface ports
// a unit linted as its own top leaves the partner side of each interface
// unconnected. make elab still flags an output of the unit's own modport that
// is never driven, and the waiver goes once cro_tre is the only build
lint_off -rule UNDRIVEN -file "*rtl/pkg/cro_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/cro_if.sv"

// shared packages
// every build imports the whole package and uses only its own part of it
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/cro_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/cro_csr_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/seg/cro_seg_pkg.sv"

// reserved c++ word
// abort is the name of a scanner tuser field in the specification, and the
// generated c++ member is renamed by the tool itself
lint_off -rule SYMRSVDWORD -file "*rtl/pkg/cro_*.sv" -match "*abort*"

// macro padding
// a RAM narrower than its macro columns leaves the top read bits of the last
// column unused
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/cro_ram_1r*_macro.sv" -match "*read_line*"
