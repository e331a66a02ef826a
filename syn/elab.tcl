set file_list $::env(DLP_ELAB_LIST)
set top $::env(DLP_ELAB_TOP)
set defines [expr {[info exists ::env(DLP_ELAB_DEFINES)] ? $::env(DLP_ELAB_DEFINES) : ""}]
set libs [expr {[info exists ::env(DLP_ELAB_LIBS)] ? $::env(DLP_ELAB_LIBS) : ""}]

# macro cells as black boxes
foreach lib $libs {
  yosys read_verilog -sv -lib $lib
}

# read and elaborate
yosys read_slang --ignore-assertions {*}$defines -f $file_list --top $top
yosys hierarchy -check -purge_lib -top $top
yosys ls =A:blackbox
yosys proc

# structural checks
# the design is flattened so that a loop through several modules is found too, and because slang
# ties an unassigned variable to x the caller looks for all-x connections in the dump
yosys flatten
yosys check
yosys write_rtlil $::env(DLP_ELAB_RTLIL)
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
yosys stat
