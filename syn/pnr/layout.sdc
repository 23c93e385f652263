# The flow builds the reset tree, so recovery and removal are timed here.
set cbd_reset_tree_built 1
source [file join [file dirname $::env(DESIGN_CONFIG)] .. cbd_unit.sdc]
